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
    output logic         [  NumCells-1:0] loose,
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

  assign take = cells.free_valid && cells.free_take;
  assign chain = cells.chain_valid;
  assign open = qlink.open_valid;
  assign link = qlink.valid && qlink.ready;
  assign evict = unlink.done && unlink.accepted;

  assign splice_valid[0] = discard_splice.valid && discard_splice.ready;
  assign splice_valid[1] = release_splice.valid && release_splice.ready;
  assign splice_valid[2] = pushout_splice.valid && pushout_splice.ready;
  assign splice_first[0] = discard_splice.first;
  assign splice_first[1] = release_splice.first;
  assign splice_first[2] = pushout_splice.first;

  // Same-cycle view for checks of open and chain
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      taken_now[c] = take && (cells.free_cell == cell_t'(c));
      used_now[c] = used[c] || taken_now[c];
      has_prev_now[c] = has_prev[c] && !taken_now[c];
      state_now[c] = (open && (qlink.open_first == cell_t'(c))) ? PktWriting : state[c];
    end
  end

  // Cells returned by splices this cycle
  always_comb begin
    freed = '0;
    for (int c = 0; c < NumCells; c++) begin
      for (int s = 0; s < NumSplices; s++) begin
        if (splice_valid[s] && used[c] && (owner[c] == splice_first[s])) begin
          freed[c] = 1'b1;
        end
      end
    end
  end

  // Cell map
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (!rst_n) begin
        used[c]     <= 1'b0;
        owner[c]    <= cell_t'(c);
        has_prev[c] <= 1'b0;
        has_next[c] <= 1'b0;
      end else begin
        if (taken_now[c]) begin
          used[c]     <= 1'b1;
          owner[c]    <= cell_t'(c);
          has_prev[c] <= 1'b0;
          has_next[c] <= 1'b0;
        end
        if (chain && (cells.chain_cell == cell_t'(c))) begin
          has_next[c] <= 1'b1;
        end
        if (chain && (cells.chain_next == cell_t'(c))) begin
          has_prev[c] <= 1'b1;
          owner[c]    <= owner[cells.chain_cell];
        end
        if (freed[c]) begin
          used[c] <= 1'b0;
        end
      end
    end
  end

  // Packet states, named by first cell
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumCells; p++) begin
      if (!rst_n) begin
        state[p] <= PktIdle;
      end else begin
        if (open && (qlink.open_first == cell_t'(p))) begin
          state[p] <= PktWriting;
        end
        if (link && (qlink.first == cell_t'(p))) begin
          state[p] <= PktLinked;
        end
        if (pkt.valid && (pkt.desc.first == cell_t'(p))) begin
          state[p] <= PktReading;
        end
        if (evict && (unlink.victim_first == cell_t'(p))) begin
          state[p] <= PktEvicted;
        end
        if (pkt.released && (pkt.released_first == cell_t'(p))) begin
          state[p] <= PktReleased;
        end
        for (int s = 0; s < NumSplices; s++) begin
          if (splice_valid[s] && (splice_first[s] == cell_t'(p))) begin
            state[p] <= PktIdle;
          end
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

  // Cells taken but in no live packet
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      loose[c] = used[c] && (state[owner[c]] == PktIdle);
    end
  end

  // Packets being written that wait for nothing
  always_comb begin
    writing_count = '0;
    for (int p = 0; p < NumCells; p++) begin
      if ((state[p] == PktWriting) && !(qlink.valid && (qlink.first == cell_t'(p))) &&
          !(discard_splice.valid && (discard_splice.first == cell_t'(p)))) begin
        writing_count = writing_count + 1'b1;
      end
    end
  end

  // Cells of the packet offered for linking
  always_comb begin
    link_cells = '0;
    for (int c = 0; c < NumCells; c++) begin
      if (used[c] && (owner[c] == qlink.first)) begin
        link_cells = link_cells + 1'b1;
      end
    end
  end

endmodule
