// Bound checker of the split-carry statistics counter
module utm_stat_counter_sva #(
    parameter int unsigned Width    = 40,
    parameter int unsigned LowWidth = 20,
    parameter int unsigned IncWidth = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      IncWidth-1:0] inc,
    input logic [Width-LowWidth-1:0] high,
    input logic                      carry,
    input logic [      LowWidth-1:0] low
);

  logic [Width-1:0] value;
  logic [Width-1:0] expected;
  logic             carried;
  logic             stepped;

  assign value = {high + (Width - LowWidth)'(carry), low};

  default clocking cb @(posedge clk);
  endclocking

  // The count moves by exactly the increment, wrapping at the full width, and
  // a carry is folded before the next one can arise. Both rules are one check
  // on registers of the last cycle, because the simulator pays for each check
  // of the several hundred counters in every cycle.
  always_ff @(posedge clk) begin
    expected <= value + Width'(inc);
    carried  <= carry;
    stepped  <= rst_n;
  end

  a_step :
  assert property (disable iff (!rst_n) stepped |-> (value == expected) && !(carried && carry))
  else
    $error("count %0h where %0h was due, carry %b after carry %b", value, expected, carry, carried);

endmodule

bind utm_stat_counter utm_stat_counter_sva #(
    .Width   (Width),
    .LowWidth(LowWidth),
    .IncWidth(IncWidth)
) u_stat_counter_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .inc  (inc),
    .high (high),
    .carry(carry),
    .low  (low)
);
