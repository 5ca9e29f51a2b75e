// Token bucket of a class or of the port, in signed whole bytes plus a 16-bit
// fraction. The carry out of the fraction reaches the bytes one cycle later, so
// no adder is wider than the byte part. A debit waits one cycle in owed, and
// until it is paid the cap and allow tests use bounds that already hold it.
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
  level_t limit_next[3];

  // Bucket value = level - owed + carry + fraction / 2^16
  level_t level;
  logic [RateFracBits-1:0] fraction;
  logic carry;
  logic [DebitWidth-1:0] owed;
  logic take;

  // Bounds with the owed debit in them
  level_t limit[3];
  level_t limit_paid[3];
  level_t owed_less;
  level_t debit_less;

  logic [RateFracBits:0] fraction_sum;
  level_t owed_inverse;
  level_t save_sum;
  level_t save_carry;
  level_t grown;
  logic [2:0] at_limit;
  logic capped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled     <= 1'b0;
      rate_frac   <= '0;
      rate_whole  <= '0;
      burst_level <= '0;
    end else begin
      enabled     <= shaped;
      rate_frac   <= rate[RateFracBits-1:0];
      rate_whole  <= LevelWidth'(rate[RateWidth-1:RateFracBits]);
      burst_level <= LevelWidth'(burst);
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      limit_next[i] = LevelWidth'(burst) - LevelWidth'(rate[RateWidth-1:RateFracBits]) -
          LevelWidth'(i);
    end
  end

  // The pop outcome behind debit_valid arrives late in the cycle, so here it
  // only selects between registers. The paid bounds are formed from the
  // registered ones a cycle ahead. That is exact because the scheduler holds
  // the debit steady for the cycle before debit_valid and the configuration
  // for the two cycles before it.
  assign take = enabled && debit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed       <= '0;
      owed_less  <= '1;
      debit_less <= '0;
      limit      <= '{default: '0};
      limit_paid <= '{default: '0};
    end else begin
      owed       <= take ? debit : '0;
      owed_less  <= take ? debit_less : '1;
      debit_less <= LevelWidth'(debit) - LevelWidth'(1);
      for (int i = 0; i < 3; i++) begin
        limit[i]      <= take ? limit_paid[i] : limit_next[i];
        limit_paid[i] <= limit[i] + LevelWidth'(debit);
      end
    end
  end

  // Fraction add
  assign fraction_sum = {1'b0, fraction} + {1'b0, rate_frac};

  // Level + rate + carry - owed, by carry-save
  assign owed_inverse = ~LevelWidth'(owed);
  assign save_sum = level ^ rate_whole ^ owed_inverse;
  assign save_carry = {
    ((level[LevelWidth-2:0] & rate_whole[LevelWidth-2:0]) |
     (level[LevelWidth-2:0] & owed_inverse[LevelWidth-2:0]) |
     (rate_whole[LevelWidth-2:0] & owed_inverse[LevelWidth-2:0])),
    carry
  };
  assign grown = level_t'(({save_sum, 1'b1} + {save_carry, 1'b1}) >> 1);

  // Cap when the bucket plus the fraction carry and the rate reaches the burst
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
    end else if (!enabled || capped) begin
      level    <= burst_level;
      fraction <= '0;
      carry    <= 1'b0;
    end else begin
      level    <= grown;
      fraction <= fraction_sum[RateFracBits-1:0];
      carry    <= fraction_sum[RateFracBits];
    end
  end

  // Zero or more: level + carry >= owed. The carry takes part only through the
  // equality term, which keeps it off the wide compare.
  assign allow = !enabled || (level >= level_t'(owed)) || (carry && (level == owed_less));

  // Minus the overhead or more
  if (Early) begin : g_early
    level_t floor_level[2];
    level_t floor_paid [2];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        floor_level <= '{default: '0};
        floor_paid  <= '{default: '0};
      end else begin
        for (int i = 0; i < 2; i++) begin
          floor_level[i] <= take ? floor_paid[i] : -LevelWidth'(overhead) - LevelWidth'(i);
          floor_paid[i]  <= floor_level[i] + LevelWidth'(debit);
        end
      end
    end

    assign allow_early = !enabled || (level >= floor_level[0]) ||
        (carry && (level == floor_level[1]));
  end else begin : g_no_early
    logic unused_overhead;
    assign unused_overhead = ^overhead;
    assign allow_early = allow;
  end

endmodule
