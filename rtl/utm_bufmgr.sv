// Free cell list threaded through the cell link RAM, with a prefetch of free
// cells for the writer. A fresh-cell counter hands out every cell once after
// reset, so the block needs no init walk, and a packet returns to the list by
// a splice of one link write.
module utm_bufmgr
  import utm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          utm_cell_if.bufmgr   cells,
          utm_linkrd_if.bufmgr linkrd,
          utm_splice_if.bufmgr discard_splice,
          utm_splice_if.bufmgr release_splice,
          utm_splice_if.bufmgr pushout_splice
);

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchPtrWidth = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned SpliceDepth = 2;
  localparam int unsigned SplicePtrWidth = $clog2(SpliceDepth);
  localparam int unsigned SpliceCountWidth = $clog2(SpliceDepth + 1);
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceWidth = $clog2(NumSources);

  typedef struct packed {
    cell_t first;
    cell_t last;
  } span_t;

  // Splice sources
  logic  [NumSources-1:0] source_valid;
  logic  [NumSources-1:0] source_ready;
  span_t                  source_span  [NumSources];

  assign source_valid[0] = discard_splice.valid;
  assign source_valid[1] = release_splice.valid;
  assign source_valid[2] = pushout_splice.valid;
  assign source_span[0] = '{first: discard_splice.first, last: discard_splice.last};
  assign source_span[1] = '{first: release_splice.first, last: release_splice.last};
  assign source_span[2] = '{first: pushout_splice.first, last: pushout_splice.last};
  assign discard_splice.ready = source_ready[0];
  assign release_splice.ready = source_ready[1];
  assign pushout_splice.ready = source_ready[2];

  // Splice queues, one per source
  span_t                           splice_entry     [   NumSources] [SpliceDepth];
  logic   [    SplicePtrWidth-1:0] splice_rd_ptr    [   NumSources];
  logic   [    SplicePtrWidth-1:0] splice_wr_ptr    [   NumSources];
  logic   [  SpliceCountWidth-1:0] splice_count     [   NumSources];
  logic   [       SourceWidth-1:0] last_grant;
  logic   [       SourceWidth-1:0] grant;
  logic                            grant_valid;
  logic                            splice_go;
  span_t                           splice_span;

  // Free list
  cell_t                           list_head;
  cell_t                           list_tail;
  logic                            list_valid;
  logic                            list_single;
  logic                            list_empty_after;

  // Fresh cells and prefetch
  count_t                          fresh_count;
  logic                            fresh_left;
  cell_t                           prefetch_cell    [PrefetchDepth];
  logic   [  PrefetchPtrWidth-1:0] prefetch_rd_ptr;
  logic   [  PrefetchPtrWidth-1:0] prefetch_wr_ptr;
  logic   [PrefetchCountWidth-1:0] prefetch_count;
  logic                            prefetch_room;
  logic                            take_fresh;
  logic                            take_single;
  logic                            fetch_start;
  logic                            fetch_pending;
  cell_t                           fetch_cell;
  logic                            push_valid;
  cell_t                           push_cell;
  logic                            pop_valid;

  // Link RAM ports
  logic                            ram_wr_en;
  cell_t                           ram_wr_addr;
  cell_t                           ram_wr_data;
  logic                            ram_rd_en;
  cell_t                           ram_rd_addr;
  cell_t                           ram_rd_data;

  // Splice queue per source
  for (genvar s = 0; s < NumSources; s++) begin : g_source
    logic push;
    logic pop;

    assign source_ready[s] = rst_n && (splice_count[s] != SpliceCountWidth'(SpliceDepth));
    assign push = source_valid[s] && source_ready[s];
    assign pop = splice_go && (grant == SourceWidth'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        splice_rd_ptr[s] <= '0;
        splice_wr_ptr[s] <= '0;
        splice_count[s]  <= '0;
      end else begin
        if (push) begin
          splice_wr_ptr[s] <= splice_wr_ptr[s] + 1'b1;
        end
        if (pop) begin
          splice_rd_ptr[s] <= splice_rd_ptr[s] + 1'b1;
        end
        if (push && !pop) begin
          splice_count[s] <= splice_count[s] + 1'b1;
        end else if (pop && !push) begin
          splice_count[s] <= splice_count[s] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        splice_entry[s][splice_wr_ptr[s]] <= source_span[s];
      end
    end
  end

  // Round-robin splice pick, from the first waiting source after the last
  // grant. We compare source numbers instead of indexing by them, because with
  // three sources one value of the two-bit number has no entry.
  always_comb begin
    grant_valid = 1'b0;
    grant = '0;
    splice_span = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (splice_count[s] != '0) begin
        grant_valid = 1'b1;
        grant = SourceWidth'(s);
        splice_span = splice_entry[s][splice_rd_ptr[s]];
      end
    end
    for (int s = NumSources - 1; s >= 0; s--) begin
      if ((splice_count[s] != '0) && (SourceWidth'(s) > last_grant)) begin
        grant = SourceWidth'(s);
        splice_span = splice_entry[s][splice_rd_ptr[s]];
      end
    end
  end

  // Chain writes own the write port, so a splice waits for a cycle without one.
  assign splice_go = grant_valid && !cells.chain_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= '0;
    end else if (splice_go) begin
      last_grant <= grant;
    end
  end

  // Prefetch sources: the fresh-cell counter first, then the list head, whose
  // link is read only in a cycle that dequeue leaves the RAM idle
  assign fresh_left = (fresh_count != count_t'(NumCells));
  assign list_single = list_valid && (list_head == list_tail);
  assign prefetch_room = ({1'b0, prefetch_count} + {{PrefetchCountWidth{1'b0}}, fetch_pending})
      < (PrefetchCountWidth + 1)'(PrefetchDepth);
  assign take_fresh = prefetch_room && fresh_left;

  // The last list cell is taken without a read, so the prefetch never reads
  // the link of the free tail, which a splice may be writing.
  assign take_single = prefetch_room && !fresh_left && !fetch_pending && list_single;
  assign fetch_start = prefetch_room && !fresh_left && !fetch_pending && list_valid &&
      !list_single && !linkrd.rd_valid;

  assign push_valid = take_fresh || take_single || fetch_pending;
  always_comb begin
    if (take_fresh) begin
      push_cell = fresh_count[CellWidth-1:0];
    end else if (take_single) begin
      push_cell = list_head;
    end else begin
      push_cell = fetch_cell;
    end
  end
  assign pop_valid = cells.free_take && (prefetch_count != '0);

  // Prefetch FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_count     <= '0;
      fetch_pending   <= 1'b0;
      prefetch_rd_ptr <= '0;
      prefetch_wr_ptr <= '0;
      prefetch_count  <= '0;
    end else begin
      if (take_fresh) begin
        fresh_count <= fresh_count + 1'b1;
      end
      fetch_pending <= fetch_start;
      if (push_valid) begin
        prefetch_wr_ptr <= prefetch_wr_ptr + 1'b1;
      end
      if (pop_valid) begin
        prefetch_rd_ptr <= prefetch_rd_ptr + 1'b1;
      end
      if (push_valid && !pop_valid) begin
        prefetch_count <= prefetch_count + 1'b1;
      end else if (pop_valid && !push_valid) begin
        prefetch_count <= prefetch_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      prefetch_cell[prefetch_wr_ptr] <= push_cell;
    end
    if (fetch_start) begin
      fetch_cell <= list_head;
    end
  end

  assign cells.free_valid = (prefetch_count != '0);
  assign cells.free_cell  = prefetch_cell[prefetch_rd_ptr];

  // Free list registers
  assign list_empty_after = !list_valid || take_single;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
      list_head  <= '0;
      list_tail  <= '0;
    end else begin
      if (splice_go) begin
        if (list_empty_after) begin
          list_valid <= 1'b1;
          list_head  <= splice_span.first;
        end
        list_tail <= splice_span.last;
      end else if (take_single) begin
        list_valid <= 1'b0;
      end
      if (fetch_pending) begin
        list_head <= ram_rd_data;
      end
    end
  end

  // Link RAM access
  assign ram_wr_en = cells.chain_valid || (splice_go && !list_empty_after);
  assign ram_wr_addr = cells.chain_valid ? cells.chain_cell : list_tail;
  assign ram_wr_data = cells.chain_valid ? cells.chain_next : splice_span.first;
  assign ram_rd_en = linkrd.rd_valid || fetch_start;
  assign ram_rd_addr = linkrd.rd_valid ? linkrd.rd_cell : list_head;

  // No read meets a write of its own cell, so the RAM needs no bypass. Chain
  // writes touch the writer's cells, splices the free tail, dequeue reads
  // cells of packets in flight, and the prefetch never reads the free tail.
  assign linkrd.rd_next = ram_rd_data;

  utm_ram_1r1w #(
      .Depth(NumCells),
      .Width(CellWidth)
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask({CellWidth{1'b1}}),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

endmodule
