// Ghost owner of every cell and state of every packet, a packet named by its first cell
module utm_ghost_cells
  import utm_pkg::*;
  import utm_ghost_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
           utm_cell_if                    cells,
           utm_qlink_if                   qlink,
           utm_pkt_if                     pkt,
           utm_unlink_if                  unlink,
           utm_splice_if                  discard_splice,
           utm_splice_if                  release_splice,
           utm_splice_if                  pushout_splice,
    output logic         [  NumCells-1:0] used,
    output cell_t                         owner         [NumCells],
    output logic         [  NumCells-1:0] has_next,
    output pkt_state_e                    state         [NumCells],
    output logic         [  NumCells-1:0] used_now,
    output logic         [  NumCells-1:0] has_prev_now,
    output pkt_state_e                    state_now     [NumCells],
    output logic         [  NumCells-1:0] taken_last,
    output logic         [  NumCells-1:0] recycled,
    output logic         [CountWidth-1:0] writing_count,
    output logic         [CountWidth-1:0] link_cells
);

  logic [NumCells-1:0] has_prev;
  logic [NumCells-1:0] taken_now;

  localparam int unsigned NumSplices = 3;

  logic take;
  logic chain;
  logic open;
  logic link;
  logic evict;
  logic splice_valid[NumSplices];
  cell_t splice_first[NumSplices];
  logic [NumCells-1:0] freed;
  logic [NumCells-1:0] chain_cell_bit;
  logic [NumCells-1:0] chain_next_bit;

  assign take  = cells.free_valid && cells.free_take;
  assign chain = cells.chain_valid;
  assign open  = qlink.open_valid;
  assign link  = qlink.valid && qlink.ready;
  assign evict = unlink.done && unlink.accepted;

  // The cells that a chain links, as one-hot vectors
  always_comb begin
    chain_cell_bit = '0;
    chain_next_bit = '0;
    if (chain) begin
      chain_cell_bit[cells.chain_cell] = 1'b1;
      chain_next_bit[cells.chain_next] = 1'b1;
    end
  end

  assign splice_valid[0] = discard_splice.valid && discard_splice.ready;
  assign splice_valid[1] = release_splice.valid && release_splice.ready;
  assign splice_valid[2] = pushout_splice.valid && pushout_splice.ready;
  assign splice_first[0] = discard_splice.first;
  assign splice_first[1] = release_splice.first;
  assign splice_first[2] = pushout_splice.first;

  // Same-cycle view for checks of open and chain. The views are written as
  // vector and single-index updates, not loops over every cell, so that
  // simulation at full size pays for one cell a cycle, not for all of them.
  always_comb begin
    taken_now = '0;
    if (take) taken_now[cells.free_cell] = 1'b1;
    used_now = used | taken_now;
    has_prev_now = has_prev & ~taken_now;
    state_now = state;
    if (open) state_now[qlink.open_first] = PktWriting;
  end

  // Cells returned by splices this cycle. The walk over every cell is made
  // only in a cycle with a splice, and is all zero in any other.
  always_comb begin
    freed = '0;
    if (splice_valid[0] || splice_valid[1] || splice_valid[2]) begin
      for (int c = 0; c < NumCells; c++) begin
        for (int s = 0; s < NumSplices; s++) begin
          if (splice_valid[s] && used[c] && (owner[c] == splice_first[s])) begin
            freed[c] = 1'b1;
          end
        end
      end
    end
  end

  // Cell map. The later of two updates of one cell in a cycle wins, as in a
  // walk over the cells in this order: take, chain, splice.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used     <= '0;
      has_prev <= '0;
      has_next <= '0;
      for (int c = 0; c < NumCells; c++) begin
        owner[c] <= cell_t'(c);
      end
    end else begin
      if (take) begin
        owner[cells.free_cell] <= cells.free_cell;
      end
      if (chain) begin
        owner[cells.chain_next] <= owner[cells.chain_cell];
      end
      used     <= (used | taken_now) & ~freed;
      has_prev <= (has_prev & ~taken_now) | chain_next_bit;
      has_next <= (has_next & ~taken_now) | chain_cell_bit;
    end
  end

  // Packet states, named by first cell, with the later update winning
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumCells; p++) begin
        state[p] <= PktIdle;
      end
    end else begin
      if (open) begin
        state[qlink.open_first] <= PktWriting;
      end
      if (link) begin
        state[qlink.first] <= PktLinked;
      end
      if (pkt.valid) begin
        state[pkt.desc.first] <= PktReading;
      end
      if (evict) begin
        state[unlink.victim_first] <= PktEvicted;
      end
      if (pkt.released) begin
        state[pkt.released_first] <= PktReleased;
      end
      for (int s = 0; s < NumSplices; s++) begin
        if (splice_valid[s]) begin
          state[splice_first[s]] <= PktIdle;
        end
      end
    end
  end

  // Cells taken in the previous cycle, and cells returned at least once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_last <= '0;
      recycled   <= '0;
    end else begin
      taken_last <= taken_now;
      recycled   <= recycled | freed;
    end
  end

  // Packets being written that wait for nothing, counted in a cycle that
  // opens a packet, the only cycle whose check reads it (zero in any other)
  always_comb begin
    writing_count = '0;
    if (open) begin
      for (int p = 0; p < NumCells; p++) begin
        if ((state[p] == PktWriting) && !(qlink.valid && (qlink.first == cell_t'(p))) &&
            !(discard_splice.valid && (discard_splice.first == cell_t'(p)))) begin
          writing_count = writing_count + 1'b1;
        end
      end
    end
  end

  // Cells of the packet offered for linking (zero while none is offered)
  always_comb begin
    link_cells = '0;
    if (qlink.valid) begin
      for (int c = 0; c < NumCells; c++) begin
        if (used[c] && (owner[c] == qlink.first)) begin
          link_cells = link_cells + 1'b1;
        end
      end
    end
  end

endmodule
