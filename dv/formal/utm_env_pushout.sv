// Free stand-in for pushout: evicts any tail at any time and splices each victim
module utm_env_pushout
  import utm_pkg::*;
#(
    parameter bit SpareTop = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         want,
    input queue_t       queue,
    input cell_t        victim,
    input logic         confirm,
          utm_po_if     po,
          utm_unlink_if unlink,
          utm_splice_if splice,
          utm_class_if  cls
);

  logic  waiting;
  logic  splicing;
  cell_t victim_first;
  cell_t victim_last;

  // One unlink in flight, then the splice of an accepted victim
  // With SpareTop, no queue of the top class is touched, as no arrival outranks it
  assign unlink.valid = rst_n && !waiting && !splicing && want &&
      !(SpareTop && (cls.queue_class[queue] == class_t'(NumClasses - 1)));
  assign unlink.queue = queue;
  assign unlink.victim = victim;
  assign unlink.confirm = confirm;
  assign splice.valid = splicing;
  assign splice.first = victim_first;
  assign splice.last = victim_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting  <= 1'b0;
      splicing <= 1'b0;
    end else begin
      if (unlink.valid && unlink.ready) begin
        waiting <= 1'b1;
      end else if (unlink.done) begin
        waiting  <= 1'b0;
        splicing <= unlink.accepted;
      end else if (splice.ready) begin
        splicing <= 1'b0;
      end
    end
    if (unlink.done) begin
      victim_first <= unlink.victim_first;
      victim_last  <= unlink.victim_last;
    end
  end

  assign po.credit_valid = 1'b0;
  assign po.credit_class = '0;
  assign po.credit_cells = '0;
  assign po.done = 1'b0;

endmodule
