// Checker of pushout: unlink and splice handshakes, victim classes and the splice queue
module utm_pushout_sva
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic idle,
    input logic [NumClasses-1:0] victim_classes,
    input class_t queue_class[NumQueues],
    input logic unlink_valid,
    input logic unlink_ready,
    input queue_t unlink_queue,
    input cell_t unlink_victim,
    input logic unlink_done,
    input logic unlink_accepted,
    input len_t unlink_length,
    input len_t victim_length,
    input logic qstate_unlink_done,
    input queue_t qstate_unlink_queue,
    input queue_t victim_queue,
    input logic splice_valid,
    input logic splice_ready,
    input cell_t splice_first,
    input cell_t splice_last,
    input logic [2:0] splice_count,
    input logic done,
    input logic credit_valid
);

  // One unlink at a time, answered once
  logic waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) waiting <= 1'b0;
    else if (unlink_valid && unlink_ready) waiting <= 1'b1;
    else if (unlink_done) waiting <= 1'b0;
  end

  a_unlink_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unlink_valid && !unlink_ready |=> unlink_valid && $stable(
      unlink_queue
  ) && $stable(
      unlink_victim
  ));
  a_unlink_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n) unlink_done |-> waiting);
  a_one_unlink :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> !unlink_valid);
  a_victim_class :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unlink_valid |-> victim_classes[queue_class[unlink_queue]]);

  // The victim qmgr took is the one we priced, seen by admission in the same cycle
  a_victim_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   unlink_done && unlink_accepted |-> unlink_length == victim_length);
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
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
  a_done_credits :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> credit_valid);

endmodule

bind utm_pushout utm_pushout_sva u_pushout_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .start              (po.start),
    .idle               (state == Idle),
    .victim_classes     (po.victim_classes),
    .queue_class        (cls.queue_class),
    .unlink_valid       (unlink.valid),
    .unlink_ready       (unlink.ready),
    .unlink_queue       (unlink.queue),
    .unlink_victim      (unlink.victim),
    .unlink_done        (unlink.done),
    .unlink_accepted    (unlink.accepted),
    .unlink_length      (unlink.victim_length),
    .victim_length      (victim_length),
    .qstate_unlink_done (qstate.unlink_done),
    .qstate_unlink_queue(qstate.unlink_queue),
    .victim_queue       (victim_queue),
    .splice_valid       (splice.valid),
    .splice_ready       (splice.ready),
    .splice_first       (splice.first),
    .splice_last        (splice.last),
    .splice_count       (3'(splice_count)),
    .done               (po.done),
    .credit_valid       (po.credit_valid)
);
