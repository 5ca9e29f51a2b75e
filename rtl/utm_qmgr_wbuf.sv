// Descriptor write queue with forwarding to reads
module utm_qmgr_wbuf #(
    parameter int unsigned Depth = 4,
    parameter int unsigned AddrWidth = 11,
    parameter int unsigned Width = 61,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Writes in issue order, push[1] only with push[0]
    input  logic [          1:0] push_valid,
    input  logic [AddrWidth-1:0] push_addr   [2],
    input  logic [    Width-1:0] push_data   [2],
    input  logic [    Width-1:0] push_mask   [2],
    output logic                 room_for_two,

    // Two candidate reads, one of them issued this cycle
    input  logic                 read_valid,
    input  logic                 read_select,
    input  logic [AddrWidth-1:0] read_addr   [2],
    output logic [    Width-1:0] forward_data[2],
    output logic [    Width-1:0] forward_mask[2],

    // RAM write port
    output logic                 ram_wr_en,
    output logic [AddrWidth-1:0] ram_wr_addr,
    output logic [    Width-1:0] ram_wr_data,
    output logic [    Width-1:0] ram_wr_mask
);

  logic [ AddrWidth-1:0] entry_addr     [Depth];
  logic [     Width-1:0] entry_data     [Depth];
  logic [     Width-1:0] entry_mask     [Depth];
  logic [  PtrWidth-1:0] rd_ptr;
  logic [  PtrWidth-1:0] wr_ptr;
  logic                  drain;
  logic [           1:0] push_total;
  logic [CountWidth-1:0] count;
  logic [           1:0] read_at_oldest;

  assign room_for_two = (count <= CountWidth'(Depth - 2));

  // A write to the cell being read waits one cycle, because the RAM would
  // return undefined data. Forwarding covers the read meanwhile.
  assign read_at_oldest[0] = (read_addr[0] == entry_addr[rd_ptr]);
  assign read_at_oldest[1] = (read_addr[1] == entry_addr[rd_ptr]);
  assign drain = (count != '0) && !(read_valid && read_at_oldest[read_select]);

  assign ram_wr_en = drain;
  assign ram_wr_addr = entry_addr[rd_ptr];
  assign ram_wr_data = entry_data[rd_ptr];
  assign ram_wr_mask = entry_mask[rd_ptr];

  assign push_total = {1'b0, push_valid[0]} + {1'b0, push_valid[1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      rd_ptr <= rd_ptr + PtrWidth'(drain);
      wr_ptr <= wr_ptr + PtrWidth'(push_total);
      count  <= count + CountWidth'(push_total) - CountWidth'(drain);
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid[0]) begin
      entry_addr[wr_ptr] <= push_addr[0];
      entry_data[wr_ptr] <= push_data[0];
      entry_mask[wr_ptr] <= push_mask[0];
    end
    if (push_valid[1]) begin
      entry_addr[wr_ptr+1'b1] <= push_addr[1];
      entry_data[wr_ptr+1'b1] <= push_data[1];
      entry_mask[wr_ptr+1'b1] <= push_mask[1];
    end
  end

  // Merge pending writes, oldest first
  for (genvar port = 0; port < 2; port++) begin : g_forward
    always_comb begin
      logic [PtrWidth-1:0] index;
      forward_data[port] = '0;
      forward_mask[port] = '0;
      for (int age = 0; age < Depth; age++) begin
        index = rd_ptr + PtrWidth'(age);
        if ((CountWidth'(age) < count) && (entry_addr[index] == read_addr[port])) begin
          forward_data[port] = (forward_data[port] & ~entry_mask[index]) |
              (entry_data[index] & entry_mask[index]);
          forward_mask[port] = forward_mask[port] | entry_mask[index];
        end
      end
    end
  end

endmodule
