// Shadow and active configuration with the COMMIT handshakes. Admission reads
// the ingress shadow directly, checks it against the cells in use and reports
// a refusal or the end of its walk. We hold the active egress copy and load it
// when the scheduler asks, once admission has walked the map.
module utm_regs_config
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    utm_cfg_if.regs cfg,

    // Addressed register of the current access
    input class_t       class_index,
    input logic   [2:0] class_reg,
    input queue_t       queue_index,

    // Writes, qualified by the register block
    input logic        write_class,
    input logic        write_queue,
    input logic        write_port_ctrl,
    input logic        write_port_rate,
    input logic        write_port_burst,
    input logic [31:0] write_data,
    input logic [31:0] write_mask,
    input logic        commit,

    // Readback of the shadow
    output logic [31:0] class_word,
    output logic [31:0] queue_word,
    output logic [31:0] port_ctrl_word,
    output logic [31:0] port_rate_word,
    output logic [31:0] port_burst_word,

    output logic       commit_refused,
    output logic [2:0] status
);

  // Class register offsets, as word index
  localparam logic [2:0] ClassMode = 3'd0;
  localparam logic [2:0] ClassReserve = 3'd1;
  localparam logic [2:0] ClassHeadroom = 3'd2;
  localparam logic [2:0] ClassXoff = 3'd3;
  localparam logic [2:0] ClassQuantum = 3'd4;
  localparam logic [2:0] ClassRate = 3'd5;
  localparam logic [2:0] ClassBurst = 3'd6;

  localparam int unsigned XonShift = 16;
  localparam int unsigned QueueQuantumShift = 16;


  // COMMIT check widths
  localparam int unsigned LowClasses = NumClasses / 2;
  localparam int unsigned NeedWidth = CountWidth + 1;
  localparam int unsigned SumWidth = CountWidth + ClassWidth + 1;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  class_pool_cfg_t                     shadow_pool       [NumClasses];
  class_sched_cfg_t                    shadow_sched      [NumClasses];
  port_sched_cfg_t                     shadow_port;
  class_t                              shadow_map        [ NumQueues];
  logic             [QuantumWidth-1:0] shadow_quantum    [ NumQueues];

  logic             [            31:0] class_words       [NumClasses] [8];
  logic             [            31:0] queue_words       [ NumQueues];

  // Reserved bits of a merged write word are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [            31:0] port_ctrl_merged;
  logic             [            31:0] port_rate_merged;
  logic             [            31:0] port_burst_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                ing_pending;
  logic                                egr_pending;
  logic                                egr_load;

  logic             [   NeedWidth-1:0] class_need        [NumClasses];
  logic             [    SumWidth-1:0] need_low_next;
  logic             [    SumWidth-1:0] need_high_next;
  logic             [    SumWidth-1:0] need_low;
  logic             [    SumWidth-1:0] need_high;
  logic             [    SumWidth-1:0] need_total;
  logic                                over;
  logic                                commit_accept;

  // Shadow readback words
  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      class_words[k][ClassMode] = {
        20'b0,
        shadow_pool[k].alpha,
        2'b0,
        shadow_pool[k].pushout,
        shadow_pool[k].lossless,
        1'b0,
        shadow_sched[k].port_early,
        shadow_sched[k].shaped,
        shadow_sched[k].strict
      };
      class_words[k][ClassReserve] = 32'(shadow_pool[k].reserve);
      class_words[k][ClassHeadroom] = 32'(shadow_pool[k].headroom);
      class_words[k][ClassXoff] = 32'(shadow_pool[k].xoff) | (32'(shadow_pool[k].xon) << XonShift);
      class_words[k][ClassQuantum] = 32'(shadow_sched[k].quantum);
      class_words[k][ClassRate] = 32'(shadow_sched[k].rate);
      class_words[k][ClassBurst] = 32'(shadow_sched[k].burst);
      class_words[k][7] = '0;
    end
    for (int q = 0; q < NumQueues; q++) begin
      queue_words[q] = 32'(shadow_map[q]) | (32'(shadow_quantum[q]) << QueueQuantumShift);
    end
  end

  assign class_word = class_words[class_index][class_reg];
  assign queue_word = queue_words[queue_index];
  assign port_ctrl_word = {
    11'b0, shadow_port.lookahead, shadow_port.overhead, 7'b0, shadow_port.shaped
  };
  assign port_rate_word = 32'(shadow_port.rate);
  assign port_burst_word = 32'(shadow_port.burst);

  // Class shadow
  for (genvar k = 0; k < NumClasses; k++) begin : g_class
    // Reserved bits of the merged word are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign word = merge(class_words[k][class_reg], write_data, write_mask);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_pool[k]  <= reset_pool(k);
        shadow_sched[k] <= reset_class_sched(k);
      end else if (write_class && class_index == class_t'(k)) begin
        case (class_reg)
          ClassMode: begin
            shadow_sched[k].strict <= word[0];
            shadow_sched[k].shaped <= word[1];
            shadow_sched[k].port_early <= word[2];
            shadow_pool[k].lossless <= word[4];
            shadow_pool[k].pushout <= word[5];
            shadow_pool[k].alpha <= word[8+:AlphaWidth];
          end
          ClassReserve: shadow_pool[k].reserve <= word[CountWidth-1:0];
          ClassHeadroom: shadow_pool[k].headroom <= word[CountWidth-1:0];
          ClassXoff: begin
            shadow_pool[k].xoff <= word[CountWidth-1:0];
            shadow_pool[k].xon  <= word[XonShift+:CountWidth];
          end
          ClassQuantum: shadow_sched[k].quantum <= word[QuantumWidth-1:0];
          ClassRate: shadow_sched[k].rate <= word[RateWidth-1:0];
          ClassBurst: shadow_sched[k].burst <= word[BurstWidth-1:0];
          default: ;
        endcase
      end
    end
  end

  // Queue shadow
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    // Reserved bits of the merged word are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign word = merge(queue_words[q], write_data, write_mask);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_map[q]     <= reset_queue_class(q);
        shadow_quantum[q] <= QuantumWidth'(ResetQuantum);
      end else if (write_queue && queue_index == queue_t'(q)) begin
        shadow_map[q]     <= word[ClassWidth-1:0];
        shadow_quantum[q] <= word[QueueQuantumShift+:QuantumWidth];
      end
    end
  end

  // Port shadow
  assign port_ctrl_merged  = merge(port_ctrl_word, write_data, write_mask);
  assign port_rate_merged  = merge(port_rate_word, write_data, write_mask);
  assign port_burst_merged = merge(port_burst_word, write_data, write_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_port <= reset_port_sched();
    end else begin
      if (write_port_ctrl) begin
        shadow_port.shaped <= port_ctrl_merged[0];
        shadow_port.overhead <= port_ctrl_merged[8+:OverheadWidth];
        shadow_port.lookahead <= port_ctrl_merged[16+:LookaheadWidth];
      end
      if (write_port_rate) begin
        shadow_port.rate <= port_rate_merged[RateWidth-1:0];
      end
      if (write_port_burst) begin
        shadow_port.burst <= port_burst_merged[BurstWidth-1:0];
      end
    end
  end

  // Buffer need of the shadow
  always_comb begin
    need_low_next  = '0;
    need_high_next = '0;
    for (int k = 0; k < NumClasses; k++) begin
      if (k < LowClasses) begin
        need_low_next = need_low_next + SumWidth'(class_need[k]);
      end else begin
        need_high_next = need_high_next + SumWidth'(class_need[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumClasses; k++) begin
        class_need[k] <= '0;
      end
      need_low  <= '0;
      need_high <= '0;
    end else begin
      for (int k = 0; k < NumClasses; k++) begin
        class_need[k] <= NeedWidth'(shadow_pool[k].reserve)
            + (shadow_pool[k].lossless ? NeedWidth'(shadow_pool[k].headroom) : '0);
      end
      need_low  <= need_low_next;
      need_high <= need_high_next;
    end
  end

  // A COMMIT is refused when the reserves and lossless headrooms of the shadow
  // overfill the buffer. The check sees a shadow write three cycles after its
  // write edge, and the register block decides the next COMMIT four cycles
  // after that edge at the earliest. Adding a stage here would let a COMMIT
  // miss the write before it. Admission may still refuse a COMMIT that passes
  // here, and that refusal sets the same error.
  assign need_total = need_low + need_high;
  assign over = need_total > SumWidth'(NumCells);
  assign commit_accept = commit && !over;
  assign commit_refused = (commit && over) || cfg.ing_refused;

  // Pending flags. The egress side waits until admission has walked the map,
  // so a COMMIT that admission refuses applies nothing on either side, and the
  // scheduler's apply never holds pops while the walk reads the first queues.
  assign egr_load = cfg.egr_apply && egr_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ing_pending <= 1'b0;
      egr_pending <= 1'b0;
    end else begin
      ing_pending <= commit_accept || (ing_pending && !cfg.ing_applied && !cfg.ing_refused);
      egr_pending <= cfg.ing_applied || (egr_pending && !cfg.egr_apply);
    end
  end

  assign status = {egr_pending, ing_pending, ing_pending || egr_pending};

  // Active egress copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumClasses; k++) begin
        cfg.class_sched[k] <= reset_class_sched(k);
      end
      for (int q = 0; q < NumQueues; q++) begin
        cfg.queue_quantum[q] <= QuantumWidth'(ResetQuantum);
      end
      cfg.port <= reset_port_sched();
    end else if (egr_load) begin
      cfg.class_sched   <= shadow_sched;
      cfg.queue_quantum <= shadow_quantum;
      cfg.port          <= shadow_port;
    end
  end

  // Ingress shadow to admission
  assign cfg.shadow_pool = shadow_pool;
  assign cfg.shadow_map  = shadow_map;
  assign cfg.ing_pending = ing_pending;
  assign cfg.egr_pending = egr_pending;

endmodule
