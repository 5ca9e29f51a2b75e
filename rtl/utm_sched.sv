// Two-level scheduler of the egress. Strict classes go first, the other
// classes share by DWRR, and the queues within a class by DRR. We register the
// eligible classes, the next queue of each class and a ready decision every
// cycle, so a request from dequeue becomes a pop in the cycle it is seen, and
// after each pop outcome or apply we wait for these registers to catch up.
module utm_sched
  import utm_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
          utm_next_if.sched                   next,
          utm_pop_if.sched                    pop,
          utm_qstate_if.user                  qstate,
          utm_class_if.user                   cls,
          utm_cfg_if.sched                    cfg,
    input logic              [PauseWidth-1:0] pause_rx
);

  localparam int unsigned DeficitWidth = QuantumWidth + 2;
  localparam int unsigned DebitWidth = LenWidth + 1;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned ApplyCycles = 3;

  typedef enum logic [1:0] {
    Idle,
    Offer,
    Outcome
  } state_t;

  state_t state;
  logic armed;
  logic [1:0] settle;
  logic [1:0] apply_hold;
  logic go;

  // Refused queues
  logic [NumQueues-1:0] blocked;
  logic [NumQueues-1:0] usable;

  // Queue level
  logic [NumClasses-1:0] queue_ready;
  queue_t queue_pick[NumClasses];
  logic [NumClasses-1:0] backlog;

  // Class level
  logic [NumClasses-1:0] strict;
  logic [NumClasses-1:0] class_allow;
  logic [NumClasses-1:0] unused_class_early;
  logic [NumClasses-1:0] port_allow;
  logic [NumClasses-1:0] eligible;
  logic signed [DeficitWidth-1:0] class_deficit[NumClasses];
  logic [NumClasses-1:0] class_positive;
  logic [NumClasses-1:0] shared;
  logic [NumClasses-1:0] class_credit;
  class_t last_class;
  logic dwrr_found;
  class_t dwrr_class;
  logic strict_found;
  class_t strict_class;

  // Ready decision
  logic ready_valid;
  class_t ready_class;
  queue_t ready_queue;
  logic ready_strict;

  // Decision in flight
  class_t chosen_class;
  queue_t chosen_queue;
  logic [NumQueues-1:0] chosen_queue_select;
  logic [NumClasses-1:0] chosen_class_select;
  logic chosen_strict;
  len_t chosen_length;
  logic [DebitWidth-1:0] chosen_debit;
  logic accepted;

  logic port_ok;
  logic port_ok_early;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      strict[k] = cfg.class_sched[k].strict;
    end
  end

  // Queues still usable
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      usable[q] = qstate.nonempty[q] && !blocked[q];
    end
  end

  utm_sched_queues u_queues (
      .clk          (clk),
      .rst_n        (rst_n),
      .nonempty     (usable),
      .queue_class  (cls.queue_class),
      .quantum      (cfg.queue_quantum),
      .debit_valid  (accepted),
      .debit_select (chosen_queue_select),
      .debit_queue  (chosen_queue),
      .debit_class  (chosen_class),
      .debit_length (chosen_length),
      .class_ready  (queue_ready),
      .class_pick   (queue_pick),
      .class_backlog(backlog)
  );

  // Shapers
  for (genvar k = 0; k < NumClasses; k++) begin : g_shaper
    utm_sched_bucket #(
        .Early(1'b0)
    ) u_bucket (
        .clk        (clk),
        .rst_n      (rst_n),
        .shaped     (cfg.class_sched[k].shaped),
        .rate       (cfg.class_sched[k].rate),
        .burst      (cfg.class_sched[k].burst),
        .overhead   ('0),
        .debit_valid(accepted && chosen_class_select[k]),
        .debit      (chosen_debit),
        .allow      (class_allow[k]),
        .allow_early(unused_class_early[k])
    );
  end

  utm_sched_bucket #(
      .Early(1'b1)
  ) u_port_bucket (
      .clk        (clk),
      .rst_n      (rst_n),
      .shaped     (cfg.port.shaped),
      .rate       (cfg.port.rate),
      .burst      (cfg.port.burst),
      .overhead   (cfg.port.overhead),
      .debit_valid(accepted),
      .debit      (chosen_debit),
      .allow      (port_ok),
      .allow_early(port_ok_early)
  );

  // Eligible classes
  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      port_allow[k] = port_ok || (strict[k] && cfg.class_sched[k].port_early && port_ok_early);
    end
  end

  if (NumClasses < PauseWidth) begin : g_pause_unused
    logic unused_pause;
    assign unused_pause = ^pause_rx[PauseWidth-1:NumClasses];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible <= '0;
    end else begin
      eligible <= backlog & class_allow & port_allow & ~pause_rx[NumClasses-1:0];
    end
  end

  // Class deficits
  logic signed [DeficitWidth-1:0] class_deficit_kept[NumClasses];
  logic signed [DeficitWidth-1:0] class_paid;
  logic [NumClasses-1:0] class_debit;

  always_comb begin
    shared = eligible & ~strict;
    class_credit = (|(shared & class_positive)) ? '0 : shared;
    for (int k = 0; k < NumClasses; k++) begin
      class_deficit_kept[k] = class_deficit[k] +
          (class_credit[k] ? DeficitWidth'(cfg.class_sched[k].quantum) : '0);
      class_debit[k] = accepted && !chosen_strict && chosen_class_select[k];
    end
  end

  // A class with a pop out is positive and gains no credit, as at the queue
  // level, so its debited deficit is formed a cycle ahead and the late outcome
  // only selects it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_paid <= '0;
    end else begin
      class_paid <= class_deficit[chosen_class] - DeficitWidth'(chosen_length);
    end
  end

  // The sign and zero test of a deficit is registered beside it, so the credit
  // decision starts from a flop rather than behind a wide zero detect.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_deficit  <= '{default: '0};
      class_positive <= '0;
    end else begin
      for (int k = 0; k < NumClasses; k++) begin
        class_deficit[k]  <= class_debit[k] ? class_paid : class_deficit_kept[k];
        class_positive[k] <= class_debit[k] ? (class_paid > 0) : (class_deficit_kept[k] > 0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_class <= '0;
    end else if (accepted && !chosen_strict) begin
      last_class <= chosen_class;
    end
  end

  // Class pick
  utm_sched_rr #(
      .Width(NumClasses)
  ) u_class_rr (
      .mask (shared & class_positive),
      .start(last_class),
      .found(dwrr_found),
      .index(dwrr_class)
  );

  always_comb begin
    strict_found = 1'b0;
    strict_class = '0;
    for (int k = 0; k < NumClasses; k++) begin
      if (eligible[k] && strict[k]) begin
        strict_found = 1'b1;
        strict_class = class_t'(k);
      end
    end
  end

  // The ready decision is held from the cycle of the decision until the pop
  // outcome, so pop.queue comes straight from a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_valid  <= 1'b0;
      ready_class  <= '0;
      ready_queue  <= '0;
      ready_strict <= 1'b0;
    end else if ((state == Idle) && !go) begin
      if (strict_found) begin
        ready_valid  <= queue_ready[strict_class];
        ready_class  <= strict_class;
        ready_queue  <= queue_pick[strict_class];
        ready_strict <= 1'b1;
      end else begin
        ready_valid  <= dwrr_found && queue_ready[dwrr_class];
        ready_class  <= dwrr_class;
        ready_queue  <= queue_pick[dwrr_class];
        ready_strict <= 1'b0;
      end
    end
  end

  // Decision. The ready pick lags the queue state by two cycles, so an
  // eviction can empty the picked queue under it. Its pop is then refused
  // like any pop of a packet that an eviction took first, and we decide again.
  assign go = (state == Idle) && next.req && armed && (settle == '0) && (apply_hold == '0) &&
      !cfg.egr_pending && ready_valid;

  assign pop.valid = go || (state == Offer);
  assign pop.queue = ready_queue;
  assign accepted = pop.done && pop.accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
    end else begin
      unique case (state)
        Idle: begin
          if (go) state <= pop.ready ? Outcome : Offer;
        end
        Offer: begin
          if (pop.ready) state <= Outcome;
        end
        default: begin
          if (pop.done) state <= Idle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_class <= '0;
      chosen_queue <= '0;
      chosen_queue_select <= NumQueues'(1);
      chosen_class_select <= NumClasses'(1);
      chosen_strict <= 1'b0;
      chosen_length <= '0;
      chosen_debit <= '0;
    end else begin
      if (go) begin
        chosen_class  <= ready_class;
        chosen_queue  <= ready_queue;
        chosen_strict <= ready_strict;
        for (int q = 0; q < NumQueues; q++) begin
          chosen_queue_select[q] <= ready_queue == queue_t'(q);
        end
        for (int k = 0; k < NumClasses; k++) begin
          chosen_class_select[k] <= ready_class == class_t'(k);
        end
      end
      if (pop.valid && pop.ready) begin
        chosen_length <= qstate.head_length[pop.queue];
        chosen_debit <= DebitWidth'(qstate.head_length[pop.queue]) + DebitWidth'(cfg.port.overhead);
      end
    end
  end

  // One decision per request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end else if (pop.valid && pop.ready) begin
      armed <= 1'b0;
    end else if (!next.req || (pop.done && !pop.accepted)) begin
      armed <= 1'b1;
    end
  end

  // The ready decision is two registers behind the deficits, so we hold the
  // next pop for two cycles after an outcome to avoid taking a stale pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (pop.done) begin
      settle <= 2'(SettleCycles);
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  // A refused queue counts as empty until a pop is accepted, or until no class
  // is eligible without the refused queues. Every refused queue keeps its own
  // mark, because two queues refused in turn must not unmark each other and
  // keep the port idle for a whole pushout storm.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked <= '0;
    end else if (pop.done && !pop.accepted) begin
      blocked <= blocked | chosen_queue_select;
    end else if (accepted ||
                 ((state == Idle) && next.req && armed && (settle == '0) && (eligible == '0))) begin
      blocked <= '0;
    end
  end

  // Configuration apply
  assign cfg.egr_apply = (state == Idle) && cfg.egr_pending && (apply_hold == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_hold <= '0;
    end else if (cfg.egr_apply) begin
      apply_hold <= 2'(ApplyCycles);
    end else if (apply_hold != '0) begin
      apply_hold <= apply_hold - 1'b1;
    end
  end

endmodule
