// One-write one-read RAM with a bit mask and data one cycle after the read.
// Arrays up to FlopLimit bits are flops, and larger ones are tiled from the
// platform's 128 x 64 two-port register file. A read of a word written in the
// same cycle returns unknown data, and no unit may use it.
module utm_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned FlopLimit = 4096,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data,
    input  logic [    Width-1:0] wr_mask,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data
);

  if (Depth * Width <= FlopLimit) begin : g_flops

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned PadWidth = Cols * TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [PadWidth-1:0] wr_data_pad;
    logic [PadWidth-1:0] wr_mask_pad;
    logic [PadWidth-1:0] tile_data[2**RowWidth];
    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] rd_row;
    logic [RowWidth-1:0] rd_row_q;
    logic [TileAddrWidth-1:0] wr_word;
    logic [TileAddrWidth-1:0] rd_word;

    assign wr_data_pad = PadWidth'(wr_data);
    assign wr_mask_pad = PadWidth'(wr_mask);

    if (Rows > 1) begin : g_rows
      assign wr_row = wr_addr[AddrWidth-1:TileAddrWidth];
      assign rd_row = rd_addr[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end
    assign wr_word = wr_addr[TileAddrWidth-1:0];
    assign rd_word = rd_addr[TileAddrWidth-1:0];

    // Row of the read in flight
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == RowWidth'(row))),
            .waddr_in (wr_word),
            .wdata_in (wr_data_pad[col*TileWidth+:TileWidth]),
            .wmask_in (wr_mask_pad[col*TileWidth+:TileWidth]),
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == RowWidth'(row))),
            .raddr_in (rd_word),
            .rdata_out(tile_data[row][col*TileWidth+:TileWidth])
        );
      end
    end

    // Rows are padded with zeros to a power of two, so every value of the row
    // index selects a driven row (a single row still has a one-bit index).
    for (genvar row = Rows; row < 2 ** RowWidth; row++) begin : g_no_row
      assign tile_data[row] = '0;
    end

    assign rd_data = tile_data[rd_row_q][Width-1:0];

  end

endmodule
