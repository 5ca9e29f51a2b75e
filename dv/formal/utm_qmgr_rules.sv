// Rules of the queue manager, shared by its stand-in and by the checker on utm_qmgr
module utm_qmgr_rules
  import utm_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           utm_qlink_if                  qlink,
           utm_pop_if                    pop,
           utm_unlink_if                 unlink,
           utm_class_if                  cls,
           utm_qstate_if                 qstate,
    output logic                         link_eligible,
    output logic                         pop_eligible,
    output logic                         unlink_eligible,
    output logic                         stage_valid,
    output logic                         stage_unlink,
    output queue_t                       stage_queue,
    output class_t                       stage_class,
    output cell_t                        stage_victim,
    output logic                         stage_allowed,
    output logic                         stage_accepted,
    output pkt_cells_t                   stage_cells,
    output count_t                       next_count      [NumQueues],
    output count_t                       next_cells      [NumQueues],
    output logic         [NumQueues-1:0] head_known,
    output cell_t                        next_head       [NumQueues],
    output len_t                         next_head_length[NumQueues],
    output logic         [NumQueues-1:0] tail_known,
    output cell_t                        next_tail       [NumQueues],
    output len_t                         next_tail_length[NumQueues],
    output logic         [NumQueues-1:0] shape_ok,
    output logic                         next_pop_done,
    output logic                         next_popped,
    output logic                         next_unlink_done,
    output logic                         next_unlinked,
    output class_t                       next_class,
    output cell_t                        next_first,
    output len_t                         next_length
);

  // Both users read the queue registers from qstate and see the grants on the
  // ready signals, so the stand-in keeps exactly the rules that the checker
  // proves on the queue manager.

  // Wide enough for MaxPktCells cells in each packet that a count can name,
  // with a sign, because one queue can hold a packet in every cell
  localparam int unsigned SpanWidth = $clog2(MaxPktCells * (2 ** CountWidth) + 1) + 1;

  typedef logic signed [SpanWidth-1:0] span_t;

  logic   busy;
  logic   pop_guarded;
  count_t left_count;

  // Descriptor cycle of a pop or an unlink taken in the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= pop.ready || unlink.ready;
    end
    if (pop.ready || unlink.ready) begin
      stage_unlink <= unlink.ready;
      stage_queue  <= unlink.ready ? unlink.queue : pop.queue;
      stage_victim <= unlink.victim;
    end
  end

  // Judged on the queue as every earlier operation left it
  assign stage_allowed = (qstate.pkt_count[stage_queue] != '0) &&
      (!stage_unlink || (qstate.tail[stage_queue] == stage_victim));
  assign stage_cells = stage_unlink ? cells_of(
      qstate.tail_length[stage_queue]
  ) : cells_of(
      qstate.head_length[stage_queue]
  );

  // Pop slack of a run, with the class as in the descriptor cycle. The
  // published slack does not yet hold a limited pop accepted in the cycle
  // before, so we take that one out from our own copy. The slack is free in
  // some tasks and a negative value must refuse, so it is sign-extended before
  // it meets the unsigned cell counts.
  logic stage_limited;
  logic stage_fits;
  logic limited_popped;
  pkt_cells_t limited_cells;
  span_t slack_given;
  span_t slack_spent;
  span_t slack_need;
  span_t slack_left;

  assign stage_class   = cls.queue_class[stage_queue];
  assign stage_limited = !stage_unlink && cls.slack_active && (stage_class < cls.slack_class);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limited_popped <= 1'b0;
    end else begin
      limited_popped <= stage_accepted && stage_limited;
    end
    limited_cells <= stage_cells;
  end

  assign slack_given = span_t'($signed(cls.slack_cells));
  assign slack_spent = limited_popped ? span_t'({1'b0, limited_cells}) : '0;
  assign slack_need = span_t'({1'b0, stage_cells});
  assign slack_left = slack_given - slack_spent - slack_need;
  assign stage_fits = !stage_limited || (slack_left >= 0);
  assign stage_accepted = stage_valid && stage_allowed &&
      (stage_unlink ? unlink.confirm : stage_fits);
  assign busy = stage_valid && stage_allowed && (!stage_unlink || unlink.confirm);
  assign left_count = qstate.pkt_count[stage_queue] - 1'b1;

  // Grants: one operation a cycle. A link waits for any removal from its queue
  // in its descriptor cycle, while a pop waits only for a pop of its queue and
  // an unlink only for an unlink of its queue. A pop or unlink taken behind the
  // other kind on its queue is judged in its own descriptor cycle, on the queue
  // as that one left it.
  assign pop_guarded = cls.walk_guard &&
      ((pop.queue == cls.walk_queue) || (pop.queue == cls.walk_queue + 1'b1));
  assign link_eligible = qlink.valid && !cls.link_hold[cls.queue_class[qlink.queue]] &&
      !(busy && (stage_queue == qlink.queue));
  assign pop_eligible = pop.valid && !pop_guarded &&
      !(busy && !stage_unlink && (stage_queue == pop.queue));
  assign unlink_eligible = unlink.valid && !(busy && stage_unlink && (stage_queue == unlink.queue));

  // Queue registers one cycle on. A removal that leaves two or more packets
  // leaves its new end packet unknown, within the shape below.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      next_count[q] = qstate.pkt_count[q];
      next_cells[q] = qstate.cell_count[q];
      head_known[q] = 1'b1;
      next_head[q] = qstate.head[q];
      next_head_length[q] = qstate.head_length[q];
      tail_known[q] = 1'b1;
      next_tail[q] = qstate.tail[q];
      next_tail_length[q] = qstate.tail_length[q];
      if (qlink.ready && (qlink.queue == queue_t'(q))) begin
        next_count[q] = qstate.pkt_count[q] + 1'b1;
        next_cells[q] = qstate.cell_count[q] + count_t'(cells_of(qlink.length));
        next_tail[q] = qlink.first;
        next_tail_length[q] = qlink.length;
        if (qstate.pkt_count[q] == '0) begin
          next_head[q] = qlink.first;
          next_head_length[q] = qlink.length;
        end
      end else if (stage_accepted && (stage_queue == queue_t'(q))) begin
        next_count[q] = left_count;
        next_cells[q] = qstate.cell_count[q] - count_t'(stage_cells);
        if (stage_unlink && (left_count == count_t'(1))) begin
          next_tail[q] = qstate.head[q];
          next_tail_length[q] = qstate.head_length[q];
        end else if (stage_unlink) begin
          tail_known[q] = left_count == '0;
        end else if (left_count == count_t'(1)) begin
          next_head[q] = qstate.tail[q];
          next_head_length[q] = qstate.tail_length[q];
        end else begin
          head_known[q] = left_count == '0;
        end
      end
    end
  end

  // Shape of every queue: legal end packets, and one to MaxPktCells cells for
  // each packet between them
  function automatic logic legal(len_t length);
    return (length >= len_t'(MinLenBytes)) && (length <= len_t'(MaxLenBytes));
  endfunction

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      span_t ends;
      span_t others;
      ends = span_t'(cells_of(qstate.head_length[q])) + span_t'(cells_of(qstate.tail_length[q]));
      others = span_t'(qstate.pkt_count[q]) - span_t'(2);
      shape_ok[q] = qstate.nonempty[q] == (qstate.pkt_count[q] != '0);
      if (qstate.pkt_count[q] == '0) begin
        shape_ok[q] &= qstate.cell_count[q] == '0;
      end else if (qstate.pkt_count[q] == count_t'(1)) begin
        shape_ok[q] &= legal(qstate.head_length[q]) && (qstate.head[q] == qstate.tail[q]) &&
            (qstate.head_length[q] == qstate.tail_length[q]) &&
            (qstate.cell_count[q] == count_t'(cells_of(qstate.head_length[q])));
      end else begin
        shape_ok[q] &= legal(qstate.head_length[q]) && legal(qstate.tail_length[q]) &&
            (ends + others <= span_t'(qstate.cell_count[q])) &&
            (span_t'(qstate.cell_count[q]) <= ends + span_t'(MaxPktCells) * others);
      end
    end
  end

  // Outcomes one cycle on, with the fields as they stand in the descriptor cycle
  assign next_pop_done = stage_valid && !stage_unlink;
  assign next_popped = stage_accepted && !stage_unlink;
  assign next_unlink_done = stage_valid && stage_unlink;
  assign next_unlinked = stage_accepted && stage_unlink;
  assign next_class = cls.queue_class[stage_queue];
  assign next_first = stage_unlink ? qstate.tail[stage_queue] : qstate.head[stage_queue];
  assign next_length = stage_unlink ? qstate.tail_length[stage_queue] :
      qstate.head_length[stage_queue];

endmodule
