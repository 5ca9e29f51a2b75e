// Read pipeline checks of the data buffer
module utm_data_buf_sva #(
    parameter int unsigned Quadrants = 4,
    parameter int unsigned QuadrantGroups = 8,
    parameter int unsigned ReadLatency = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      rd_en,
    input logic [QuadrantGroups-1:0] group_valid   [Quadrants],
    input logic [     Quadrants-1:0] quadrant_valid
);

  // Cycles since reset, up to the latency
  logic [$clog2(ReadLatency+1)-1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != ReadLatency) begin
      settled <= settled + 1'b1;
    end
  end

  a_one_quadrant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(quadrant_valid));

  for (genvar quadrant = 0; quadrant < Quadrants; quadrant++) begin : g_quadrant
    a_one_group :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_valid[quadrant]));
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled == ReadLatency) |-> ((|quadrant_valid) == $past(
      rd_en, ReadLatency
  )));

endmodule

// The buffer's latency is fixed by its stages, so the default stands
bind utm_data_buf utm_data_buf_sva #(
    .Quadrants     (Quadrants),
    .QuadrantGroups(QuadrantGroups)
) u_data_buf_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_en         (rd_en),
    .group_valid   (group_valid),
    .quadrant_valid(quadrant_valid)
);
