// Round-robin pick: the first set bit at or after start, wrapping around
module utm_sched_rr #(
    parameter int unsigned Width = 8,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] mask,
    input  logic [IndexWidth-1:0] start,
    output logic                  found,
    output logic [IndexWidth-1:0] index
);

  logic [Width-1:0] upper;
  logic [IndexWidth-1:0] upper_index;
  logic [IndexWidth-1:0] lower_index;

  // Bits at or after start
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      upper[i] = mask[i] && (IndexWidth'(i) >= start);
    end
  end

  // Lowest set bit of each half
  always_comb begin
    upper_index = '0;
    lower_index = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (upper[i]) upper_index = IndexWidth'(i);
      if (mask[i]) lower_index = IndexWidth'(i);
    end
  end

  assign found = |mask;
  assign index = (|upper) ? upper_index : lower_index;

endmodule
