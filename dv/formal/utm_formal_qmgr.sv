// Formal harness of the queue manager alone, with free requests around it
module utm_formal_qmgr
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Writer
    input logic   open_valid,
    input cell_t  open_first,
    input logic   link_valid,
    input queue_t link_queue,
    input cell_t  link_first,
    input cell_t  link_last,
    input len_t   link_length,

    // Scheduler and dequeue
    input logic   pop_want,
    input queue_t pop_queue,
    input logic   released,
    input cell_t  released_first,

    // Pushout
    input logic   unlink_want,
    input queue_t unlink_queue,
    input cell_t  unlink_victim,
    input logic   unlink_confirm,

    // Admission
    input class_t      [ NumQueues-1:0] map,
    input logic        [NumClasses-1:0] link_hold,
    input logic                         slack_active,
    input class_t                       slack_class,
    input logic signed [  CountWidth:0] slack_cells,
    input logic                         walk_guard,
    input queue_t                       walk_queue
);

  utm_adm_if adm ();
  utm_cell_if cells ();
  utm_qlink_if qlink ();
  utm_pop_if pop ();
  utm_pkt_if pkt ();
  utm_unlink_if unlink ();
  utm_qstate_if qstate ();
  utm_class_if cls ();
  utm_po_if po ();
  utm_cfg_if cfg ();
  utm_splice_if discard_splice ();
  utm_splice_if release_splice ();
  utm_splice_if pushout_splice ();

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Packets in the queues or in their outcome strobe. Every one of them holds
  // a first cell of its own, so a link comes only while fewer than NumCells
  // are held.
  logic evict;
  logic [CountWidth:0] held;

  assign evict = unlink.done && unlink.accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + (CountWidth + 1)'(qlink.valid && qlink.ready) -
          (CountWidth + 1)'(pkt.valid) - (CountWidth + 1)'(evict);
    end
  end

  always_comb begin
    if (rst_n && link_valid) begin
      assume (held < (CountWidth + 1)'(NumCells));
      assume ((link_length >= len_t'(MinLenBytes)) && (link_length <= len_t'(MaxLenBytes)));
    end
  end

  // One pop and one unlink in flight, as the scheduler and pushout issue them
  logic pop_waiting;
  logic unlink_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_waiting <= 1'b0;
      unlink_waiting <= 1'b0;
    end else begin
      if (pop.valid && pop.ready) begin
        pop_waiting <= 1'b1;
      end else if (pop.done) begin
        pop_waiting <= 1'b0;
      end
      if (unlink.valid && unlink.ready) begin
        unlink_waiting <= 1'b1;
      end else if (unlink.done) begin
        unlink_waiting <= 1'b0;
      end
    end
  end

  assign qlink.open_valid = open_valid;
  assign qlink.open_first = open_first;
  assign qlink.valid = link_valid;
  assign qlink.queue = link_queue;
  assign qlink.first = link_first;
  assign qlink.last = link_last;
  assign qlink.length = link_length;
  assign pop.valid = rst_n && pop_want && !pop_waiting;
  assign pop.queue = pop_queue;
  assign pkt.released = released;
  assign pkt.released_first = released_first;
  assign unlink.valid = rst_n && unlink_want && !unlink_waiting;
  assign unlink.queue = unlink_queue;
  assign unlink.victim = unlink_victim;
  assign unlink.confirm = unlink_confirm;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      cls.queue_class[q] = map[q];
    end
  end

  assign cls.link_hold = link_hold;
  assign cls.slack_active = slack_active;
  assign cls.slack_class = slack_class;
  assign cls.slack_cells = slack_cells;
  assign cls.walk_guard = walk_guard;
  assign cls.walk_queue = walk_queue;

  utm_qmgr u_qmgr (
      .clk   (clk),
      .rst_n (rst_n),
      .qlink (qlink.qmgr),
      .pop   (pop.qmgr),
      .unlink(unlink.qmgr),
      .pkt   (pkt.qmgr),
      .cls   (cls.user),
      .qstate(qstate.qmgr)
  );

  utm_formal_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm           (adm),
      .cells         (cells),
      .qlink         (qlink),
      .pop           (pop),
      .pkt           (pkt),
      .unlink        (unlink),
      .qstate        (qstate),
      .cls           (cls),
      .po            (po),
      .cfg           (cfg),
      .discard_splice(discard_splice),
      .release_splice(release_splice),
      .pushout_splice(pushout_splice),
      .m_axis_tvalid (1'b0),
      .m_axis_tready (1'b0),
      .m_axis_tkeep  ('0),
      .m_axis_tlast  (1'b0),
      .m_axis_tuser  ('0),
      .pause_rx      ('0)
  );

  // Lemmas of the unbounded packet count
  logic [CountWidth+2:0] queued;

  always_comb begin
    queued = (CountWidth + 3)'(pkt.valid) + (CountWidth + 3)'(evict);
    for (int q = 0; q < NumQueues; q++) begin
      queued += (CountWidth + 3)'(qstate.pkt_count[q]);
    end
    if (rst_n) begin
      lemma_held :
      assert ((held <= (CountWidth + 1)'(NumCells)) && (queued == (CountWidth + 3)'(held)));
    end
  end

  // Reach: one queue holding a packet in every cell
  always_comb begin
    if (rst_n) begin
      reach_full_queue : assert (qstate.pkt_count[0] != count_t'(NumCells));
    end
  end

endmodule
