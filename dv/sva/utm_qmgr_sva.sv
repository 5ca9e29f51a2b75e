// Bound checks of the queue manager
module utm_qmgr_sva
  import utm_pkg::*;
#(
    parameter int unsigned WriteDepth = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    link_valid,
    input logic                    link_ready,
    input queue_t                  link_queue,
    input cell_t                   link_first,
    input cell_t                   link_last,
    input len_t                    link_length,
    input logic                    pop_valid,
    input logic                    pop_ready,
    input queue_t                  pop_queue,
    input logic                    pop_done,
    input logic                    pop_accepted,
    input logic                    unlink_valid,
    input logic                    unlink_ready,
    input queue_t                  unlink_queue,
    input cell_t                   unlink_victim,
    input logic                    unlink_done,
    input logic                    unlink_accepted,
    input logic                    pkt_valid,
    input class_t                  queue_class      [NumQueues],
    input logic   [NumClasses-1:0] link_hold,
    input logic   [ NumQueues-1:0] nonempty,
    input cell_t                   head             [NumQueues],
    input len_t                    head_length      [NumQueues],
    input cell_t                   tail             [NumQueues],
    input len_t                    tail_length      [NumQueues],
    input count_t                  pkt_count        [NumQueues],
    input count_t                  cell_count       [NumQueues],
    input logic                    link_strobe,
    input logic                    pop_strobe,
    input logic                    unlink_strobe,
    input logic   [           1:0] reading_valid,
    input logic                    released,
    input logic   [WriteDepth-1:0] write_valid,
    input logic                    unlink_confirm,
    input logic                    walk_guard,
    input queue_t                  walk_queue,
    input logic                    stage_valid,
    input logic                    stage_unlink,
    input logic                    stage_allowed,
    input queue_t                  stage_queue,
    input logic                    stage_unlink_done
);

  logic link_taken;
  logic pop_taken;
  logic unlink_taken;
  int   pops_open;
  int   unlinks_open;

  assign link_taken   = link_valid && link_ready;
  assign pop_taken    = pop_valid && pop_ready;
  assign unlink_taken = unlink_valid && unlink_ready;

  // Requesters hold their requests
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && !link_ready |=> link_valid && $stable(
      {link_queue, link_first, link_last, link_length}
  ))
  else $error("link request dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_queue
  ))
  else $error("pop request dropped or changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_valid && !unlink_ready |=> unlink_valid && $stable(
      {unlink_queue, unlink_victim}
  ))
  else $error("unlink request dropped or changed while waiting");

  // One operation a cycle, none into a held class
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {link_taken, pop_taken, unlink_taken}
  ))
  else $error("two queue operations taken in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_taken |-> !link_hold[queue_class[link_queue]])
  else $error("link taken into a held class");

  // Every taken request completes once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pops_open    <= 0;
      unlinks_open <= 0;
    end else begin
      pops_open    <= pops_open + int'(pop_taken) - int'(pop_done);
      unlinks_open <= unlinks_open + int'(unlink_taken) - int'(unlink_done);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pop_done |-> pops_open > 0)
  else $error("pop done without a pop taken");

  assert property (@(posedge clk) disable iff (!rst_n) unlink_done |-> unlinks_open > 0)
  else $error("unlink done without an unlink taken");

  assert property (@(posedge clk) disable iff (!rst_n) pops_open <= 2 && unlinks_open <= 2)
  else $error("an operation was taken and not completed");

  assert property (@(posedge clk) disable iff (!rst_n) link_taken |=> link_strobe)
  else $error("link taken without link_done");

  assert property (@(posedge clk) disable iff (!rst_n) link_strobe |-> $past(link_taken))
  else $error("link_done without a link");

  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid == (pop_done && pop_accepted) && pop_strobe == pkt_valid)
  else $error("handoff and pop_done disagree with the pop outcome");

  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_strobe == (unlink_done && unlink_accepted))
  else $error("unlink_done disagrees with the unlink outcome");

  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> $past(
      reading_valid
  ) != 2'b11 || $past(
      released
  ))
  else $error("packet handed to dequeue with both reading marks in use");

  // Descriptor write queue, filled from its oldest slot without gaps
  assert property (@(posedge clk) disable iff (!rst_n) ((write_valid >> 1) & ~write_valid) == '0)
  else $error("descriptor write queue has a gap");

  assert property (@(posedge clk) disable iff (!rst_n) link_taken |-> !write_valid[WriteDepth-2])
  else $error("link taken without room for its descriptor writes");

  // Queue register invariants. Each is one check over a vector of every
  // queue, because 64 checks of one queue each cost the simulator far more.
  logic [NumQueues-1:0] flag_wrong;
  logic [NumQueues-1:0] ends_apart;
  logic [NumQueues-1:0] cells_wrong;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      flag_wrong[q] = (pkt_count[q] == '0) != !nonempty[q];
      ends_apart[q] = (pkt_count[q] == count_t'(1)) &&
          !((head[q] == tail[q]) && (head_length[q] == tail_length[q]));
      cells_wrong[q] = !((cell_count[q] >= pkt_count[q]) && (cell_count[q] <= count_t'(NumCells)) &&
                         ((cell_count[q] == '0) == (pkt_count[q] == '0)));
    end
  end

  function automatic int lowest(logic [NumQueues-1:0] queues);
    for (int q = 0; q < NumQueues; q++) begin
      if (queues[q]) return q;
    end
    return -1;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) flag_wrong == '0)
  else $error("queue %0d nonempty flag disagrees with its packet count", lowest(flag_wrong));

  assert property (@(posedge clk) disable iff (!rst_n) ends_apart == '0)
  else $error("queue %0d holds one packet with head and tail apart", lowest(ends_apart));

  assert property (@(posedge clk) disable iff (!rst_n) cells_wrong == '0)
  else
    $error(
        "queue %0d cell count %0d wrapped or disagrees with %0d packets",
        lowest(
            cells_wrong
        ),
        cell_count[lowest(
            cells_wrong
        )],
        pkt_count[lowest(
            cells_wrong
        )]
    );

  // Unlink priority, confirm and the walk guard
  logic stage_holds;
  logic unlink_held;
  logic pop_guarded;

  assign stage_holds = stage_valid && stage_allowed && (!stage_unlink || unlink_confirm);
  assign unlink_held = stage_holds && stage_unlink && stage_queue == unlink_queue;
  assign pop_guarded = walk_guard &&
      (pop_queue == walk_queue || pop_queue == queue_t'(walk_queue + 1'b1));

  assert property (@(posedge clk) disable iff (!rst_n) unlink_valid && !unlink_held |-> unlink_ready)
  else $error("unlink of queue %0d held back by another request", unlink_queue);

  // An unlink in its descriptor cycle holds no pop
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |-> unlink_taken || link_taken || pop_guarded ||
      (stage_holds && !stage_unlink && stage_queue == pop_queue))
  else
    $error("pop of queue %0d held back with no unlink, link, guard or pop of its queue", pop_queue);

  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && stage_unlink |=> unlink_done)
  else $error("unlink in its descriptor cycle not answered");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && stage_unlink && !unlink_confirm |-> !stage_unlink_done)
  else $error("unconfirmed unlink took effect");

  assert property (@(posedge clk) disable iff (!rst_n) pop_taken |-> !pop_guarded)
  else $error("pop of queue %0d taken while the walk guards queue %0d", pop_queue, walk_queue);

  // Links and unlinks never meet the walk
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_guard |-> !link_taken && !stage_unlink_done)
  else $error("link or unlink during the map walk");

endmodule

bind utm_qmgr utm_qmgr_sva #(
    .WriteDepth(WriteDepth)
) u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_valid       (qlink.valid),
    .link_ready       (qlink.ready),
    .link_queue       (qlink.queue),
    .link_first       (qlink.first),
    .link_last        (qlink.last),
    .link_length      (qlink.length),
    .pop_valid        (pop.valid),
    .pop_ready        (pop.ready),
    .pop_queue        (pop.queue),
    .pop_done         (pop.done),
    .pop_accepted     (pop.accepted),
    .unlink_valid     (unlink.valid),
    .unlink_ready     (unlink.ready),
    .unlink_queue     (unlink.queue),
    .unlink_victim    (unlink.victim),
    .unlink_done      (unlink.done),
    .unlink_accepted  (unlink.accepted),
    .pkt_valid        (pkt.valid),
    .queue_class      (cls.queue_class),
    .link_hold        (cls.link_hold),
    .nonempty         (qstate.nonempty),
    .head             (head),
    .head_length      (head_length),
    .tail             (tail),
    .tail_length      (tail_length),
    .pkt_count        (pkt_count),
    .cell_count       (cell_count),
    .link_strobe      (qstate.link_done),
    .pop_strobe       (qstate.pop_done),
    .unlink_strobe    (qstate.unlink_done),
    .reading_valid    (qstate.reading_valid),
    .released         (pkt.released),
    .write_valid      (u_wbuf.entry_valid),
    .unlink_confirm   (unlink.confirm),
    .walk_guard       (cls.walk_guard),
    .walk_queue       (cls.walk_queue),
    .stage_valid      (stage_valid),
    .stage_unlink     (stage_unlink),
    .stage_allowed    (stage_allowed),
    .stage_queue      (stage_queue),
    .stage_unlink_done(stage_unlink_done)
);
