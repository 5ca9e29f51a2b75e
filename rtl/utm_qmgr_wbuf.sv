// Descriptor write queue with forwarding to reads
module utm_qmgr_wbuf #(
    parameter int unsigned Depth = 4,
    parameter int unsigned AddrWidth = 11,
    parameter int unsigned Width = 61
) (
    input logic clk,
    input logic rst_n,

    // Writes in issue order, push[1] only with push[0]
    input  logic [          1:0] push_valid,
    input  logic [AddrWidth-1:0] push_addr   [2],
    input  logic [    Width-1:0] push_data   [2],
    input  logic [    Width-1:0] push_mask   [2],
    output logic                 room_for_two,

    // Two candidate reads, either of which may be issued this cycle
    input  logic [          1:0] read_valid,
    input  logic [AddrWidth-1:0] read_addr   [2],
    output logic [    Width-1:0] forward_data[2],
    output logic [    Width-1:0] forward_mask[2],

    // RAM write port
    output logic                 ram_wr_en,
    output logic [AddrWidth-1:0] ram_wr_addr,
    output logic [    Width-1:0] ram_wr_data,
    output logic [    Width-1:0] ram_wr_mask
);

  // Entries shift towards slot 0, which is the oldest, so no read goes
  // through a pointer
  logic [AddrWidth-1:0] entry_addr     [Depth];
  logic [    Width-1:0] entry_data     [Depth];
  logic [    Width-1:0] entry_mask     [Depth];
  logic [    Depth-1:0] entry_valid;
  logic                 drain;
  logic [          1:0] read_at_oldest;

  assign room_for_two = !entry_valid[Depth-2];

  // A write to the cell being read waits one cycle, because the RAM would
  // return undefined data. Forwarding covers the read meanwhile. We hold it
  // for either requested read, whichever is granted, to keep the grant off
  // the write port.
  assign read_at_oldest[0] = read_valid[0] && (read_addr[0] == entry_addr[0]);
  assign read_at_oldest[1] = read_valid[1] && (read_addr[1] == entry_addr[0]);
  assign drain = entry_valid[0] && !(|read_at_oldest);

  assign ram_wr_en = drain;
  assign ram_wr_addr = entry_addr[0];
  assign ram_wr_data = entry_data[0];
  assign ram_wr_mask = entry_mask[0];

  // Shift out the drained entry, then fill the first free slots
  logic [Depth-1:0] kept_valid;
  logic [Depth-1:0] first_free;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      kept_valid[slot] = drain ? ((slot + 1 < Depth) && entry_valid[(slot+1)%Depth]) :
          entry_valid[slot];
    end
    for (int slot = 0; slot < Depth; slot++) begin
      first_free[slot] = !kept_valid[slot] && (slot == 0 || kept_valid[(slot+Depth-1)%Depth]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        entry_valid[slot] <= kept_valid[slot] || (first_free[slot] && push_valid[0]) ||
            (slot > 0 && first_free[(slot+Depth-1)%Depth] && push_valid[1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (kept_valid[slot]) begin
        if (drain && slot + 1 < Depth) begin
          entry_addr[slot] <= entry_addr[(slot+1)%Depth];
          entry_data[slot] <= entry_data[(slot+1)%Depth];
          entry_mask[slot] <= entry_mask[(slot+1)%Depth];
        end
      end else if (first_free[slot] && push_valid[0]) begin
        entry_addr[slot] <= push_addr[0];
        entry_data[slot] <= push_data[0];
        entry_mask[slot] <= push_mask[0];
      end else if (slot > 0 && first_free[(slot+Depth-1)%Depth] && push_valid[1]) begin
        entry_addr[slot] <= push_addr[1];
        entry_data[slot] <= push_data[1];
        entry_mask[slot] <= push_mask[1];
      end
    end
  end

  // Merge pending writes, oldest first
  for (genvar port = 0; port < 2; port++) begin : g_forward
    always_comb begin
      forward_data[port] = '0;
      forward_mask[port] = '0;
      for (int slot = 0; slot < Depth; slot++) begin
        if (entry_valid[slot] && (entry_addr[slot] == read_addr[port])) begin
          forward_data[port] = (forward_data[port] & ~entry_mask[slot]) |
              (entry_data[slot] & entry_mask[slot]);
          forward_mask[port] = forward_mask[port] | entry_mask[slot];
        end
      end
    end
  end

endmodule
