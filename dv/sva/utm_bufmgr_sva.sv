// Bound checks of the buffer manager
module utm_bufmgr_sva
  import utm_pkg::*;
#(
    parameter int unsigned PrefetchDepth = 4,
    parameter int unsigned PrefetchPtrWidth = 2,
    parameter int unsigned PrefetchCountWidth = 3,
    parameter int unsigned SpliceDepth = 2,
    parameter int unsigned SpliceCountWidth = 2,
    parameter int unsigned NumSources = 3,
    localparam int unsigned SourceWidth = $clog2(NumSources)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              free_valid,
    input cell_t                             free_cell,
    input logic                              free_take,
    input logic                              chain_valid,
    input cell_t                             chain_cell,
    input logic   [          NumSources-1:0] source_valid,
    input logic   [          NumSources-1:0] source_ready,
    input logic   [NumSources*CellWidth-1:0] source_first,
    input logic   [NumSources*CellWidth-1:0] source_last,
    input logic   [    SpliceCountWidth-1:0] splice_count   [   NumSources],
    input logic                              grant_valid,
    input logic   [         SourceWidth-1:0] grant,
    input logic   [         SourceWidth-1:0] last_grant,
    input cell_t                             prefetch_cell  [PrefetchDepth],
    input logic   [    PrefetchPtrWidth-1:0] prefetch_rd_ptr,
    input logic   [  PrefetchCountWidth-1:0] prefetch_count,
    input count_t                            fresh_count,
    input logic                              list_valid,
    input cell_t                             list_head,
    input cell_t                             list_tail,
    input logic                              fetch_start,
    input logic                              fetch_pending,
    input logic                              ram_rd_en,
    input cell_t                             ram_rd_addr,
    input logic                              ram_wr_en,
    input cell_t                             ram_wr_addr
);

  // Free cell offer
  assert property (@(posedge clk) disable iff (!rst_n) free_take |-> free_valid)
  else $error("free cell taken while none is offered");

  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_take |=> free_valid && $stable(
      free_cell
  ))
  else $error("offered free cell withdrawn before it was taken");

  // Splice sources hold their request
  for (genvar s = 0; s < NumSources; s++) begin : g_source
    logic [2*CellWidth-1:0] span;
    logic [2*CellWidth-1:0] span_q;
    logic                   waiting_q;

    // Explicit flops hold the previous cycle, because $past inside a
    // generate loop reads the wrong iteration in Verilator 5.052.
    assign span = {source_first[s*CellWidth+:CellWidth], source_last[s*CellWidth+:CellWidth]};

    always_ff @(posedge clk) begin
      span_q    <= span;
      waiting_q <= rst_n && source_valid[s] && !source_ready[s];
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q |-> source_valid[s] && (span == span_q))
    else $error("splice source %0d dropped or changed a waiting request", s);

    assert property (@(posedge clk) disable iff (!rst_n)
        splice_count[s] <= SpliceCountWidth'(SpliceDepth))
    else $error("splice queue %0d overflow", s);
  end

  // The splice pick names a source, never the unused value of its number
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_grant < SourceWidth'(NumSources)) && (!grant_valid || (grant < SourceWidth'(NumSources))))
  else $error("splice pick %0d or last grant %0d past the last source", grant, last_grant);

  // Prefetch FIFO bounds
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_count <= PrefetchCountWidth'(PrefetchDepth))
  else $error("prefetch FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fresh_count <= count_t'(NumCells))
  else $error("fresh cell counter ran past the last cell");

  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_count != count_t'(NumCells) |=> fresh_count >= $past(
      fresh_count
  ))
  else $error("fresh cell counter went back");

  // The prefetch never reads the link of the free tail
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_start || fetch_pending |-> list_valid && (list_head != list_tail))
  else $error("prefetch read ran into the free tail");

  // The link RAM has no bypass, so a read never meets a write of its cell
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr)
  else $error("link read of cell %0d meets a write of it", ram_rd_addr);

  // Prefetched cells are distinct and none is being chained
  for (genvar i = 0; i < PrefetchDepth; i++) begin : g_entry
    logic [PrefetchPtrWidth-1:0] index;
    logic                        held;
    assign index = prefetch_rd_ptr + PrefetchPtrWidth'(i);
    assign held  = (PrefetchCountWidth'(i) < prefetch_count);

    assert property (@(posedge clk) disable iff (!rst_n)
        held && chain_valid |-> prefetch_cell[index] != chain_cell)
    else $error("prefetched cell %0d chained by the writer", prefetch_cell[index]);

    assert property (@(posedge clk) disable iff (!rst_n)
        held && list_valid |-> prefetch_cell[index] != list_head)
    else $error("prefetched cell %0d still at the free list head", prefetch_cell[index]);

    for (genvar j = i + 1; j < PrefetchDepth; j++) begin : g_other
      logic [PrefetchPtrWidth-1:0] other;
      assign other = prefetch_rd_ptr + PrefetchPtrWidth'(j);

      assert property (@(posedge clk) disable iff (!rst_n)
          (PrefetchCountWidth'(j) < prefetch_count) |-> prefetch_cell[index] != prefetch_cell[other])
      else $error("cell %0d prefetched twice", prefetch_cell[index]);
    end
  end

endmodule

bind utm_bufmgr utm_bufmgr_sva #(
    .PrefetchDepth     (PrefetchDepth),
    .PrefetchPtrWidth  (PrefetchPtrWidth),
    .PrefetchCountWidth(PrefetchCountWidth),
    .SpliceDepth       (SpliceDepth),
    .SpliceCountWidth  (SpliceCountWidth),
    .NumSources        (NumSources)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .free_valid     (cells.free_valid),
    .free_cell      (cells.free_cell),
    .free_take      (cells.free_take),
    .chain_valid    (cells.chain_valid),
    .chain_cell     (cells.chain_cell),
    .source_valid   ({pushout_splice.valid, release_splice.valid, discard_splice.valid}),
    .source_ready   ({pushout_splice.ready, release_splice.ready, discard_splice.ready}),
    .source_first   ({pushout_splice.first, release_splice.first, discard_splice.first}),
    .source_last    ({pushout_splice.last, release_splice.last, discard_splice.last}),
    .splice_count   (splice_count),
    .grant_valid    (grant_valid),
    .grant          (grant),
    .last_grant     (last_grant),
    .prefetch_cell  (prefetch_cell),
    .prefetch_rd_ptr(prefetch_rd_ptr),
    .prefetch_count (prefetch_count),
    .fresh_count    (fresh_count),
    .list_valid     (list_valid),
    .list_head      (list_head),
    .list_tail      (list_tail),
    .fetch_start    (fetch_start),
    .fetch_pending  (fetch_pending),
    .ram_rd_en      (ram_rd_en),
    .ram_rd_addr    (ram_rd_addr),
    .ram_wr_en      (ram_wr_en),
    .ram_wr_addr    (ram_wr_addr)
);
