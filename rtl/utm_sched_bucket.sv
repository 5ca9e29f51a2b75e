// Token bucket of a class or of the port
//
// We keep the bucket as signed whole bytes plus a 16-bit fraction, and the
// carry out of the fraction is added to the bytes one cycle later, so no
// adder is wider than the byte part. The cap at the burst is decided by
// comparing the bucket with burst minus rate, registered from the
// configuration, beside the add, and the debit of a chosen packet is folded
// into the same add through a carry-save stage.
module utm_sched_bucket
  import utm_pkg::*;
#(
    parameter bit Early = 1'b0,
    localparam int unsigned DebitWidth = LenWidth + 1,
    localparam int unsigned LevelWidth = BurstWidth + 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     shaped,
    input  logic [    RateWidth-1:0] rate,
    input  logic [   BurstWidth-1:0] burst,
    input  logic [OverheadWidth-1:0] overhead,
    input  logic                     debit_valid,
    input  logic [   DebitWidth-1:0] debit,
    output logic                     allow,
    output logic                     allow_early
);

  typedef logic signed [LevelWidth-1:0] level_t;

  // Configuration as used, one cycle behind the registers
  logic enabled;
  logic [RateFracBits-1:0] rate_frac;
  level_t rate_whole;
  level_t burst_level;
  level_t limit[3];

  // Bucket value = level + carry + fraction / 2^16
  level_t level;
  logic [RateFracBits-1:0] fraction;
  logic carry;

  logic [RateFracBits:0] fraction_sum;
  level_t debit_inverse;
  level_t save_sum;
  level_t save_carry;
  level_t grown;
  level_t refilled;
  logic [2:0] at_limit;
  logic capped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled     <= 1'b0;
      rate_frac   <= '0;
      rate_whole  <= '0;
      burst_level <= '0;
      limit       <= '{default: '0};
    end else begin
      enabled     <= shaped;
      rate_frac   <= rate[RateFracBits-1:0];
      rate_whole  <= LevelWidth'(rate[RateWidth-1:RateFracBits]);
      burst_level <= LevelWidth'(burst);
      for (int i = 0; i < 3; i++) begin
        limit[i] <= LevelWidth'(burst) - LevelWidth'(rate[RateWidth-1:RateFracBits]) -
            LevelWidth'(i);
      end
    end
  end

  // Fraction add
  assign fraction_sum = {1'b0, fraction} + {1'b0, rate_frac};

  // Level + rate + carry - debit, with the debit folded in by carry-save
  assign debit_inverse = ~(debit_valid ? LevelWidth'(debit) : '0);
  assign save_sum = level ^ rate_whole ^ debit_inverse;
  assign save_carry = {
    ((level[LevelWidth-2:0] & rate_whole[LevelWidth-2:0]) |
     (level[LevelWidth-2:0] & debit_inverse[LevelWidth-2:0]) |
     (rate_whole[LevelWidth-2:0] & debit_inverse[LevelWidth-2:0])),
    carry
  };
  assign grown = level_t'(({save_sum, 1'b1} + {save_carry, 1'b1}) >> 1);

  // Burst - debit
  assign refilled = level_t'(({burst_level, 1'b1} + {debit_inverse, 1'b1}) >> 1);

  // Cap when level + carry + fraction carry + rate reaches the burst
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      at_limit[i] = (level >= limit[i]);
    end
    unique case ({
      carry, fraction_sum[RateFracBits]
    })
      2'b00:   capped = at_limit[0];
      2'b11:   capped = at_limit[2];
      default: capped = at_limit[1];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level    <= '0;
      fraction <= '0;
      carry    <= 1'b0;
    end else if (!enabled) begin
      level    <= burst_level;
      fraction <= '0;
      carry    <= 1'b0;
    end else if (capped) begin
      level    <= refilled;
      fraction <= '0;
      carry    <= 1'b0;
    end else begin
      level    <= grown;
      fraction <= fraction_sum[RateFracBits-1:0];
      carry    <= fraction_sum[RateFracBits];
    end
  end

  // Zero or more
  assign allow = !enabled || !level[LevelWidth-1] || (carry && (&level));

  // Minus the overhead or more
  if (Early) begin : g_early
    level_t floor_level[2];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        floor_level <= '{default: '0};
      end else begin
        floor_level[0] <= -LevelWidth'(overhead);
        floor_level[1] <= -LevelWidth'(overhead) - LevelWidth'(1);
      end
    end

    assign allow_early = !enabled || (level >= (carry ? floor_level[1] : floor_level[0]));
  end else begin : g_no_early
    logic unused_overhead;
    assign unused_overhead = ^overhead;
    assign allow_early = allow;
  end

endmodule
