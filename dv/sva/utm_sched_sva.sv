// Protocol and deficit checks of the scheduler
module utm_sched_sva
  import utm_pkg::*;
#(
    localparam int unsigned DeficitWidth = QuantumWidth + 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                req,
    input logic                                pop_valid,
    input logic                                pop_ready,
    input queue_t                              pop_queue,
    input logic                                pop_done,
    input logic                                pop_accepted,
    input logic                                egr_pending,
    input logic                                unlink_done,
    input queue_t                              unlink_queue,
    input logic                                egr_apply,
    input len_t                                head_length   [ NumQueues],
    input class_t                              queue_class   [ NumQueues],
    input class_sched_cfg_t                    class_sched   [NumClasses],
    input logic             [QuantumWidth-1:0] queue_quantum [ NumQueues],
    input logic             [   NumQueues-1:0] usable,
    input logic             [  NumClasses-1:0] eligible,
    input class_t                              chosen_class,
    input logic                                chosen_strict,
    input logic signed      [DeficitWidth-1:0] queue_stored  [ NumQueues],
    input logic             [   NumQueues-1:0] queue_owing,
    input logic             [QuantumWidth-1:0] owed_quantum  [ NumQueues],
    input logic             [   NumQueues-1:0] queue_positive,
    input logic signed      [DeficitWidth-1:0] class_deficit [NumClasses]
);

  localparam int unsigned DecisionCycles = 8;
  localparam int unsigned RefusalCycles = 5;

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  // A credit reaches the stored deficit one cycle late
  deficit_t queue_deficit[NumQueues];

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_deficit[q] = queue_stored[q] + (queue_owing[q] ? deficit_t'(owed_quantum[q]) : '0);
    end
  end

  logic started;
  logic offered;
  logic outstanding;
  queue_t taken_queue;
  len_t taken_length;
  deficit_t queue_expected[NumQueues];
  deficit_t class_expected[NumClasses];

  // Handshake state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b0;
      offered     <= 1'b0;
      outstanding <= 1'b0;
    end else begin
      started <= 1'b1;
      offered <= pop_valid && !pop_ready;
      if (pop_valid && pop_ready) outstanding <= 1'b1;
      else if (pop_done) outstanding <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid && pop_ready) begin
      taken_queue  <= pop_queue;
      taken_length <= head_length[pop_queue];
    end
  end

  // Deficits after this cycle, from the rules
  always_ff @(posedge clk) begin
    logic [NumClasses-1:0] queue_positive;
    logic class_positive;
    queue_positive = '0;
    class_positive = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      if (usable[q] && (queue_deficit[q] > 0)) queue_positive[queue_class[q]] = 1'b1;
    end
    for (int k = 0; k < NumClasses; k++) begin
      if (eligible[k] && !class_sched[k].strict && (class_deficit[k] > 0)) class_positive = 1'b1;
    end
    for (int q = 0; q < NumQueues; q++) begin
      queue_expected[q] <= queue_deficit[q] +
          ((usable[q] && !queue_positive[queue_class[q]]) ? deficit_t'(queue_quantum[q]) : '0) -
          ((pop_done && pop_accepted && (taken_queue == queue_t'(q))) ?
           deficit_t'(taken_length) : '0);
    end
    for (int k = 0; k < NumClasses; k++) begin
      class_expected[k] <= class_deficit[k] +
          ((eligible[k] && !class_sched[k].strict && !class_positive) ?
           deficit_t'(class_sched[k].quantum) : '0) -
          ((pop_done && pop_accepted && !chosen_strict && (chosen_class == class_t'(k))) ?
           deficit_t'(taken_length) : '0);
    end
  end

  // Every queue in one check, which costs the simulator far less than a check
  // of each queue
  logic [ NumQueues-1:0] deficit_wrong;
  logic [ NumQueues-1:0] positive_wrong;
  logic [NumClasses-1:0] class_deficit_wrong;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      deficit_wrong[q]  = queue_deficit[q] != queue_expected[q];
      positive_wrong[q] = queue_positive[q] != (queue_deficit[q] > 0);
    end
    for (int k = 0; k < NumClasses; k++) begin
      class_deficit_wrong[k] = class_deficit[k] != class_expected[k];
    end
  end

  a_queue_deficit :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> deficit_wrong == '0)
  else $error("deficits of queues %h differ from the rules", deficit_wrong);

  a_queue_positive :
  assert property (@(posedge clk) disable iff (!rst_n) positive_wrong == '0)
  else $error("positive flags of queues %h disagree with their deficits", positive_wrong);

  a_class_deficit :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> class_deficit_wrong == '0)
  else $error("deficits of classes %h differ from the rules", class_deficit_wrong);

  // Decision window
  class_t last_shared;
  logic strict_any;
  logic pick_valid;
  class_t pick_class;
  logic class_waits;
  logic queues_wait;
  logic credit_cycle;
  int unsigned waited;
  int unsigned allowance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_shared <= '0;
    end else if (pop_done && pop_accepted && !chosen_strict) begin
      last_shared <= chosen_class;
    end
  end

  // The class the rules would choose now, and whether it waits on credit
  always_comb begin
    logic [NumClasses-1:0] shared_eligible;
    logic [NumClasses-1:0] shared_positive;
    logic [NumClasses-1:0] queue_backlog;
    logic [NumClasses-1:0] queue_ready;
    strict_any = 1'b0;
    pick_valid = 1'b0;
    pick_class = '0;
    shared_eligible = '0;
    shared_positive = '0;
    queue_backlog = '0;
    queue_ready = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (usable[q]) queue_backlog[queue_class[q]] = 1'b1;
      if (usable[q] && (queue_deficit[q] > 0)) queue_ready[queue_class[q]] = 1'b1;
    end
    for (int k = 0; k < NumClasses; k++) begin
      if (eligible[k] && class_sched[k].strict) begin
        strict_any = 1'b1;
        pick_valid = 1'b1;
        pick_class = class_t'(k);
      end
      shared_eligible[k] = eligible[k] && !class_sched[k].strict;
      shared_positive[k] = shared_eligible[k] && (class_deficit[k] > 0);
    end
    if (!strict_any) begin
      for (int i = NumClasses - 1; i >= 0; i--) begin
        int unsigned k;
        k = (int'(last_shared) + i) % NumClasses;
        if (shared_positive[k]) begin
          pick_valid = 1'b1;
          pick_class = class_t'(k);
        end
      end
    end
    class_waits = !strict_any && (|shared_eligible) && !(|shared_positive);
    queues_wait = pick_valid && queue_backlog[pick_class] && !queue_ready[pick_class];
  end

  assign credit_cycle = class_waits || queues_wait;

  // Cycles since the request, and what the timing relations allow. The cycles
  // in which the queue manager holds an offered pop or its outcome are not
  // counted, because the queue manager bounds those and not the scheduler.
  always_ff @(posedge clk) begin
    if (!rst_n || !req) begin
      waited    <= 0;
      allowance <= DecisionCycles;
    end else begin
      if ((|eligible) && !outstanding && !(pop_valid && !pop_ready)) waited <= waited + 1;
      if (credit_cycle) allowance <= allowance + 1;
      if (pop_done && !pop_accepted) allowance <= allowance + RefusalCycles + int'(credit_cycle);
    end
  end

  a_decision_window :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && pop_ready |-> waited <= allowance);

  // Pop handshake
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_queue
  ));

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !pop_valid);

  a_done_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_done |-> outstanding);

  a_pop_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> req);

  // A new decision takes a non-empty queue with a positive deficit, or a queue
  // that an eviction strobed in this cycle or the one before may have emptied
  // under the pick
  logic   evicted_before;
  queue_t evicted_queue_before;
  logic   pick_evicted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evicted_before <= 1'b0;
    end else begin
      evicted_before <= unlink_done;
    end
    evicted_queue_before <= unlink_queue;
  end

  assign pick_evicted = (unlink_done && (unlink_queue == pop_queue)) ||
      (evicted_before && (evicted_queue_before == pop_queue));

  a_pop_positive :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !offered |->
      (usable[pop_queue] || pick_evicted) && (queue_deficit[pop_queue] > 0));

  // The debits are formed ahead of the outcome from the debit of the packet,
  // which changes when a pop is taken, and from the configuration, which
  // changes in the cycle after an apply.
  a_outcome_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && pop_ready |=> !pop_done);

  a_apply_before_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) egr_apply |=> !pop_done ##1 !pop_done);

  // Configuration apply
  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n) egr_apply |-> egr_pending && !pop_valid);

  a_apply_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) egr_apply |=> !pop_valid);

endmodule

bind utm_sched utm_sched_sva u_sched_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .req           (next.req),
    .pop_valid     (pop.valid),
    .pop_ready     (pop.ready),
    .pop_queue     (pop.queue),
    .pop_done      (pop.done),
    .pop_accepted  (pop.accepted),
    .egr_pending   (cfg.egr_pending),
    .unlink_done   (qstate.unlink_done),
    .unlink_queue  (qstate.unlink_queue),
    .egr_apply     (cfg.egr_apply),
    .head_length   (qstate.head_length),
    .queue_class   (cls.queue_class),
    .class_sched   (cfg.class_sched),
    .queue_quantum (cfg.queue_quantum),
    .usable        (usable),
    .eligible      (eligible),
    .chosen_class  (chosen_class),
    .chosen_strict (chosen_strict),
    .queue_stored  (u_queues.stored),
    .queue_owing   (u_queues.owing),
    .owed_quantum  (u_queues.owed_quantum),
    .queue_positive(u_queues.positive),
    .class_deficit (class_deficit)
);
