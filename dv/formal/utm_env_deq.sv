// Free stand-in for dequeue: takes each popped packet and releases it some cycles later
module utm_env_deq
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ask,
    input logic         finish,
          utm_next_if   next,
          utm_pkt_if    pkt,
          utm_splice_if release_splice,
          utm_credit_if release_credit
);

  pkt_desc_t held[2];
  logic [1:0] count;
  logic offering;
  logic release_done;

  // At most two popped packets wait for their release, as in dequeue
  assign next.req = rst_n && ask && (count == '0);

  assign release_splice.valid = offering;
  assign release_splice.first = held[0].first;
  assign release_splice.last = held[0].last;
  assign release_done = offering && release_splice.ready;
  assign release_credit.valid = release_done;
  assign release_credit.klass = held[0].klass;
  assign release_credit.cells = cells_of(held[0].length);
  assign pkt.released = release_done;
  assign pkt.released_first = held[0].first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      offering <= 1'b0;
    end else begin
      count <= count + 2'(pkt.valid) - 2'(release_done);
      if (release_done) begin
        offering <= 1'b0;
      end else if ((count != '0) && finish) begin
        offering <= 1'b1;
      end
    end
    if (release_done) begin
      held[0] <= held[1];
    end
    if (pkt.valid) begin
      held[count-2'(release_done)] <= pkt.desc;
    end
  end

endmodule
