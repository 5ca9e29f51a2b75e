// Ghost packet list of every queue, followed from links, handoffs and evictions
module utm_ghost_queues
  import utm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
           utm_qlink_if  qlink,
           utm_pkt_if    pkt,
           utm_unlink_if unlink,
    output queue_t       pop_queue,
    output queue_t       evict_queue,
    output cell_t        evict_named,
    output count_t       count      [NumQueues],
    output cell_t        head       [NumQueues],
    output cell_t        tail       [NumQueues],
    output count_t       view_count [NumQueues],
    output cell_t        view_head  [NumQueues],
    output cell_t        view_tail  [NumQueues],
    output count_t       view_cells [NumQueues],
    output cell_t        last       [ NumCells],
    output len_t         length     [ NumCells]
);

  logic pop;
  logic evict;
  count_t cell_count[NumQueues];
  cell_t next[NumCells];
  cell_t prev[NumCells];

  logic link;
  cell_t next_after[NumCells];
  cell_t prev_after[NumCells];
  count_t count_after[NumQueues];
  cell_t head_after[NumQueues];
  cell_t tail_after[NumQueues];
  count_t cells_after[NumQueues];

  assign link = qlink.valid && qlink.ready;
  assign pop = pkt.valid;
  assign pop_queue = pkt.desc.queue;
  assign evict = unlink.done && unlink.accepted;

  // Queue and victim named by the unlink request in flight
  always_ff @(posedge clk) begin
    if (unlink.valid && unlink.ready) begin
      evict_queue <= unlink.queue;
      evict_named <= unlink.victim;
    end
  end

  // Removals seen this cycle, which the queue registers already show
  always_comb begin
    view_count = count;
    view_head  = head;
    view_tail  = tail;
    view_cells = cell_count;
    if (pop) begin
      view_head[pop_queue]  = next[head[pop_queue]];
      view_count[pop_queue] = view_count[pop_queue] - 1'b1;
      view_cells[pop_queue] = view_cells[pop_queue] - count_t'(cells_of(length[head[pop_queue]]));
    end
    if (evict) begin
      view_tail[evict_queue] = prev[view_tail[evict_queue]];
      view_count[evict_queue] = view_count[evict_queue] - 1'b1;
      view_cells[evict_queue] = view_cells[evict_queue] -
          count_t'(cells_of(length[unlink.victim_first]));
    end
  end

  // Links go on top of the removals
  always_comb begin
    next_after  = next;
    prev_after  = prev;
    count_after = view_count;
    head_after  = view_head;
    tail_after  = view_tail;
    cells_after = view_cells;
    if (link) begin
      if (view_count[qlink.queue] == '0) begin
        head_after[qlink.queue] = qlink.first;
      end else begin
        next_after[view_tail[qlink.queue]] = qlink.first;
      end
      prev_after[qlink.first]  = view_tail[qlink.queue];
      tail_after[qlink.queue]  = qlink.first;
      count_after[qlink.queue] = view_count[qlink.queue] + 1'b1;
      cells_after[qlink.queue] = view_cells[qlink.queue] + count_t'(cells_of(qlink.length));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        count[q]      <= '0;
        head[q]       <= '0;
        tail[q]       <= '0;
        cell_count[q] <= '0;
      end
    end else begin
      count      <= count_after;
      head       <= head_after;
      tail       <= tail_after;
      cell_count <= cells_after;
    end
  end

  // Per-packet records, meaningful only while the packet is linked
  always_ff @(posedge clk) begin
    next <= next_after;
    prev <= prev_after;
    if (link) begin
      last[qlink.first]   <= qlink.last;
      length[qlink.first] <= qlink.length;
    end
  end

endmodule
