// Bound checker of the registers
module utm_regs_sva
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    input logic [ 2:0] error,
    input logic [ 2:0] irq_enable,
    input logic [31:0] length_errors,
    input logic [31:0] class_mismatch,

    input logic            ing_pending,
    input logic            ing_refused,
    input logic            ing_applied,
    input logic            egr_pending,
    input logic            egr_apply,
    input port_sched_cfg_t port
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset
  a_reset_quiet :
  assert property (!rst_n |=> !pready && !pslverr && !irq);

  // APB4 host rules
  a_setup_then_access :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_enable_needs_select :
  assert property (disable iff (!rst_n) penable |-> psel);

  a_access_stable :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // APB4 completer rules
  a_ready_in_access :
  assert property (disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (disable iff (!rst_n) pslverr |-> pready);

  a_ready_bound :
  assert property (disable iff (!rst_n) psel && !penable |-> ##[1:3] pready);

  // Interrupt
  a_irq :
  assert property (disable iff (!rst_n) ##1 irq == $past(|(error & irq_enable)));

  // Wrapping event counters
  a_length_errors_step :
  assert property (disable iff (!rst_n) ##1 length_errors - $past(length_errors) <= 32'd2);

  a_class_mismatch_step :
  assert property (disable iff (!rst_n) ##1 class_mismatch - $past(class_mismatch) <= 32'd1);

  // Apply handshakes
  localparam int unsigned CommitRefusedBit = 1;

  a_ing_pending_falls :
  assert property (disable iff (!rst_n) ing_pending ##1 !ing_pending |-> $past(
      ing_applied || ing_refused
  ));

  a_ing_strobes_pending :
  assert property (disable iff (!rst_n) ing_refused || ing_applied |-> ing_pending);

  a_egr_pending_rises :
  assert property (disable iff (!rst_n) !egr_pending ##1 egr_pending |-> $past(ing_applied));

  a_ing_refusal_flagged :
  assert property (disable iff (!rst_n) ing_refused |=> error[CommitRefusedBit]);

  a_egr_pending_falls :
  assert property (disable iff (!rst_n) egr_pending ##1 !egr_pending |-> $past(egr_apply));

  a_port_held :
  assert property (disable iff (!rst_n) ##1 !$past(egr_apply && egr_pending) |-> $stable(port));

endmodule

bind utm_regs utm_regs_sva u_regs_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .error         (error),
    .irq_enable    (irq_enable),
    .length_errors (length_errors),
    .class_mismatch(class_mismatch),
    .ing_pending   (cfg.ing_pending),
    .ing_refused   (cfg.ing_refused),
    .ing_applied   (cfg.ing_applied),
    .egr_pending   (cfg.egr_pending),
    .egr_apply     (cfg.egr_apply),
    .port          (cfg.port)
);
