// APB4 registers of the traffic manager. An access is decoded in its setup
// phase, sampled in the first access cycle and answered in the third cycle
// after the setup, and writes and strobes take effect in the second access
// cycle.
module utm_regs
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    utm_cfg_if.regs    cfg,
    utm_stat_if.regs   stat,
    utm_qstate_if.user qstate,
    utm_class_if.user  cls,

    input logic [PauseWidth-1:0] pause_tx,
    input logic [PauseWidth-1:0] pause_rx
);

  localparam logic [31:0] IdValue = 32'h5554_4D01;
  localparam logic [11:0] CounterBase = 12'h400;
  localparam int unsigned CounterLowWidth = 20;
  localparam int unsigned CounterHighWidth = StatWidth - CounterLowWidth;
  localparam int unsigned ErrorBits = 3;
  localparam int unsigned MarkShift = 16;

  typedef enum logic [3:0] {
    GlobalId             = 4'd0,
    GlobalStatus         = 4'd1,
    GlobalCommit         = 4'd2,
    GlobalError          = 4'd3,
    GlobalIrqEnable      = 4'd4,
    GlobalHwmClear       = 4'd5,
    GlobalPortCtrl       = 4'd6,
    GlobalPortRate       = 4'd7,
    GlobalPortBurst      = 4'd8,
    GlobalPause          = 4'd9,
    GlobalTotalOccupancy = 4'd10,
    GlobalLengthErrors   = 4'd11,
    GlobalClassMismatch  = 4'd12
  } global_reg_e;

  typedef enum logic [1:0] {
    AccessIdle,
    AccessSample,
    AccessFinish,
    AccessDone
  } access_state_e;

  // ERROR bits
  localparam int unsigned ErrorLosslessDrop = 0;
  localparam int unsigned ErrorCommitRefused = 1;
  localparam int unsigned ErrorLengthError = 2;

  localparam logic [2:0] ClassOccupancy = 3'd7;

  access_state_e state;

  // Decode of the setup phase
  logic aligned;
  logic [11:2] counter_offset;
  logic decode_global;
  logic decode_class;
  logic decode_queue;
  logic decode_counter;
  logic decode_read_only;
  logic [3:0] decode_global_index;

  // Captured access
  logic access_write;
  logic [31:0] access_data;
  logic [31:0] access_mask;
  logic hit_global;
  global_reg_e global_reg;
  logic hit_class;
  class_t class_index;
  logic [2:0] class_reg;
  logic hit_queue;
  queue_t queue_index;
  logic hit_counter;
  queue_t counter_queue;
  logic [1:0] counter_kind;
  logic counter_high;
  logic access_error;

  // Register state
  logic [ErrorBits-1:0] error;
  logic [ErrorBits-1:0] irq_enable;
  logic [ErrorBits-1:0] error_set;
  logic [ErrorBits-1:0] error_clear;
  logic [31:0] length_errors;
  logic [31:0] class_mismatch;
  logic [7:0] holding;
  count_t total_mark;
  count_t total_mark_now;
  count_t class_mark[NumClasses];
  count_t class_mark_now[NumClasses];
  logic mark_restart;
  logic [PauseWidth-1:0] pause_mask;

  // Config readback and status
  logic [31:0] class_word;
  logic [31:0] queue_word;
  logic [31:0] port_ctrl_word;
  logic [31:0] port_rate_word;
  logic [31:0] port_burst_word;
  logic [2:0] status;
  logic commit_refused;

  // Write strobes
  logic write_ok;
  logic write_global;
  logic write_class;
  logic write_queue;
  logic write_port_ctrl;
  logic write_port_rate;
  logic write_port_burst;
  logic write_commit;
  logic write_hwm_clear;

  // Read pipeline
  logic [31:0] global_word;
  logic [31:0] global_sample;
  logic [31:0] class_sample;
  logic [31:0] queue_sample;
  logic [CounterHighWidth-1:0] counter_sample_high;
  logic counter_sample_carry;
  logic [CounterLowWidth-1:0] counter_sample_low;
  logic [StatWidth-1:0] counter_value;
  logic [31:0] read_data;
  logic [31:0] rdata;
  logic error_response;

  // Access sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= AccessIdle;
    end else begin
      case (state)
        AccessIdle:   if (psel && !penable) state <= AccessSample;
        AccessSample: state <= AccessFinish;
        AccessFinish: state <= AccessDone;
        AccessDone:   state <= AccessIdle;
        default:      state <= AccessIdle;
      endcase
    end
  end

  // Address decode
  always_comb begin
    aligned = paddr[1:0] == 2'b00;
    counter_offset = paddr[11:2] - CounterBase[11:2];
    decode_global_index = paddr[5:2];
    decode_global = aligned && paddr[11:6] == '0 && decode_global_index <= 4'(GlobalClassMismatch);
    decode_class = aligned && paddr[11:8] == 4'h1 && 32'(paddr[7:5]) < NumClasses;
    decode_queue = aligned && paddr[11:8] == 4'h2 && 32'(paddr[7:2]) < NumQueues;
    decode_counter = aligned && paddr >= CounterBase && 32'(counter_offset[11:5]) < NumQueues
        && counter_offset[4:3] != 2'b11;
    decode_read_only = decode_counter || (decode_class && paddr[4:2] == ClassOccupancy);
    if (decode_global) begin
      case (decode_global_index)
        GlobalId, GlobalStatus, GlobalPause, GlobalTotalOccupancy, GlobalLengthErrors,
            GlobalClassMismatch:
        decode_read_only = 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_write <= 1'b0;
      access_data <= '0;
      access_mask <= '0;
      hit_global <= 1'b0;
      global_reg <= GlobalId;
      hit_class <= 1'b0;
      class_index <= '0;
      class_reg <= '0;
      hit_queue <= 1'b0;
      queue_index <= '0;
      hit_counter <= 1'b0;
      counter_queue <= '0;
      counter_kind <= '0;
      counter_high <= 1'b0;
      access_error <= 1'b0;
    end else if (state == AccessIdle && psel && !penable) begin
      access_write <= pwrite;
      access_data <= pwdata;
      access_mask <= {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
      hit_global <= decode_global;
      global_reg <= global_reg_e'(decode_global_index);
      hit_class <= decode_class;
      class_index <= class_t'(paddr[7:5]);
      class_reg <= paddr[4:2];
      hit_queue <= decode_queue;
      queue_index <= queue_t'(paddr[7:2]);
      hit_counter <= decode_counter;
      counter_queue <= queue_t'(counter_offset[11:5]);
      counter_kind <= counter_offset[4:3];
      counter_high <= counter_offset[2];
      access_error <= !(decode_global || decode_class || decode_queue || decode_counter)
          || (pwrite && decode_read_only);
    end
  end

  // Write strobes
  // Writes wait for the second access cycle, once the decode has decided
  // whether the access ends with PSLVERR
  assign write_ok = state == AccessFinish && access_write && !access_error;
  assign write_global = write_ok && hit_global;
  assign write_class = write_ok && hit_class;
  assign write_queue = write_ok && hit_queue;
  assign write_port_ctrl = write_global && global_reg == GlobalPortCtrl;
  assign write_port_rate = write_global && global_reg == GlobalPortRate;
  assign write_port_burst = write_global && global_reg == GlobalPortBurst;
  assign write_commit = write_global && global_reg == GlobalCommit
      && access_data[0] && access_mask[0];
  assign write_hwm_clear = write_global && global_reg == GlobalHwmClear
      && access_data[0] && access_mask[0];

  utm_regs_config u_config (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .class_index     (class_index),
      .class_reg       (class_reg),
      .queue_index     (queue_index),
      .write_class     (write_class),
      .write_queue     (write_queue),
      .write_port_ctrl (write_port_ctrl),
      .write_port_rate (write_port_rate),
      .write_port_burst(write_port_burst),
      .write_data      (access_data),
      .write_mask      (access_mask),
      .commit          (write_commit),
      .class_word      (class_word),
      .queue_word      (queue_word),
      .port_ctrl_word  (port_ctrl_word),
      .port_rate_word  (port_rate_word),
      .port_burst_word (port_burst_word),
      .commit_refused  (commit_refused),
      .status          (status)
  );

  utm_regs_counters #(
      .LowWidth(CounterLowWidth)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .stat        (stat),
      .qstate      (qstate),
      .sample      (state == AccessSample),
      .sample_queue(counter_queue),
      .sample_kind (counter_kind),
      .sample_high (counter_sample_high),
      .sample_carry(counter_sample_carry),
      .sample_low  (counter_sample_low)
  );

  // Sticky errors
  assign error_set[ErrorLosslessDrop] = stat.lossless_drop;
  assign error_set[ErrorCommitRefused] = commit_refused;
  assign error_set[ErrorLengthError] = stat.len_drop || stat.discard;
  assign error_clear = write_global && global_reg == GlobalError
      ? access_data[ErrorBits-1:0] & access_mask[ErrorBits-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      error <= (error & ~error_clear) | error_set;
      if (write_global && global_reg == GlobalIrqEnable) begin
        irq_enable <= (irq_enable & ~access_mask[ErrorBits-1:0])
            | (access_data[ErrorBits-1:0] & access_mask[ErrorBits-1:0]);
      end
      irq <= |(error & irq_enable);
    end
  end

  // Event counters, each split in halves with the carry between them
  // registered, as a 32-bit carry chain behind the strobes is too long
  localparam int unsigned EventLowWidth = 16;

  logic [31-EventLowWidth:0] length_errors_high;
  logic                      length_errors_carry;
  logic [ EventLowWidth-1:0] length_errors_low;
  logic [31-EventLowWidth:0] class_mismatch_high;
  logic                      class_mismatch_carry;
  logic [ EventLowWidth-1:0] class_mismatch_low;

  utm_stat_counter #(
      .Width   (32),
      .LowWidth(EventLowWidth),
      .IncWidth(2)
  ) u_length_errors (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  ({1'b0, stat.len_drop} + {1'b0, stat.discard}),
      .high (length_errors_high),
      .carry(length_errors_carry),
      .low  (length_errors_low)
  );

  utm_stat_counter #(
      .Width   (32),
      .LowWidth(EventLowWidth),
      .IncWidth(1)
  ) u_class_mismatch (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (stat.mismatch),
      .high (class_mismatch_high),
      .carry(class_mismatch_carry),
      .low  (class_mismatch_low)
  );

  assign length_errors = {
    length_errors_high + (32 - EventLowWidth)'(length_errors_carry), length_errors_low
  };
  assign class_mismatch = {
    class_mismatch_high + (32 - EventLowWidth)'(class_mismatch_carry), class_mismatch_low
  };

  // High-water marks
  // A restart loads the occupancy of the cycle after the HWM_CLEAR write, so
  // a change that lands with the write is in the new mark.
  always_comb begin
    total_mark_now = mark_restart || cls.total > total_mark ? cls.total : total_mark;
    for (int k = 0; k < NumClasses; k++) begin
      class_mark_now[k] = mark_restart || cls.occupancy[k] > class_mark[k]
          ? cls.occupancy[k] : class_mark[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_restart <= 1'b0;
      total_mark   <= '0;
      for (int k = 0; k < NumClasses; k++) begin
        class_mark[k] <= '0;
      end
    end else begin
      mark_restart <= write_hwm_clear;
      total_mark   <= total_mark_now;
      class_mark   <= class_mark_now;
    end
  end

  // Read sample
  assign pause_mask = PauseWidth'((1 << NumClasses) - 1);

  always_comb begin
    case (global_reg)
      GlobalId:             global_word = IdValue;
      GlobalStatus:         global_word = 32'(status);
      GlobalError:          global_word = 32'(error);
      GlobalIrqEnable:      global_word = 32'(irq_enable);
      GlobalPortCtrl:       global_word = port_ctrl_word;
      GlobalPortRate:       global_word = port_rate_word;
      GlobalPortBurst:      global_word = port_burst_word;
      GlobalPause:          global_word = {16'b0, pause_rx & pause_mask, pause_tx & pause_mask};
      GlobalTotalOccupancy: global_word = 32'(cls.total) | (32'(total_mark_now) << MarkShift);
      GlobalLengthErrors:   global_word = length_errors;
      GlobalClassMismatch:  global_word = class_mismatch;
      default:              global_word = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_sample <= '0;
      class_sample  <= '0;
      queue_sample  <= '0;
    end else if (state == AccessSample) begin
      global_sample <= global_word;
      if (class_reg == ClassOccupancy) begin
        class_sample <= 32'(cls.occupancy[class_index])
            | (32'(class_mark_now[class_index]) << MarkShift);
      end else begin
        class_sample <= class_word;
      end
      queue_sample <= queue_word;
    end
  end

  // Read data and response
  assign counter_value = {
    counter_sample_high + CounterHighWidth'(counter_sample_carry), counter_sample_low
  };

  always_comb begin
    read_data = '0;
    if (hit_global) read_data = global_sample;
    if (hit_class) read_data = class_sample;
    if (hit_queue) read_data = queue_sample;
    if (hit_counter) read_data = counter_high ? 32'(holding) : counter_value[31:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding <= '0;
      rdata <= '0;
      error_response <= 1'b0;
    end else if (state == AccessFinish) begin
      if (!access_write && hit_counter && !counter_high) begin
        holding <= counter_value[StatWidth-1:32];
      end
      rdata <= access_write || access_error ? '0 : read_data;
      error_response <= access_error;
    end
  end

  assign prdata  = rdata;
  // Gated by the reset so that no access ends in the first cycle of a reset
  assign pready  = state == AccessDone && rst_n;
  assign pslverr = pready && error_response;

  // PPROT carries nothing for this block
  logic unused_pprot;
  assign unused_pprot = ^pprot;

endmodule
