// Victim selection and the eviction loop of a pushout run. We keep a candidate
// ready in every cycle and offer its unlink in the decision cycle, before the
// run is known, and it takes effect only if the run starts. Each victim's
// answer either ends the run or issues the next unlink, one victim every two
// cycles.
module utm_pushout
  import utm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          utm_po_if.pushout     po,
          utm_unlink_if.pushout unlink,
          utm_splice_if.source  splice,
          utm_qstate_if.user    qstate,
          utm_class_if.user     cls
);

  localparam int unsigned DiffWidth = CountWidth + 2;
  localparam int unsigned OffsetWidth = $clog2(CellBytes);
  localparam int unsigned SpliceDepth = 4;
  localparam int unsigned SpliceIndexWidth = $clog2(SpliceDepth);

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [SpliceIndexWidth:0] splice_count_t;

  // Lowest set bit of a queue vector, by a tree of pairs so its depth grows
  // with the log of the queue count
  function automatic queue_t lowest_queue(logic [NumQueues-1:0] req);
    logic   found[2*NumQueues];
    queue_t index[2*NumQueues];
    for (int i = 0; i < NumQueues; i++) begin
      found[NumQueues+i] = req[i];
      index[NumQueues+i] = queue_t'(i);
    end
    for (int node = NumQueues - 1; node >= 1; node--) begin
      found[node] = found[2*node] || found[2*node+1];
      index[node] = found[2*node] ? index[2*node] : index[2*node+1];
    end
    return index[1];
  endfunction

  // First queue of req after ptr, wrapping round
  function automatic queue_t next_queue(logic [NumQueues-1:0] req, queue_t ptr);
    logic [NumQueues-1:0] upper;
    for (int i = 0; i < NumQueues; i++) begin
      upper[i] = req[i] && i > int'(ptr);
    end
    return (|upper) ? lowest_queue(upper) : lowest_queue(req);
  endfunction

  // Run and the unlink in flight
  logic run;
  logic outstanding;
  logic staging;
  logic speculative;
  logic requested;
  logic answered;
  logic credited;
  logic decided;

  // Victim offered last, with what it is expected to return
  queue_t victim_queue;
  logic [NumQueues-1:0] stage_empties;
  class_t victim_class;
  logic [NumClasses-1:0] victim_select;
  cell_t victim_cell;
  pkt_cells_t victim_cells;
  diff_t victim_gain;
  logic victim_within_gain;
  excess_t excess_after;

  // Shortfall of the run before and after the victim in flight
  diff_t deficit;
  diff_t deficit_now;
  diff_t deficit_after;
  logic victim_fits;

  // Round-robin pointers, one per class
  queue_t last_queue[NumClasses];

  // Candidate of the previous cycle, with the excess of its class once the
  // victims before it are credited
  logic candidate_found;
  class_t candidate_class;
  queue_t candidate_queue;
  excess_t candidate_excess;

  assign answered = outstanding && unlink.done;
  assign credited = answered && unlink.accepted && run;

  // A speculative unlink takes effect only if its run starts now
  assign unlink.confirm = !speculative || po.start;

  // Class view after the victim in flight. In its descriptor cycle we take it
  // as accepted, emptying its queue if it holds one packet, and in its answer
  // cycle we stand in for the credit that admission applies at the end of it.
  // A speculative victim is taken as accepted too, whether confirmed or not,
  // to keep the start off this path. The candidate of that cycle is used only
  // by its run.
  excess_t excess_now[NumClasses];
  logic [NumQueues-1:0] nonempty_view;
  logic [NumQueues-1:0] class_queues[NumClasses];
  logic [NumClasses-1:0] positive;
  queue_t class_next[NumClasses];
  logic adjust;
  logic [NumClasses-1:0] victim_here;
  logic [NumClasses-1:0] class_mask;

  assign adjust = staging || credited;

  // Between arrivals we look at every class, because the classes of the next
  // arrival are not known when its speculative candidate is chosen. The lowest
  // class of all, if the arrival may evict from it, is also the lowest of its own.
  assign class_mask = (po.decide || decided || run) ? po.victim_classes : '1;

  // The victim's class also searches from the victim's queue, apart from the
  // search from its pointer, so the adjustment only picks between the two.
  logic [NumQueues-1:0] victim_queues;
  queue_t victim_next;
  logic victim_positive;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      nonempty_view[q] = qstate.nonempty[q] && !stage_empties[q];
    end
    for (int k = 0; k < NumClasses; k++) begin
      for (int q = 0; q < NumQueues; q++) begin
        class_queues[k][q] = nonempty_view[q] && cls.queue_class[q] == class_t'(k);
      end
    end
    victim_queues = '0;
    for (int k = 0; k < NumClasses; k++) begin
      victim_queues = victim_queues | (victim_select[k] ? class_queues[k] : '0);
    end
    victim_next = next_queue(victim_queues, victim_queue);
    victim_positive = excess_after > 0;
    for (int k = 0; k < NumClasses; k++) begin
      victim_here[k] = adjust && victim_select[k];
      class_next[k] = victim_here[k] ? victim_next : next_queue(class_queues[k], last_queue[k]);
      excess_now[k] = victim_here[k] ? excess_after : po.excess[k];
      positive[k] = class_mask[k] && (|class_queues[k]) &&
          (victim_here[k] ? victim_positive : po.excess[k] > 0);
    end
  end

  // The candidate is the lowest allowed class whose term of E is positive, and
  // its next non-empty queue after the last victim queue of that class
  logic   found_next;
  class_t class_pick;

  always_comb begin
    found_next = 1'b0;
    class_pick = '0;
    for (int k = NumClasses - 1; k >= 0; k--) begin
      if (positive[k]) begin
        found_next = 1'b1;
        class_pick = class_t'(k);
      end
    end
  end

  // A run's offer that waits keeps its candidate, so the queue goes to qmgr
  // straight from this register, with no select in front of its fanout.
  logic candidate_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_found  <= 1'b0;
      candidate_class  <= '0;
      candidate_queue  <= '0;
      candidate_excess <= '0;
    end else if (!candidate_hold) begin
      candidate_found  <= found_next;
      candidate_class  <= class_pick;
      candidate_queue  <= class_next[class_pick];
      candidate_excess <= excess_now[class_pick];
    end
  end

  // Splice queue
  cell_t splice_first[SpliceDepth];
  cell_t splice_last[SpliceDepth];
  logic [SpliceIndexWidth-1:0] splice_head;
  logic [SpliceIndexWidth-1:0] splice_tail;
  splice_count_t splice_count;
  logic splice_push;
  logic splice_pop;
  logic splice_room;

  assign splice_push  = credited;
  assign splice_pop   = splice.valid && splice.ready;
  assign splice.valid = splice_count != '0;
  assign splice.first = splice_first[splice_head];
  assign splice.last  = splice_last[splice_head];

  // Room for the victim offered now, counting the one credited in this cycle
  assign splice_room  = splice_count + splice_count_t'(splice_push) < splice_count_t'(SpliceDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      splice_head  <= '0;
      splice_tail  <= '0;
      splice_count <= '0;
    end else begin
      if (splice_push) begin
        splice_tail <= splice_tail + 1'b1;
      end
      if (splice_pop) begin
        splice_head <= splice_head + 1'b1;
      end
      splice_count <= splice_count + splice_count_t'(splice_push) - splice_count_t'(splice_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (splice_push) begin
      splice_first[splice_tail] <= unlink.victim_first;
      splice_last[splice_tail]  <= unlink.victim_last;
    end
  end

  // Unlink request
  logic candidate_ready;
  logic offer_speculative;
  logic offer_run;
  logic run_may_offer;

  // A pop may have emptied the candidate's queue since it was chosen. We offer
  // it anyway, to keep the queue state off the request, and qmgr refuses it.
  assign candidate_ready = candidate_found && po.victim_classes[candidate_class] && splice_room;

  // A run offers when it starts with nothing in flight, in every cycle after
  // that until a victim is taken, and in the answer of a victim that is not enough.
  assign run_may_offer = ((run || po.start) && !outstanding) || (credited && !victim_fits);
  assign offer_run = run_may_offer && (requested || candidate_ready);
  assign offer_speculative = po.decide && !run && (!outstanding || answered) && candidate_ready;

  assign unlink.valid = offer_run || offer_speculative;
  assign unlink.queue = candidate_queue;
  assign unlink.victim = requested ? victim_cell : qstate.tail[candidate_queue];
  assign candidate_hold = offer_run && !unlink.ready;

  // What the offered victim returns, whole cells and the round-up bit kept
  // apart so each sum takes the round-up as an operand
  len_t  offer_length;
  diff_t offer_whole;
  diff_t offer_part;
  diff_t offer_gain;

  assign offer_length = qstate.tail_length[candidate_queue];
  assign offer_whole  = diff_t'(offer_length[LenWidth-1:OffsetWidth]);
  assign offer_part   = diff_t'(|offer_length[OffsetWidth-1:0]);
  assign offer_gain   = candidate_excess > 0 ? diff_t'(candidate_excess) : '0;

  // The victim returns min(cells, O - R) of shared space. We judge it in its
  // descriptor cycle from registers only, against the shortfall that admission
  // hands over with the start when the victim was speculative.
  assign deficit_now  = po.start ? diff_t'(po.deficit) : deficit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
      outstanding <= 1'b0;
      staging <= 1'b0;
      speculative <= 1'b0;
      requested <= 1'b0;
      victim_queue <= '0;
      stage_empties <= '0;
      decided <= 1'b0;
      victim_class <= '0;
      victim_select <= '0;
      victim_cell <= '0;
      victim_cells <= '0;
      victim_gain <= '0;
      victim_within_gain <= 1'b0;
      excess_after <= '0;
      deficit <= '0;
      deficit_after <= '0;
      victim_fits <= 1'b0;
      for (int k = 0; k < NumClasses; k++) begin
        last_queue[k] <= queue_t'(NumQueues - 1);
      end
    end else begin
      if (po.start) begin
        run <= 1'b1;
      end else if (credited && victim_fits) begin
        run <= 1'b0;
      end

      outstanding <= (unlink.valid && unlink.ready) || (outstanding && !unlink.done);
      staging <= unlink.valid && unlink.ready;
      for (int q = 0; q < NumQueues; q++) begin
        stage_empties[q] <= unlink.valid && unlink.ready && candidate_queue == queue_t'(q) &&
            qstate.pkt_count[q] == count_t'(1);
      end
      decided   <= po.decide;
      requested <= offer_run && !unlink.ready;
      if (unlink.valid && unlink.ready) begin
        speculative <= offer_speculative;
      end

      if (unlink.valid && !requested) begin
        victim_queue <= candidate_queue;
        victim_class <= candidate_class;
        for (int k = 0; k < NumClasses; k++) begin
          victim_select[k] <= candidate_class == class_t'(k);
        end
        victim_cell        <= qstate.tail[candidate_queue];
        victim_cells       <= pkt_cells_t'(offer_whole + offer_part);
        victim_gain        <= offer_gain;
        victim_within_gain <= offer_whole + offer_part - offer_gain <= 0;
        excess_after       <= excess_t'(diff_t'(candidate_excess) - offer_whole - offer_part);
      end

      if (staging) begin
        victim_fits <= deficit_now - diff_t'(victim_cells) <= 0 && deficit_now - victim_gain <= 0;
        if (victim_within_gain) begin
          deficit_after <= deficit_now - diff_t'(victim_cells);
        end else begin
          deficit_after <= deficit_now - victim_gain;
        end
      end

      if (po.start) begin
        deficit <= diff_t'(po.deficit);
      end else if (credited) begin
        deficit <= deficit_after;
      end

      if (credited) begin
        last_queue[victim_class] <= victim_queue;
      end
    end
  end

  // Victim charge back to admission
  assign po.credit_valid = credited;
  assign po.credit_class = victim_class;
  assign po.credit_cells = victim_cells;
  assign po.done = credited && victim_fits;

endmodule
