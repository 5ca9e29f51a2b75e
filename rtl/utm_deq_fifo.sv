// Small flop FIFO whose head is valid in the cycle after any push
module utm_deq_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned LevelWidth = $clog2(Depth + 1),
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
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

  logic [Width-1:0] entry[Depth];
  logic [IndexWidth-1:0] write_index;
  logic [IndexWidth-1:0] read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push) begin
        write_index <= (write_index == IndexWidth'(Depth - 1)) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == IndexWidth'(Depth - 1)) ? '0 : read_index + 1'b1;
      end
      count <= count + LevelWidth'(push) - LevelWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_index] <= push_data;
    end
  end

  assign out_valid = (count != '0);
  assign out_data  = entry[read_index];

endmodule
