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

  logic [LowWidth:0] low_sum;

  assign low_sum = {1'b0, low} + (LowWidth + 1)'(inc);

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
