// Victim selection and eviction loop of a pushout run
//
// We keep a candidate victim ready in every cycle: the lowest allowed class whose
// term of E is positive, and its next non-empty queue after the last victim queue
// of that class. On a start we unlink the candidate's tail, and while qmgr answers
// we work out what the victim returns, so the next candidate is taken in the cycle
// of the answer and a run sustains one victim every two cycles until the deficit is
// gone. Accepted victims are credited to admission and spliced to the free list.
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
  typedef logic signed [CountWidth:0] excess_t;
  typedef logic [SpliceIndexWidth:0] splice_count_t;

  typedef enum logic [1:0] {
    Idle,
    Issue,
    Wait
  } state_e;

  state_e state;

  // First queue of req after ptr, wrapping round
  function automatic queue_t next_queue(logic [NumQueues-1:0] req, queue_t ptr);
    queue_t upper;
    queue_t lowest;
    logic   upper_found;
    upper = '0;
    lowest = '0;
    upper_found = 1'b0;
    for (int i = NumQueues - 1; i >= 0; i--) begin
      if (req[i]) begin
        lowest = queue_t'(i);
        if (i > int'(ptr)) begin
          upper = queue_t'(i);
          upper_found = 1'b1;
        end
      end
    end
    return upper_found ? upper : lowest;
  endfunction

  // Victim in flight
  logic requested;
  queue_t victim_queue;
  class_t victim_class;
  cell_t victim_cell;
  len_t victim_length;
  pkt_cells_t victim_cells;
  excess_t excess_after;
  diff_t deficit;
  diff_t deficit_after;
  logic victim_fits;

  // Round-robin pointers, one per class
  queue_t last_queue[NumClasses];

  // Candidate of the previous cycle
  logic candidate_found;
  class_t candidate_class;
  queue_t candidate_queue;

  logic credited;
  assign credited = (state == Wait) && unlink.done && unlink.accepted;

  // Class view after this cycle's victim
  excess_t excess_now[NumClasses];
  logic [NumQueues-1:0] class_queues[NumClasses];
  logic [NumClasses-1:0] positive;
  queue_t class_next[NumClasses];
  queue_t stored_next[NumClasses];
  queue_t victim_next;

  // The search from the victim's queue runs once, for its class alone, and the
  // credit picks between it and the stored pointer's search at the end.
  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      for (int q = 0; q < NumQueues; q++) begin
        class_queues[k][q] = qstate.nonempty[q] && cls.queue_class[q] == class_t'(k);
      end
      stored_next[k] = next_queue(class_queues[k], last_queue[k]);
    end
    victim_next = next_queue(class_queues[victim_class], victim_queue);

    for (int k = 0; k < NumClasses; k++) begin
      excess_now[k] = po.excess[k];
      class_next[k] = stored_next[k];
      if (credited && victim_class == class_t'(k)) begin
        excess_now[k] = excess_after;
        class_next[k] = victim_next;
      end
      positive[k] = po.victim_classes[k] && (|class_queues[k]) && excess_now[k] > 0;
    end
  end

  // Lowest positive class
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_found <= 1'b0;
      candidate_class <= '0;
      candidate_queue <= '0;
    end else begin
      candidate_found <= found_next;
      candidate_class <= class_pick;
      candidate_queue <= class_next[class_pick];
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

  assign splice_push  = credited;
  assign splice_pop   = splice.valid && splice.ready;
  assign splice.valid = splice_count != '0;
  assign splice.first = splice_first[splice_head];
  assign splice.last  = splice_last[splice_head];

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
  logic   issuing;
  logic   offer;
  queue_t offer_queue;
  class_t offer_class;
  len_t   offer_length;

  assign issuing = (state == Issue) || po.start;
  assign offer = requested || (candidate_found && qstate.nonempty[candidate_queue] &&
                               splice_count < splice_count_t'(SpliceDepth));
  assign offer_queue = requested ? victim_queue : candidate_queue;
  assign offer_class = requested ? victim_class : candidate_class;
  assign offer_length = requested ? victim_length : qstate.tail_length[candidate_queue];

  assign unlink.valid = issuing && offer;
  assign unlink.confirm = 1'b1;
  assign unlink.queue = offer_queue;
  assign unlink.victim = requested ? victim_cell : qstate.tail[candidate_queue];

  // What the offered victim returns
  diff_t   deficit_now;
  diff_t   gain_bound;
  excess_t offer_excess;
  diff_t   offer_whole;
  diff_t   offer_part;

  assign deficit_now  = po.start ? diff_t'(po.deficit) : deficit;
  assign offer_excess = po.excess[offer_class];
  assign gain_bound   = offer_excess > 0 ? diff_t'(offer_excess) : '0;

  // Whole cells and the round-up bit, kept apart so each sum takes the round-up as an operand
  assign offer_whole  = diff_t'(offer_length[LenWidth-1:OffsetWidth]);
  assign offer_part   = diff_t'(|offer_length[OffsetWidth-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      requested <= 1'b0;
      victim_queue <= '0;
      victim_class <= '0;
      victim_cell <= '0;
      victim_length <= '0;
      victim_cells <= '0;
      excess_after <= '0;
      deficit <= '0;
      deficit_after <= '0;
      victim_fits <= 1'b0;
      for (int k = 0; k < NumClasses; k++) begin
        last_queue[k] <= queue_t'(NumQueues - 1);
      end
    end else begin
      if (issuing) begin
        deficit   <= deficit_now;
        requested <= unlink.valid && !unlink.ready;
        if (unlink.valid) begin
          victim_queue  <= offer_queue;
          victim_class  <= offer_class;
          victim_cell   <= unlink.victim;
          victim_length <= offer_length;
          victim_cells  <= pkt_cells_t'(offer_whole + offer_part);
          excess_after  <= excess_t'(diff_t'(offer_excess) - offer_whole - offer_part);
          // The victim returns min(cells, O - R) of shared space
          victim_fits   <= deficit_now - offer_whole - offer_part <= 0 && deficit_now <= gain_bound;
          if (offer_whole + offer_part - gain_bound <= 0) begin
            deficit_after <= deficit_now - offer_whole - offer_part;
          end else begin
            deficit_after <= deficit_now - gain_bound;
          end
        end
      end

      if (credited) begin
        last_queue[victim_class] <= victim_queue;
      end

      unique case (state)
        Idle: begin
          if (po.start) begin
            state <= (unlink.valid && unlink.ready) ? Wait : Issue;
          end
        end
        Issue: begin
          if (unlink.valid && unlink.ready) begin
            state <= Wait;
          end
        end
        Wait: begin
          if (unlink.done) begin
            if (unlink.accepted && victim_fits) begin
              state <= Idle;
            end else begin
              state <= Issue;
            end
            if (unlink.accepted) begin
              deficit <= deficit_after;
            end
          end
        end
        default: state <= Idle;
      endcase
    end
  end

  // Victim charge back to admission
  assign po.credit_valid = credited;
  assign po.credit_class = victim_class;
  assign po.credit_cells = victim_cells;
  assign po.done = credited && victim_fits;

endmodule
