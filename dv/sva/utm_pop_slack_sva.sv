// Checker of the pop slack across admission and the queue manager
module utm_pop_slack_sva
  import utm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       running,
    input sum_t       slack,
    input logic       pop_below,
    input pkt_cells_t pop_cells,
    input logic       stage_valid,
    input logic       stage_unlink,
    input logic       stage_allowed,
    input logic       pop_limited,
    input pkt_cells_t stage_cells,
    input logic       stage_pop_done,
    input logic       limited_popped,
    input pkt_cells_t limited_cells
);

  logic limited_check;
  int   own_spent;
  int   admit_spent;

  assign limited_check = running && stage_valid && !stage_unlink && stage_allowed && pop_limited;
  assign own_spent = limited_popped ? int'(limited_cells) : 0;
  assign admit_spent = pop_below ? int'(pop_cells) : 0;

  // The queue manager's own copy of the pop strobed now is the one admission subtracts
  a_own_pop_matches :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> own_spent == admit_spent);

  // A limited pop in a run is taken exactly when it fits in admission's slack
  // less the pop strobed in the same cycle
  a_limited_pop_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   limited_check |-> stage_pop_done == (int'(stage_cells) <= int'(slack) - admit_spent));

endmodule

bind utm_top utm_pop_slack_sva u_pop_slack_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (u_admit.state == u_admit.Run),
    .slack         (u_admit.slack),
    .pop_below     (u_admit.pop_below),
    .pop_cells     (u_admit.qstate.pop_cells),
    .stage_valid   (u_qmgr.stage_valid),
    .stage_unlink  (u_qmgr.stage_unlink),
    .stage_allowed (u_qmgr.stage_allowed),
    .pop_limited   (u_qmgr.pop_limited),
    .stage_cells   (u_qmgr.stage_cells),
    .stage_pop_done(u_qmgr.stage_pop_done),
    .limited_popped(u_qmgr.limited_popped),
    .limited_cells (u_qmgr.limited_cells)
);
