// Queue manager stand-in that keeps each queue as counts and its two end packets
module utm_env_lists
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         take_link,
    input logic         take_pop,
    input cell_t        next_first,
    input len_t         next_length,
    input cell_t        prev_first,
    input len_t         prev_length,
          utm_qlink_if  qlink,
          utm_pop_if    pop,
          utm_unlink_if unlink,
          utm_pkt_if    pkt,
          utm_class_if  cls,
          utm_qstate_if qstate
);

  // A queue is its packet and cell counts and its head and tail packets. The
  // packets between them are not kept. A removal that leaves two or more
  // packets names any new end packet that the counts still allow.
  typedef logic [CountWidth+2:0] span_t;

  count_t count[NumQueues];
  count_t cells[NumQueues];
  cell_t head_first[NumQueues];
  len_t head_length[NumQueues];
  cell_t tail_first[NumQueues];
  len_t tail_length[NumQueues];

  // Descriptor cycle of a pop or an unlink taken in the cycle before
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

  logic link_eligible;
  logic pop_eligible;
  logic unlink_eligible;
  logic link_go;
  logic pop_go;
  logic unlink_go;
  logic pop_guarded;

  // The stage is judged on the queue as every earlier operation left it
  assign stage_allowed = (count[stage_queue] != '0) &&
      (!stage_unlink || (tail_first[stage_queue] == stage_victim));
  assign stage_limited = !stage_unlink && cls.slack_active && (stage_class < cls.slack_class);
  assign stage_cells = stage_unlink ? cells_of(
      tail_length[stage_queue]
  ) : cells_of(
      head_length[stage_queue]
  );
  assign stage_fits = !stage_limited || (cls.slack_cells >= $signed({1'b0, count_t'(stage_cells)}));
  assign stage_accepted = stage_valid && stage_allowed &&
      (stage_unlink ? unlink.confirm : stage_fits);
  assign busy = stage_valid && stage_allowed && (!stage_unlink || unlink.confirm);

  // One operation a cycle, none on a queue that its descriptor cycle may shrink.
  // An unlink waits only for an unlink of its queue in its descriptor cycle.
  assign pop_guarded = cls.walk_guard &&
      ((pop.queue == cls.walk_queue) || (pop.queue == cls.walk_queue + 1'b1));
  assign link_eligible = qlink.valid && !cls.link_hold[cls.queue_class[qlink.queue]] &&
      !(busy && (stage_queue == qlink.queue));
  assign pop_eligible = pop.valid && !pop_guarded && !(busy && (stage_queue == pop.queue));
  assign unlink_eligible = unlink.valid && !(busy && stage_unlink && (stage_queue == unlink.queue));

  assign unlink_go = rst_n && unlink_eligible;
  assign pop_go = rst_n && pop_eligible && take_pop && !unlink_go;
  assign link_go = rst_n && link_eligible && take_link && !unlink_go && !pop_go;

  assign qlink.ready = link_go;
  assign pop.ready = pop_go;
  assign unlink.ready = unlink_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= pop_go || unlink_go;
    end
    if (pop_go || unlink_go) begin
      stage_unlink <= unlink_go;
      stage_queue  <= unlink_go ? unlink.queue : pop.queue;
      stage_class  <= cls.queue_class[pop.queue];
      stage_victim <= unlink.victim;
    end
  end

  // New end packets after a removal, within what the counts allow: every
  // packet holds one to MaxPktCells cells
  count_t left_count;
  count_t left_cells;
  span_t  low;
  span_t  high;

  assign left_count = count[stage_queue] - 1'b1;
  assign left_cells = cells[stage_queue] - count_t'(stage_cells);

  always_comb begin
    span_t kept_cells;
    kept_cells = stage_unlink ? span_t'(cells_of(head_length[stage_queue])) :
        span_t'(cells_of(tail_length[stage_queue]));
    low = span_t'(left_count) - span_t'(2) + kept_cells;
    high = span_t'(MaxPktCells) * (span_t'(left_count) - span_t'(2)) + kept_cells;
  end

  always_comb begin
    if (rst_n) begin
      assume ((next_length >= len_t'(MinLenBytes)) && (next_length <= len_t'(MaxLenBytes)));
      assume ((prev_length >= len_t'(MinLenBytes)) && (prev_length <= len_t'(MaxLenBytes)));
      if (stage_accepted && (left_count > count_t'(1))) begin
        if (stage_unlink) begin
          assume ((low + span_t'(cells_of(prev_length)) <= span_t'(left_cells)) &&
                  (span_t'(left_cells) <= high + span_t'(cells_of(prev_length))));
        end else begin
          assume ((low + span_t'(cells_of(next_length)) <= span_t'(left_cells)) &&
                  (span_t'(left_cells) <= high + span_t'(cells_of(next_length))));
        end
      end
    end
  end

  // Queue registers. A link never meets a removal on its own queue.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (!rst_n) begin
        count[q] <= '0;
        cells[q] <= '0;
      end else if (link_go && (qlink.queue == queue_t'(q))) begin
        count[q] <= count[q] + 1'b1;
        cells[q] <= cells[q] + count_t'(cells_of(qlink.length));
        tail_first[q] <= qlink.first;
        tail_length[q] <= qlink.length;
        if (count[q] == '0) begin
          head_first[q]  <= qlink.first;
          head_length[q] <= qlink.length;
        end
      end else if (stage_accepted && (stage_queue == queue_t'(q))) begin
        count[q] <= left_count;
        cells[q] <= left_cells;
        if (stage_unlink) begin
          if (left_count == count_t'(1)) begin
            tail_first[q]  <= head_first[q];
            tail_length[q] <= head_length[q];
          end else begin
            tail_first[q]  <= prev_first;
            tail_length[q] <= prev_length;
          end
        end else begin
          if (left_count == count_t'(1)) begin
            head_first[q]  <= tail_first[q];
            head_length[q] <= tail_length[q];
          end else begin
            head_first[q]  <= next_first;
            head_length[q] <= next_length;
          end
        end
      end
    end
  end

  // Outcomes, the cycle after the descriptor cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop.done           <= 1'b0;
      pop.accepted       <= 1'b0;
      unlink.done        <= 1'b0;
      unlink.accepted    <= 1'b0;
      pkt.valid          <= 1'b0;
      qstate.link_done   <= 1'b0;
      qstate.pop_done    <= 1'b0;
      qstate.unlink_done <= 1'b0;
    end else begin
      pop.done           <= stage_valid && !stage_unlink;
      pop.accepted       <= stage_accepted;
      unlink.done        <= stage_valid && stage_unlink;
      unlink.accepted    <= stage_accepted && stage_unlink;
      pkt.valid          <= stage_accepted && !stage_unlink;
      qstate.link_done   <= link_go;
      qstate.pop_done    <= stage_accepted && !stage_unlink;
      qstate.unlink_done <= stage_accepted && stage_unlink;
    end
  end

  always_ff @(posedge clk) begin
    if (link_go) begin
      qstate.link_queue <= qlink.queue;
      qstate.link_cells <= cells_of(qlink.length);
    end
    if (stage_accepted && !stage_unlink) begin
      pkt.desc <= '{
          first: head_first[stage_queue],
          last: head_first[stage_queue],
          length: head_length[stage_queue],
          queue: stage_queue,
          klass: cls.queue_class[stage_queue]
      };
      qstate.pop_queue <= stage_queue;
      qstate.pop_cells <= stage_cells;
    end
    if (stage_accepted && stage_unlink) begin
      qstate.unlink_queue  <= stage_queue;
      qstate.unlink_cells  <= stage_cells;
      unlink.victim_first  <= tail_first[stage_queue];
      unlink.victim_last   <= tail_first[stage_queue];
      unlink.victim_length <= tail_length[stage_queue];
    end
  end

  // Published queue state
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      qstate.nonempty[q]    = (count[q] != '0);
      qstate.head[q]        = head_first[q];
      qstate.head_length[q] = head_length[q];
      qstate.tail[q]        = tail_first[q];
      qstate.tail_length[q] = tail_length[q];
      qstate.pkt_count[q]   = count[q];
      qstate.cell_count[q]  = cells[q];
    end
  end

  assign qstate.writing_valid = 1'b0;
  assign qstate.writing_first = '0;
  assign qstate.reading_valid = '0;
  assign qstate.reading_first[0] = '0;
  assign qstate.reading_first[1] = '0;

endmodule
