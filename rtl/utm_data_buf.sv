// The shared data buffer, on register file tiles in four quadrants, each made
// of groups of four tile rows that are placed together. Writes and read
// addresses are registered once per quadrant before they fan out, so the tiles
// see them in port order. A read is selected within its group and then its
// quadrant into registers, and across the quadrants after that, so its data
// follows the address by four cycles.
module utm_data_buf
  import utm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [DataAddrWidth-1:0] wr_addr,
    input  logic [    DataWidth-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [DataAddrWidth-1:0] rd_addr,
    output logic [    DataWidth-1:0] rd_data
);

  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned Rows = NumCells * BeatsPerCell / TileDepth;
  localparam int unsigned Cols = DataWidth / TileWidth;
  localparam int unsigned GroupRows = (Rows >= 4) ? 4 : Rows;
  localparam int unsigned Groups = Rows / GroupRows;
  localparam int unsigned Quadrants = (Groups >= 4) ? 4 : Groups;
  localparam int unsigned QuadrantGroups = Groups / Quadrants;

  // Address fields, from the top: quadrant, group, row, word
  localparam int unsigned WordWidth = $clog2(TileDepth);
  localparam int unsigned RowBits = $clog2(GroupRows);
  localparam int unsigned GroupBits = $clog2(QuadrantGroups);
  localparam int unsigned QuadrantBits = $clog2(Quadrants);
  localparam int unsigned LocalWidth = WordWidth + RowBits + GroupBits;
  localparam int unsigned RowWidth = (RowBits > 0) ? RowBits : 1;
  localparam int unsigned GroupWidth = (GroupBits > 0) ? GroupBits : 1;
  localparam int unsigned QuadrantWidth = (QuadrantBits > 0) ? QuadrantBits : 1;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [QuadrantWidth-1:0] quadrant_t;

  function automatic quadrant_t quadrant_of(logic [DataAddrWidth-1:0] addr);
    return (QuadrantBits > 0) ? quadrant_t'(addr >> LocalWidth) : '0;
  endfunction

  function automatic group_t group_of(local_t addr);
    return (GroupBits > 0) ? group_t'(addr >> (WordWidth + RowBits)) : '0;
  endfunction

  function automatic row_t row_of(local_t addr);
    return (RowBits > 0) ? row_t'(addr >> WordWidth) : '0;
  endfunction

  // Per quadrant: broadcast registers, and the read data of its groups
  logic [Quadrants-1:0] write_en;
  local_t write_addr[Quadrants];
  data_t write_data[Quadrants];
  logic [Quadrants-1:0] read_en;
  local_t read_addr[Quadrants];
  logic [QuadrantGroups-1:0] group_valid[Quadrants];
  data_t group_data[Quadrants][QuadrantGroups];
  logic [Quadrants-1:0] quadrant_valid;
  data_t quadrant_data[Quadrants];

  for (genvar quadrant = 0; quadrant < Quadrants; quadrant++) begin : g_quadrant

    // Write and read broadcast
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_en[quadrant] <= 1'b0;
        read_en[quadrant]  <= 1'b0;
      end else begin
        write_en[quadrant] <= wr_en && (quadrant_of(wr_addr) == quadrant_t'(quadrant));
        read_en[quadrant]  <= rd_en && (quadrant_of(rd_addr) == quadrant_t'(quadrant));
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        write_addr[quadrant] <= local_t'(wr_addr);
        write_data[quadrant] <= wr_data;
      end
      if (rd_en) begin
        read_addr[quadrant] <= local_t'(rd_addr);
      end
    end

    for (genvar group = 0; group < QuadrantGroups; group++) begin : g_group
      logic  write_hit;
      logic  read_hit;
      logic  tile_valid;
      row_t  tile_row;
      data_t tile_data  [GroupRows];

      assign write_hit = write_en[quadrant] && (group_of(write_addr[quadrant]) == group_t'(group));
      assign read_hit  = read_en[quadrant] && (group_of(read_addr[quadrant]) == group_t'(group));

      // Tiles
      for (genvar row = 0; row < GroupRows; row++) begin : g_row
        logic tile_write;
        logic tile_read;

        assign tile_write = write_hit && (row_of(write_addr[quadrant]) == row_t'(row));
        assign tile_read  = read_hit && (row_of(read_addr[quadrant]) == row_t'(row));

        for (genvar col = 0; col < Cols; col++) begin : g_col
          fakeregfile_128x64 u_tile (
              .wclk     (clk),
              .wen_in   (tile_write),
              .waddr_in (word_t'(write_addr[quadrant])),
              .wdata_in (write_data[quadrant][col*TileWidth+:TileWidth]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (word_t'(read_addr[quadrant])),
              .rdata_out(tile_data[row][col*TileWidth+:TileWidth])
          );
        end
      end

      // Row select into the group register
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          tile_valid <= 1'b0;
          group_valid[quadrant][group] <= 1'b0;
        end else begin
          tile_valid <= read_hit;
          group_valid[quadrant][group] <= tile_valid;
        end
      end

      always_ff @(posedge clk) begin
        if (read_hit) begin
          tile_row <= row_of(read_addr[quadrant]);
        end
        if (tile_valid) begin
          group_data[quadrant][group] <= tile_data[(GroupRows>1)?tile_row : '0];
        end
      end
    end

    // Group select into the quadrant register. At most one group of a
    // quadrant holds a read, so the select is an OR of the valid groups.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quadrant_valid[quadrant] <= 1'b0;
      end else begin
        quadrant_valid[quadrant] <= |group_valid[quadrant];
      end
    end

    always_ff @(posedge clk) begin
      if (|group_valid[quadrant]) begin
        quadrant_data[quadrant] <= select_group(group_valid[quadrant], group_data[quadrant]);
      end
    end

  end

  function automatic data_t select_group(logic [QuadrantGroups-1:0] valid,
                                         data_t data[QuadrantGroups]);
    data_t result = '0;
    for (int group = 0; group < QuadrantGroups; group++) begin
      if (valid[group]) result |= data[group];
    end
    return result;
  endfunction

  // Quadrant select
  always_comb begin
    rd_data = '0;
    for (int quadrant = 0; quadrant < Quadrants; quadrant++) begin
      if (quadrant_valid[quadrant]) rd_data |= quadrant_data[quadrant];
    end
  end

endmodule
