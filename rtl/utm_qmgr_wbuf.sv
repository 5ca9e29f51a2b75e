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

    // Two candidate reads, either of which may be issued this cycle, the
    // entries each would read and whether it would read the oldest one
    output logic [AddrWidth-1:0] slot_addr     [Depth],
    input  logic [    Depth-1:0] read_hit      [    2],
    input  logic [          1:0] read_at_oldest,
    output logic [AddrWidth-1:0] oldest_addr,
    output logic [    Width-1:0] forward_data  [    2],
    output logic [    Width-1:0] forward_mask  [    2],

    // RAM write port
    output logic                 ram_wr_en,
    output logic [AddrWidth-1:0] ram_wr_addr,
    output logic [    Width-1:0] ram_wr_data,
    output logic [    Width-1:0] ram_wr_mask
);

  // A ring of entries. A drain moves only the read pointer, so the late hold
  // of the oldest write never reaches the entries themselves. Depth is a power
  // of two, so the pointers wrap by themselves.
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [ AddrWidth-1:0] entry_addr  [Depth];
  logic [     Width-1:0] entry_data  [Depth];
  logic [     Width-1:0] entry_mask  [Depth];
  logic [  PtrWidth-1:0] read_ptr;
  logic [  PtrWidth-1:0] write_ptr;
  logic [  PtrWidth-1:0] write_next;
  logic [CountWidth-1:0] count;
  logic [     Depth-1:0] entry_valid;
  logic                  drain;

  // Valid entries, oldest first, for the checker
  always_comb begin
    for (int age = 0; age < Depth; age++) begin
      entry_valid[age] = CountWidth'(age) < count;
    end
  end

  assign room_for_two = count <= CountWidth'(Depth - 2);

  // A write to the cell being read waits one cycle, because the RAM would
  // return undefined data. Forwarding covers the read meanwhile. We hold it
  // for either requested read, whichever is granted, to keep the grant off
  // the write port.
  assign slot_addr = entry_addr;
  assign oldest_addr = entry_addr[read_ptr];
  assign drain = (count != '0) && !(|read_at_oldest);

  assign ram_wr_en = drain;
  assign ram_wr_addr = entry_addr[read_ptr];
  assign ram_wr_data = entry_data[read_ptr];
  assign ram_wr_mask = entry_mask[read_ptr];

  // The count's sums are made from the register alone, and the pushes and the
  // drain, which come late, pick one. The drain is the latest of them, so it
  // makes the last pick rather than feeding a sum of the three.
  logic [CountWidth-1:0] count_next;

  always_comb begin
    logic [CountWidth-1:0] count_kept[3];
    logic [CountWidth-1:0] count_drained[3];
    logic [1:0] pushes;
    for (int i = 0; i < 3; i++) begin
      count_kept[i] = count + CountWidth'(i);
      count_drained[i] = count + CountWidth'(i) - 1'b1;
    end
    pushes = push_valid[1] ? 2'd2 : {1'b0, push_valid[0]};
    count_next = drain ? count_drained[pushes] : count_kept[pushes];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      read_ptr <= read_ptr + PtrWidth'(drain);
      write_ptr <= write_ptr + PtrWidth'(push_valid[0]) + PtrWidth'(push_valid[1]);
      count <= count_next;
    end
  end

  // A free slot takes the write offered whether it is pushed or not, so the
  // grant behind push_valid reaches only the pointers. A push only comes with
  // room for two, so it never needs the slot a drain frees in the same cycle.
  assign write_next = write_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (count <= CountWidth'(Depth - 1)) begin
      entry_addr[write_ptr] <= push_addr[0];
      entry_data[write_ptr] <= push_data[0];
      entry_mask[write_ptr] <= push_mask[0];
    end
    if (count <= CountWidth'(Depth - 2)) begin
      entry_addr[write_next] <= push_addr[1];
      entry_data[write_next] <= push_data[1];
      entry_mask[write_next] <= push_mask[1];
    end
  end

  // Merge pending writes, oldest first. The reader compares the addresses,
  // slot by slot, so that it can compare ahead of a late read address.
  for (genvar port = 0; port < 2; port++) begin : g_forward
    always_comb begin
      forward_data[port] = '0;
      forward_mask[port] = '0;
      for (int age = 0; age < Depth; age++) begin
        logic [PtrWidth-1:0] slot;
        slot = read_ptr + PtrWidth'(age);
        if (entry_valid[age] && read_hit[port][slot]) begin
          forward_data[port] = (forward_data[port] & ~entry_mask[slot]) |
              (entry_data[slot] & entry_mask[slot]);
          forward_mask[port] = forward_mask[port] | entry_mask[slot];
        end
      end
    end
  end

endmodule
