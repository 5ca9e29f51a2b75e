// Single-clock FIFO with its head in flops. The entries sit in the RAM wrapper
// behind a two-entry output stage, which hides the RAM's read latency so that a
// pop can happen in every cycle.
module utm_sync_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    localparam int unsigned LevelWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    input  logic                  pop,
    output logic                  out_valid,
    output logic [     Width-1:0] out_data,
    output logic [LevelWidth-1:0] count
);

  // The RAM holds at most Depth - 1 entries, because the output stage holds at
  // least one whenever the RAM holds any, so a write never meets a read of the
  // same address. We round its depth up to a power of two so that no address
  // value passes the end of the array (16 entries for the 16-beat FIFO).
  localparam int unsigned RamDepth = 1 << $clog2(Depth - 1);
  localparam int unsigned RamAddrWidth = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned RamLevelWidth = $clog2(RamDepth + 1);

  logic [RamAddrWidth-1:0] write_addr;
  logic [RamAddrWidth-1:0] read_addr;
  logic [RamLevelWidth-1:0] ram_count;
  logic read_pending;
  logic [Width-1:0] read_data;

  logic head_valid;
  logic [Width-1:0] head_data;
  logic spare_valid;
  logic [Width-1:0] spare_data;

  logic [1:0] staged_after_pop;
  logic bypass;
  logic ram_write;
  logic read_issue;
  logic incoming_valid;
  logic [Width-1:0] incoming_data;
  logic kept_valid;
  logic [Width-1:0] kept_data;

  // Room in the output stage
  always_comb begin
    staged_after_pop = 2'(head_valid) + 2'(spare_valid) + 2'(read_pending) - 2'(pop);
  end

  // A push into an empty FIFO goes straight to the output stage. A push into a
  // full one is not allowed, and a RAM read is issued only when its data is
  // sure to find a free place in the output stage.
  assign bypass = push && (ram_count == '0) && !read_pending && (staged_after_pop < 2'd2);
  assign ram_write = push && !bypass;
  assign read_issue = (ram_count != '0) && (staged_after_pop <= 2'd1);

  assign incoming_valid = read_pending || bypass;
  assign incoming_data = read_pending ? read_data : push_data;

  // Head after the pop
  assign kept_valid = pop ? spare_valid : head_valid;
  assign kept_data = pop ? spare_data : head_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      spare_valid  <= 1'b0;
      read_pending <= 1'b0;
    end else begin
      head_valid   <= kept_valid || incoming_valid;
      spare_valid  <= (pop ? 1'b0 : spare_valid) || (kept_valid && incoming_valid);
      read_pending <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (!kept_valid) begin
      head_data <= incoming_data;
    end else begin
      head_data <= kept_data;
    end
    if (kept_valid && incoming_valid) begin
      spare_data <= incoming_data;
    end
  end

  // RAM pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr  <= '0;
      ram_count  <= '0;
      count      <= '0;
    end else begin
      if (ram_write) begin
        write_addr <= (write_addr == RamAddrWidth'(RamDepth - 1)) ? '0 : write_addr + 1'b1;
      end
      if (read_issue) begin
        read_addr <= (read_addr == RamAddrWidth'(RamDepth - 1)) ? '0 : read_addr + 1'b1;
      end
      ram_count <= ram_count + RamLevelWidth'(ram_write) - RamLevelWidth'(read_issue);
      count <= count + LevelWidth'(push) - LevelWidth'(pop);
    end
  end

  utm_ram_1r1w #(
      .Depth(RamDepth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(write_addr),
      .wr_data(push_data),
      .wr_mask({Width{1'b1}}),
      .rd_en  (read_issue),
      .rd_addr(read_addr),
      .rd_data(read_data)
  );

  assign out_valid = head_valid;
  assign out_data  = head_data;

endmodule
