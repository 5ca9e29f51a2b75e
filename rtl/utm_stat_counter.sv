// Statistics counter with the carry into its high half registered
module utm_stat_counter #(
    parameter int unsigned Width    = 40,
    parameter int unsigned LowWidth = 20,
    parameter int unsigned IncWidth = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [      IncWidth-1:0] inc,
    output logic [Width-LowWidth-1:0] high,
    output logic                      carry,
    output logic [      LowWidth-1:0] low
);

  // The increment reaches only the bottom part of the low half, and the top
  // part takes its carry from an increment made ahead
  localparam int unsigned BottomWidth = LowWidth / 2;
  localparam int unsigned TopWidth = LowWidth - BottomWidth;

  logic [BottomWidth:0] bottom_sum;
  logic [TopWidth:0] top_up;
  logic [LowWidth:0] low_sum;

  assign bottom_sum = {1'b0, low[BottomWidth-1:0]} + (BottomWidth + 1)'(inc);
  assign top_up = {1'b0, low[LowWidth-1:BottomWidth]} + 1'b1;
  assign low_sum = bottom_sum[BottomWidth] ? {top_up, bottom_sum[BottomWidth-1:0]} :
      {1'b0, low[LowWidth-1:BottomWidth], bottom_sum[BottomWidth-1:0]};

  // The count is {high + carry, low}. The carry reaches the high half one
  // cycle late, which cannot lose a carry because the low half needs far more
  // than one cycle to wrap again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low   <= '0;
      carry <= 1'b0;
      high  <= '0;
    end else begin
      low   <= low_sum[LowWidth-1:0];
      carry <= low_sum[LowWidth];
      high  <= high + (Width - LowWidth)'(carry);
    end
  end

endmodule
