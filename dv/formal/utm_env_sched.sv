// Free stand-in for the scheduler: pops any queue whenever dequeue asks
module utm_env_sched
  import utm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       want,
    input queue_t     queue,
          utm_next_if next,
          utm_pop_if  pop,
          utm_cfg_if  cfg
);

  logic armed;
  logic waiting;

  // One pop per request, as the scheduler issues them
  assign pop.valid = rst_n && armed && !waiting && next.req && want;
  assign pop.queue = queue;
  assign cfg.egr_apply = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed   <= 1'b1;
      waiting <= 1'b0;
    end else begin
      if (pop.valid && pop.ready) begin
        armed   <= 1'b0;
        waiting <= 1'b1;
      end else begin
        if (pop.done) begin
          waiting <= 1'b0;
        end
        if (!next.req || (pop.done && !pop.accepted)) begin
          armed <= 1'b1;
        end
      end
    end
  end

endmodule
