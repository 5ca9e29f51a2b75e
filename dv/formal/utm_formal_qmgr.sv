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

  // First cells of the packets in the queues. A link never names one of them,
  // because a queued packet keeps its cells until it is handed off or evicted.
  logic [NumCells-1:0] queued_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_first <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if ((pkt.valid && (pkt.desc.first == cell_t'(c))) ||
            (evict && (unlink.victim_first == cell_t'(c)))) begin
          queued_first[c] <= 1'b0;
        end
        if (qlink.valid && qlink.ready && (qlink.first == cell_t'(c))) begin
          queued_first[c] <= 1'b1;
        end
      end
    end
  end

  // Cells of the same packets. A link comes only while its cells are free.
  logic [CountWidth:0] held_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_cells <= '0;
    end else begin
      held_cells <= held_cells +
          ((qlink.valid && qlink.ready) ? (CountWidth + 1)'(cells_of(qlink.length)) : '0) -
          (pkt.valid ? (CountWidth + 1)'(cells_of(pkt.desc.length)) : '0) -
          (evict ? (CountWidth + 1)'(cells_of(unlink.victim_length)) : '0);
    end
  end

  always_comb begin
    if (rst_n && link_valid) begin
      assume (held < (CountWidth + 1)'(NumCells));
      assume (held_cells + (CountWidth + 1)'(cells_of(link_length)) <= (CountWidth + 1)'(NumCells));
      assume (!queued_first[link_first]);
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
  logic [CountWidth+2:0] queued_cells;

  always_comb begin
    queued_cells = (pkt.valid ? (CountWidth + 3)'(cells_of(pkt.desc.length)) : '0) +
        (evict ? (CountWidth + 3)'(cells_of(unlink.victim_length)) : '0);
    for (int q = 0; q < NumQueues; q++) begin
      queued_cells += (CountWidth + 3)'(qstate.cell_count[q]);
    end
  end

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

  // Lemmas of the unbounded rules: the packet lists as the descriptor RAM and
  // its write queue hold them. A list is walked from its head along the next
  // pointers, and the walk must name exactly the packets linked to that queue
  // and not yet handed off or evicted, end at the tail, and add up to the
  // queue's cells. Prev pointers are checked behind the head only, because a
  // pop leaves the new head's prev pointing at the packet it took.
  typedef struct packed {
    cell_t next;
    len_t  next_length;
    cell_t prev;
    len_t  prev_length;
    cell_t last;
  } desc_t;

  localparam int unsigned WriteDepth = 4;

  queue_t linked_queue[NumCells];
  logic [NumCells-1:0] live;
  desc_t view[NumCells];

  always_ff @(posedge clk) begin
    if (qlink.valid && qlink.ready) begin
      linked_queue[qlink.first] <= qlink.queue;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      live[c] = queued_first[c] && !(pkt.valid && (pkt.desc.first == cell_t'(c))) &&
          !(evict && (unlink.victim_first == cell_t'(c)));
      view[c] = u_qmgr.u_desc_ram.g_flops.mem[c];
    end
    for (int age = 0; age < WriteDepth; age++) begin
      logic [1:0] slot;
      slot = u_qmgr.u_wbuf.read_ptr + 2'(age);
      for (int c = 0; c < NumCells; c++) begin
        if (u_qmgr.u_wbuf.entry_valid[age] && (u_qmgr.u_wbuf.entry_addr[slot] == cell_t'(c))) begin
          view[c] = (view[c] & ~u_qmgr.u_wbuf.entry_mask[slot]) |
              (u_qmgr.u_wbuf.entry_data[slot] & u_qmgr.u_wbuf.entry_mask[slot]);
        end
      end
    end
  end

  function automatic logic legal(len_t length);
    return (length >= len_t'(MinLenBytes)) && (length <= len_t'(MaxLenBytes));
  endfunction

  // Ranks: every linked packet gets its queue's next sequence number, and its
  // rank is that number less the sequence number of the queue's head. The
  // strobes of this cycle are already out of the queue registers.
  typedef logic [CountWidth-1:0] seq_t;

  seq_t seq[NumCells];
  len_t linked_length[NumCells];
  seq_t head_seq[NumQueues];
  seq_t end_seq[NumQueues];
  seq_t head_seq_now[NumQueues];
  seq_t end_seq_now[NumQueues];

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      head_seq_now[q] = head_seq[q] + seq_t'(pkt.valid && (pkt.desc.queue == queue_t'(q)));
      end_seq_now[q]  = end_seq[q] - seq_t'(evict && (qstate.unlink_queue == queue_t'(q)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        head_seq[q] <= '0;
        end_seq[q]  <= '0;
      end
    end else begin
      head_seq <= head_seq_now;
      end_seq  <= end_seq_now;
      if (qlink.valid && qlink.ready) begin
        end_seq[qlink.queue] <= end_seq_now[qlink.queue] + 1'b1;
      end
    end
    if (qlink.valid && qlink.ready) begin
      seq[qlink.first] <= end_seq_now[qlink.queue];
      linked_length[qlink.first] <= qlink.length;
    end
  end

  logic ranks_ok;

  always_comb begin
    count_t members[NumQueues];
    logic [CountWidth+2:0] sum[NumQueues];
    ranks_ok = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      members[q] = '0;
      sum[q] = '0;
      ranks_ok &= (end_seq_now[q] - head_seq_now[q]) == seq_t'(qstate.pkt_count[q]);
      if (qstate.pkt_count[q] != '0) begin
        ranks_ok &= live[qstate.head[q]] && (linked_queue[qstate.head[q]] == queue_t'(q)) &&
            (qstate.head_length[q] == linked_length[qstate.head[q]]) &&
            live[qstate.tail[q]] && (linked_queue[qstate.tail[q]] == queue_t'(q)) &&
            (qstate.tail_length[q] == linked_length[qstate.tail[q]]);
      end
    end
    for (int c = 0; c < NumCells; c++) begin
      if (live[c]) begin
        queue_t q;
        seq_t   rank;
        count_t count;
        cell_t  next_cell;
        cell_t  prev_cell;
        q = linked_queue[c];
        rank = seq[c] - head_seq_now[q];
        count = qstate.pkt_count[q];
        next_cell = view[c].next;
        prev_cell = view[c].prev;
        members[q] += 1'b1;
        sum[q] += (CountWidth + 3)'(cells_of(linked_length[c]));
        ranks_ok &= (count_t'(rank) < count) && legal(
            linked_length[c]
        ) && ((rank == '0) == (qstate.head[q] == cell_t'(c))) &&
            ((count_t'(rank) + 1'b1 == count) == (qstate.tail[q] == cell_t'(c)));
        if (count_t'(rank) + 1'b1 < count) begin
          ranks_ok &= live[next_cell] && (linked_queue[next_cell] == q) &&
              (seq[next_cell] == seq[c] + 1'b1) && (view[c].next_length == linked_length[next_cell]);
        end
        if (rank != '0) begin
          ranks_ok &= live[prev_cell] && (linked_queue[prev_cell] == q) &&
              (seq[prev_cell] == seq[c] - 1'b1) && (view[c].prev_length == linked_length[prev_cell]);
        end
        for (int d = c + 1; d < NumCells; d++) begin
          if (live[d] && (linked_queue[d] == q)) begin
            ranks_ok &= seq[d] != seq[c];
          end
        end
      end
    end
    for (int q = 0; q < NumQueues; q++) begin
      ranks_ok &= (members[q] == qstate.pkt_count[q]) &&
          (sum[q] == (CountWidth + 3)'(qstate.cell_count[q]));
    end
  end

  // The checker's descriptor cycle is the queue manager's
  logic stage_ok;

  always_comb begin
    stage_ok = (u_props.u_ghost_lists.stage_valid == u_qmgr.stage_valid) &&
        !(u_qmgr.stage_valid && u_qmgr.stage_after_pop && !u_qmgr.stage_unlink);
    if (u_qmgr.stage_valid && u_qmgr.stage_allowed) begin
      stage_ok &= (u_qmgr.stage_single == (qstate.pkt_count[u_qmgr.stage_queue] == count_t'(1))) &&
          (u_qmgr.read_desc == view[u_qmgr.stage_first]);
    end
    if (u_qmgr.stage_valid) begin
      stage_ok &= (u_props.u_ghost_lists.stage_unlink == u_qmgr.stage_unlink) &&
          (u_props.u_ghost_lists.stage_queue == u_qmgr.stage_queue) &&
          (u_props.u_ghost_lists.stage_class == u_qmgr.stage_class) &&
          (u_props.u_ghost_lists.stage_allowed == u_qmgr.stage_allowed) &&
          (u_qmgr.stage_select == NumQueues'(1) << u_qmgr.stage_queue) &&
          (u_qmgr.stage_cells == u_props.u_ghost_lists.stage_cells) &&
          (u_qmgr.stage_first == (u_qmgr.stage_unlink ? qstate.tail[u_qmgr.stage_queue] :
                                  qstate.head[u_qmgr.stage_queue])) &&
          (u_qmgr.stage_length == (u_qmgr.stage_unlink ? qstate.tail_length[u_qmgr.stage_queue] :
                                   qstate.head_length[u_qmgr.stage_queue]));
    end
  end

  cell_t walk_cell[NumQueues][NumCells];
  len_t walk_length[NumQueues][NumCells];
  logic [NumQueues-1:0] lists_ok;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      count_t members;
      logic [CountWidth+2:0] sum;
      walk_cell[q][0]   = qstate.head[q];
      walk_length[q][0] = qstate.head_length[q];
      for (int i = 1; i < NumCells; i++) begin
        walk_cell[q][i]   = view[walk_cell[q][i-1]].next;
        walk_length[q][i] = view[walk_cell[q][i-1]].next_length;
      end
      lists_ok[q] = 1'b1;
      sum = '0;
      for (int i = 0; i < NumCells; i++) begin
        if (count_t'(i) < qstate.pkt_count[q]) begin
          lists_ok[q] &= legal(
              walk_length[q][i]
          ) && live[walk_cell[q][i]] && (linked_queue[walk_cell[q][i]] == queue_t'(q));
          sum += (CountWidth + 3)'(cells_of(walk_length[q][i]));
          if (i > 0) begin
            lists_ok[q] &= (view[walk_cell[q][i]].prev == walk_cell[q][i-1]) &&
                (view[walk_cell[q][i]].prev_length == walk_length[q][i-1]);
          end
        end
        if (count_t'(i + 1) == qstate.pkt_count[q]) begin
          lists_ok[q] &= (walk_cell[q][i] == qstate.tail[q]) &&
              (walk_length[q][i] == qstate.tail_length[q]);
        end
      end
      lists_ok[q] &= sum == (CountWidth + 3)'(qstate.cell_count[q]);
      members = '0;
      for (int c = 0; c < NumCells; c++) begin
        if (live[c] && (linked_queue[c] == queue_t'(q))) begin
          logic found;
          found = 1'b0;
          for (int i = 0; i < NumCells; i++) begin
            found |= (count_t'(i) < qstate.pkt_count[q]) && (walk_cell[q][i] == cell_t'(c));
          end
          lists_ok[q] &= found;
          members += 1'b1;
        end
      end
      lists_ok[q] &= members == qstate.pkt_count[q];
    end
    if (rst_n) begin
      lemma_requests :
      assert ((pop_waiting == ((u_qmgr.stage_valid && !u_qmgr.stage_unlink) ||
                                                pop.done)) &&
                               (unlink_waiting == ((u_qmgr.stage_valid && u_qmgr.stage_unlink) ||
                                                   unlink.done)) &&
                               !(u_qmgr.stage_valid && !u_qmgr.stage_unlink && pop.done) &&
                               !(u_qmgr.stage_valid && u_qmgr.stage_unlink && unlink.done));
      lemma_cells :
      assert ((held_cells <= (CountWidth + 1)'(NumCells)) &&
                            (queued_cells == (CountWidth + 3)'(held_cells)));
      lemma_stage : assert (stage_ok);
      lemma_rules : assert (u_props.list_rules == '1);
      lemma_lists : assert (lists_ok == '1);
      lemma_ranks : assert (ranks_ok);
      lemma_write_queue :
      assert ((u_qmgr.u_wbuf.count <= 3'(WriteDepth)) &&
                                  (u_qmgr.u_wbuf.write_ptr ==
                                   u_qmgr.u_wbuf.read_ptr + 2'(u_qmgr.u_wbuf.count)));
    end
  end

endmodule
