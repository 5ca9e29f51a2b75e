// Checker of pushout: unlink and splice handshakes, victim classes and the splice queue
module utm_pushout_sva
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic run,
    input logic [NumClasses-1:0] victim_classes,
    input class_t queue_class[NumQueues],
    input logic unlink_valid,
    input logic unlink_ready,
    input queue_t unlink_queue,
    input cell_t unlink_victim,
    input logic unlink_done,
    input logic unlink_accepted,
    input len_t unlink_length,
    input pkt_cells_t victim_cells,
    input logic qstate_unlink_done,
    input queue_t qstate_unlink_queue,
    input queue_t victim_queue,
    input logic splice_valid,
    input logic splice_ready,
    input cell_t splice_first,
    input cell_t splice_last,
    input logic [2:0] splice_count,
    input logic done,
    input logic credit_valid,
    input logic decide,
    input count_t deficit,
    input logic signed [CountWidth:0] excess[NumClasses],
    input class_t credit_class,
    input pkt_cells_t credit_cells,
    input logic unlink_confirm,
    input logic offer_speculative,
    input logic pop_strobe
);

  // One unlink at a time, answered once
  logic waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) waiting <= 1'b0;
    else if (unlink_valid && unlink_ready) waiting <= 1'b1;
    else if (unlink_done) waiting <= 1'b0;
  end

  // A speculative offer that is not taken is withdrawn
  a_unlink_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unlink_valid && !unlink_ready && !offer_speculative |=> unlink_valid && $stable(
      unlink_queue
  ) && $stable(
      unlink_victim
  ));
  a_unlink_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_done |-> waiting);
  a_one_unlink :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && !unlink_done |-> !unlink_valid);
  a_victim_class :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unlink_valid |-> victim_classes[queue_class[unlink_queue]]);

  // The victim qmgr took is the one we priced, seen by admission in the same cycle
  a_victim_cells :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_done && unlink_accepted |-> cells_of(
      unlink_length
  ) == victim_cells);
  a_victim_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (unlink_done && unlink_accepted) == qstate_unlink_done &&
                   (!qstate_unlink_done || qstate_unlink_queue == victim_queue));

  // Splice handshake and queue
  a_splice_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   splice_valid && !splice_ready |=> splice_valid && $stable(
      splice_first
  ) && $stable(
      splice_last
  ));
  a_splice_depth :
  assert property (@(posedge clk) disable iff (!rst_n) splice_count <= 3'd4);

  // Runs
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !run);
  a_done_credits :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> credit_valid);

  // Speculative unlinks: offered only on a decide, confirmed only by a start
  logic staging;
  logic speculative;
  logic unconfirmed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging     <= 1'b0;
      speculative <= 1'b0;
      unconfirmed <= 1'b0;
    end else begin
      staging <= unlink_valid && unlink_ready;
      if (unlink_valid && unlink_ready) speculative <= offer_speculative;
      unconfirmed <= staging && !unlink_confirm;
    end
  end

  a_speculative_decide :
  assert property (@(posedge clk) disable iff (!rst_n) offer_speculative |-> decide && !run);
  a_confirm :
  assert property (@(posedge clk) disable iff (!rst_n)
                   staging |-> unlink_confirm == (!speculative || start));
  a_unconfirmed_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unconfirmed |-> unlink_done && !unlink_accepted && !credit_valid);
  a_credit_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid |-> run);
  a_unlink_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_valid |-> decide || start || run);
  a_credit_lower :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid |-> victim_classes[credit_class]);

  // Shortfall of the run from admission's own figures: each victim returns
  // min(cells, O - R) of its class as admission holds them before the credit
  logic signed [CountWidth+1:0] shortfall;
  logic signed [CountWidth+1:0] returned;
  logic signed [CountWidth+1:0] credit_excess;

  assign credit_excess = (CountWidth + 2)'(excess[credit_class]);
  assign returned = credit_excess <= 0 ? '0 :
      (credit_excess < (CountWidth + 2)'(credit_cells) ? credit_excess :
       (CountWidth + 2)'(credit_cells));

  always_ff @(posedge clk) begin
    if (!rst_n) shortfall <= '0;
    else if (start) shortfall <= (CountWidth + 2)'(deficit);
    else if (credit_valid) shortfall <= shortfall - returned;
  end

  a_start_short :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> deficit != '0);
  a_victim_returns :
  assert property (@(posedge clk) disable iff (!rst_n) credit_valid |-> returned > 0);
  a_done_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_valid |-> done == (shortfall - returned <= 0));

  // Two cycles a victim: an accepted victim that is not enough is followed at
  // once, unless the splice queue is full or a pop emptied the next queue
  a_victim_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_valid && !done && splice_count < 3'd3 && !pop_strobe |-> unlink_valid);

endmodule

bind utm_pushout utm_pushout_sva u_pushout_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .start              (po.start),
    .run                (run),
    .victim_classes     (po.victim_classes),
    .queue_class        (cls.queue_class),
    .unlink_valid       (unlink.valid),
    .unlink_ready       (unlink.ready),
    .unlink_queue       (unlink.queue),
    .unlink_victim      (unlink.victim),
    .unlink_done        (unlink.done),
    .unlink_accepted    (unlink.accepted),
    .unlink_length      (unlink.victim_length),
    .victim_cells       (victim_cells),
    .qstate_unlink_done (qstate.unlink_done),
    .qstate_unlink_queue(qstate.unlink_queue),
    .victim_queue       (victim_queue),
    .splice_valid       (splice.valid),
    .splice_ready       (splice.ready),
    .splice_first       (splice.first),
    .splice_last        (splice.last),
    .splice_count       (3'(splice_count)),
    .done               (po.done),
    .credit_valid       (po.credit_valid),
    .decide             (po.decide),
    .deficit            (po.deficit),
    .excess             (po.excess),
    .credit_class       (po.credit_class),
    .credit_cells       (po.credit_cells),
    .unlink_confirm     (unlink.confirm),
    .offer_speculative  (offer_speculative),
    .pop_strobe         (qstate.pop_done)
);
