// Per-queue enqueue, drop and pushout counters of 40 bits with their read
// sample. The halves and the pending carry of the selected counter are sampled
// here, and the register block folds the carry in the next cycle.
module utm_regs_counters
  import utm_pkg::*;
#(
    parameter int unsigned LowWidth = 20
) (
    input logic clk,
    input logic rst_n,

    utm_stat_if.regs   stat,
    utm_qstate_if.user qstate,

    // Read sample
    input  logic                            sample,
    input  queue_t                          sample_queue,
    input  logic   [                   1:0] sample_kind,
    output logic   [StatWidth-LowWidth-1:0] sample_high,
    output logic                            sample_carry,
    output logic   [          LowWidth-1:0] sample_low
);

  localparam int unsigned HighWidth = StatWidth - LowWidth;

  // Counter kinds, as the address offset bits 4:3 of a counter word
  localparam logic [1:0] KindEnq = 2'd0;
  localparam logic [1:0] KindDrop = 2'd1;
  localparam logic [1:0] KindPush = 2'd2;

  logic [HighWidth-1:0] enq_high  [NumQueues];
  logic                 enq_carry [NumQueues];
  logic [ LowWidth-1:0] enq_low   [NumQueues];
  logic [HighWidth-1:0] drop_high [NumQueues];
  logic                 drop_carry[NumQueues];
  logic [ LowWidth-1:0] drop_low  [NumQueues];
  logic [HighWidth-1:0] push_high [NumQueues];
  logic                 push_carry[NumQueues];
  logic [ LowWidth-1:0] push_low  [NumQueues];

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic       enq_inc;
    logic [1:0] drop_inc;
    logic       push_inc;

    // Events of this queue, counted in the cycle they occur, so a drop count
    // can rise by three at once
    assign enq_inc = qstate.link_done && qstate.link_queue == queue_t'(q);
    assign push_inc = qstate.unlink_done && qstate.unlink_queue == queue_t'(q);
    assign drop_inc = 2'(stat.len_drop && stat.len_drop_queue == queue_t'(q))
        + 2'(stat.discard && stat.discard_queue == queue_t'(q))
        + 2'(stat.adm_drop && stat.adm_drop_queue == queue_t'(q));

    utm_stat_counter #(
        .Width   (StatWidth),
        .LowWidth(LowWidth),
        .IncWidth(1)
    ) u_enq (
        .clk  (clk),
        .rst_n(rst_n),
        .inc  (enq_inc),
        .high (enq_high[q]),
        .carry(enq_carry[q]),
        .low  (enq_low[q])
    );

    utm_stat_counter #(
        .Width   (StatWidth),
        .LowWidth(LowWidth),
        .IncWidth(2)
    ) u_drop (
        .clk  (clk),
        .rst_n(rst_n),
        .inc  (drop_inc),
        .high (drop_high[q]),
        .carry(drop_carry[q]),
        .low  (drop_low[q])
    );

    utm_stat_counter #(
        .Width   (StatWidth),
        .LowWidth(LowWidth),
        .IncWidth(1)
    ) u_push (
        .clk  (clk),
        .rst_n(rst_n),
        .inc  (push_inc),
        .high (push_high[q]),
        .carry(push_carry[q]),
        .low  (push_low[q])
    );
  end

  // Sample of the addressed counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_high  <= '0;
      sample_carry <= 1'b0;
      sample_low   <= '0;
    end else if (sample) begin
      case (sample_kind)
        KindEnq: begin
          sample_high  <= enq_high[sample_queue];
          sample_carry <= enq_carry[sample_queue];
          sample_low   <= enq_low[sample_queue];
        end
        KindDrop: begin
          sample_high  <= drop_high[sample_queue];
          sample_carry <= drop_carry[sample_queue];
          sample_low   <= drop_low[sample_queue];
        end
        KindPush: begin
          sample_high  <= push_high[sample_queue];
          sample_carry <= push_carry[sample_queue];
          sample_low   <= push_low[sample_queue];
        end
        default: begin
          sample_high  <= '0;
          sample_carry <= 1'b0;
          sample_low   <= '0;
        end
      endcase
    end
  end

endmodule
