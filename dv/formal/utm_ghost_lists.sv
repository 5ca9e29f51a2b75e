// Rules of the queue manager stand-in, checked one cycle at a time on the queue manager
module utm_ghost_lists
  import utm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           utm_qlink_if        qlink,
           utm_pop_if          pop,
           utm_unlink_if       unlink,
           utm_pkt_if          pkt,
           utm_class_if        cls,
           utm_qstate_if       qstate,
    output logic         [4:0] rules_ok
);

  // Each rule bit: grants, queue registers after each operation, end packets
  // that the counts allow, outcomes and their fields. Every queue register is
  // predicted from the published state of the cycle before, so the stand-in
  // can follow any sequence that this checker accepts.
  typedef logic signed [CountWidth+3:0] span_t;

  logic stage_valid;
  logic stage_unlink;
  queue_t stage_queue;
  class_t stage_class;
  cell_t stage_victim;
  logic stage_allowed;
  logic stage_limited;
  logic stage_fits;
  logic stage_accepted;
  logic busy;
  pkt_cells_t stage_cells;
  count_t left_count;
  logic link_eligible;
  logic pop_eligible;
  logic unlink_eligible;
  logic pop_guarded;
  logic grants_ok;
  logic registers_ok;
  logic shape_ok;
  logic outcomes_ok;
  logic fields_ok;

  // Descriptor cycle, judged on the published state
  assign stage_allowed = (qstate.pkt_count[stage_queue] != '0) &&
      (!stage_unlink || (qstate.tail[stage_queue] == stage_victim));
  assign stage_limited = !stage_unlink && cls.slack_active && (stage_class < cls.slack_class);
  assign stage_cells = stage_unlink ? cells_of(
      qstate.tail_length[stage_queue]
  ) : cells_of(
      qstate.head_length[stage_queue]
  );
  assign stage_fits = !stage_limited || (cls.slack_cells >= $signed({1'b0, count_t'(stage_cells)}));
  assign stage_accepted = stage_valid && stage_allowed &&
      (stage_unlink ? unlink.confirm : stage_fits);
  assign busy = stage_valid && stage_allowed && (!stage_unlink || unlink.confirm);
  assign left_count = qstate.pkt_count[stage_queue] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= pop.ready || unlink.ready;
    end
    if (pop.ready || unlink.ready) begin
      stage_unlink <= unlink.ready;
      stage_queue  <= unlink.ready ? unlink.queue : pop.queue;
      stage_class  <= cls.queue_class[pop.queue];
      stage_victim <= unlink.victim;
    end
  end

  // Grants
  assign pop_guarded = cls.walk_guard &&
      ((pop.queue == cls.walk_queue) || (pop.queue == cls.walk_queue + 1'b1));
  assign link_eligible = qlink.valid && !cls.link_hold[cls.queue_class[qlink.queue]] &&
      !(busy && (stage_queue == qlink.queue));
  assign pop_eligible = pop.valid && !pop_guarded && !(busy && (stage_queue == pop.queue));
  assign unlink_eligible = unlink.valid && !(busy && stage_unlink && (stage_queue == unlink.queue));

  assign grants_ok = (!qlink.ready || link_eligible) && (!pop.ready || pop_eligible) &&
      (unlink.ready == unlink_eligible) &&
      (2'(qlink.ready) + 2'(pop.ready) + 2'(unlink.ready) <= 2'd1);

  // Queue registers one cycle on, with a free new end packet where two or more stay
  count_t expect_count[NumQueues];
  count_t expect_cells[NumQueues];
  logic [NumQueues-1:0] keep_head;
  logic [NumQueues-1:0] keep_tail;
  cell_t expect_head[NumQueues];
  len_t expect_head_length[NumQueues];
  cell_t expect_tail[NumQueues];
  len_t expect_tail_length[NumQueues];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      expect_count[q] <= qstate.pkt_count[q];
      expect_cells[q] <= qstate.cell_count[q];
      keep_head[q] <= qstate.pkt_count[q] != '0;
      keep_tail[q] <= qstate.pkt_count[q] != '0;
      expect_head[q] <= qstate.head[q];
      expect_head_length[q] <= qstate.head_length[q];
      expect_tail[q] <= qstate.tail[q];
      expect_tail_length[q] <= qstate.tail_length[q];
      if (qlink.ready && (qlink.queue == queue_t'(q))) begin
        expect_count[q] <= qstate.pkt_count[q] + 1'b1;
        expect_cells[q] <= qstate.cell_count[q] + count_t'(cells_of(qlink.length));
        keep_tail[q] <= 1'b1;
        expect_tail[q] <= qlink.first;
        expect_tail_length[q] <= qlink.length;
        if (qstate.pkt_count[q] == '0) begin
          keep_head[q] <= 1'b1;
          expect_head[q] <= qlink.first;
          expect_head_length[q] <= qlink.length;
        end
      end else if (stage_accepted && (stage_queue == queue_t'(q))) begin
        expect_count[q] <= left_count;
        expect_cells[q] <= qstate.cell_count[q] - count_t'(stage_cells);
        if (stage_unlink) begin
          keep_tail[q] <= left_count == count_t'(1);
          expect_tail[q] <= qstate.head[q];
          expect_tail_length[q] <= qstate.head_length[q];
        end else begin
          keep_head[q] <= left_count == count_t'(1);
          expect_head[q] <= qstate.tail[q];
          expect_head_length[q] <= qstate.tail_length[q];
        end
      end
    end
  end

  logic primed;

  always_ff @(posedge clk) begin
    primed <= rst_n;
  end

  always_comb begin
    registers_ok = 1'b1;
    shape_ok = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      span_t ends;
      span_t others;
      logic  legal_head;
      logic  legal_tail;
      if (primed) begin
        registers_ok &= (qstate.pkt_count[q] == expect_count[q]) &&
            (qstate.cell_count[q] == expect_cells[q]) &&
            (qstate.nonempty[q] == (qstate.pkt_count[q] != '0));
        if (keep_head[q] && (expect_count[q] != '0)) begin
          registers_ok &= (qstate.head[q] == expect_head[q]) &&
              (qstate.head_length[q] == expect_head_length[q]);
        end
        if (keep_tail[q] && (expect_count[q] != '0)) begin
          registers_ok &= (qstate.tail[q] == expect_tail[q]) &&
              (qstate.tail_length[q] == expect_tail_length[q]);
        end
      end
      legal_head = (qstate.head_length[q] >= len_t'(MinLenBytes)) &&
          (qstate.head_length[q] <= len_t'(MaxLenBytes));
      legal_tail = (qstate.tail_length[q] >= len_t'(MinLenBytes)) &&
          (qstate.tail_length[q] <= len_t'(MaxLenBytes));
      ends = span_t'(cells_of(qstate.head_length[q])) + span_t'(cells_of(qstate.tail_length[q]));
      others = span_t'(qstate.pkt_count[q]) - span_t'(2);
      if (qstate.pkt_count[q] == '0) begin
        shape_ok &= qstate.cell_count[q] == '0;
      end else if (qstate.pkt_count[q] == count_t'(1)) begin
        shape_ok &= legal_head && (qstate.head[q] == qstate.tail[q]) &&
            (qstate.head_length[q] == qstate.tail_length[q]) &&
            (qstate.cell_count[q] == count_t'(cells_of(qstate.head_length[q])));
      end else begin
        shape_ok &= legal_head && legal_tail && (ends + others <= span_t'(qstate.cell_count[q])) &&
            (span_t'(qstate.cell_count[q]) <= ends + span_t'(MaxPktCells) * others);
      end
    end
  end

  // Outcomes a cycle after the descriptor cycle
  logic expect_link_done;
  logic expect_pop_done;
  logic expect_popped;
  logic expect_unlink_done;
  logic expect_unlinked;
  queue_t expect_link_queue;
  pkt_cells_t expect_link_cells;
  queue_t expect_queue;
  class_t expect_class;
  cell_t expect_first;
  len_t expect_length;
  pkt_cells_t expect_moved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_link_done   <= 1'b0;
      expect_pop_done    <= 1'b0;
      expect_popped      <= 1'b0;
      expect_unlink_done <= 1'b0;
      expect_unlinked    <= 1'b0;
    end else begin
      expect_link_done   <= qlink.ready;
      expect_pop_done    <= stage_valid && !stage_unlink;
      expect_popped      <= stage_accepted && !stage_unlink;
      expect_unlink_done <= stage_valid && stage_unlink;
      expect_unlinked    <= stage_accepted && stage_unlink;
    end
    expect_link_queue <= qlink.queue;
    expect_link_cells <= cells_of(qlink.length);
    expect_queue <= stage_queue;
    expect_class <= cls.queue_class[stage_queue];
    expect_first <= stage_unlink ? qstate.tail[stage_queue] : qstate.head[stage_queue];
    expect_length <= stage_unlink ? qstate.tail_length[stage_queue] :
        qstate.head_length[stage_queue];
    expect_moved <= stage_cells;
  end

  assign outcomes_ok = (qstate.link_done == expect_link_done) &&
      (pop.done == expect_pop_done) && (!pop.done || (pop.accepted == expect_popped)) &&
      (pkt.valid == expect_popped) && (qstate.pop_done == expect_popped) &&
      (unlink.done == expect_unlink_done) && (!unlink.done || (unlink.accepted == expect_unlinked)) &&
      (qstate.unlink_done == expect_unlinked);

  assign fields_ok = (!qstate.link_done || ((qstate.link_queue == expect_link_queue) &&
                                            (qstate.link_cells == expect_link_cells))) &&
      (!pkt.valid || ((pkt.desc.first == expect_first) && (pkt.desc.length == expect_length) &&
                      (pkt.desc.queue == expect_queue) && (pkt.desc.klass == expect_class) &&
                      (qstate.pop_queue == expect_queue) && (qstate.pop_cells == expect_moved))) &&
      (!qstate.unlink_done || ((unlink.victim_first == expect_first) &&
                               (unlink.victim_length == expect_length) &&
                               (qstate.unlink_queue == expect_queue) &&
                               (qstate.unlink_cells == expect_moved)));

  assign rules_ok = {fields_ok, outcomes_ok, shape_ok, registers_ok, grants_ok};

endmodule
