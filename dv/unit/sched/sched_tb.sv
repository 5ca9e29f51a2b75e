// Unit testbench of the scheduler against a behavioural queue manager and dequeue
module sched_tb;
  import utm_pkg::*;
  import sched_model_pkg::*;

  localparam int unsigned QueuesPerClass = NumQueues / NumClasses;
  localparam int unsigned WatchdogCycles = 50000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned DecisionLimit = 8;
  localparam longint OneHundredMegabit = 1820;

  typedef enum int {
    Instant,
    Paced
  } drain_t;

  logic clk;
  logic rst_n;

  utm_next_if next ();
  utm_pop_if pop ();
  utm_qstate_if qstate ();
  utm_class_if cls ();
  utm_cfg_if cfg ();
  logic [PauseWidth-1:0] pause_rx;

  utm_sched dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .next    (next.sched),
      .pop     (pop.sched),
      .qstate  (qstate.user),
      .cls     (cls.user),
      .cfg     (cfg.sched),
      .pause_rx(pause_rx)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Test state
  string test_name;
  int errors;
  longint cycle;
  longint last_handshake;

  // Queue manager model
  int lengths[NumQueues][$];
  bit backlogged[NumQueues];
  int min_length[NumQueues];
  int max_length[NumQueues];
  int ready_percent;
  int refuse_percent;
  bit offer_pending;
  int outcome_delay;
  bit outcome_accepted;
  int outcome_queue;
  int outcome_length;
  int outcome_class;
  bit outcome_strict;

  // Queues whose pops are always refused, and the watched queue of the
  // refusal rule
  bit refuse_always[NumQueues];
  int watch_queue;
  int watch_refuse_percent;
  longint watch_waited;
  longint watch_refused;
  longint watch_waits;
  longint watch_refusals;
  longint watch_worst;
  longint watch_worst_bound;
  longint watch_over_first;

  // Configuration as the registers hold it
  class_sched_cfg_t active_class[NumClasses];
  logic [QuantumWidth-1:0] active_quantum[NumQueues];
  port_sched_cfg_t active_port;
  class_sched_cfg_t shadow_class[NumClasses];
  logic [QuantumWidth-1:0] shadow_quantum[NumQueues];
  port_sched_cfg_t shadow_port;
  bit pending;
  int queue_map[NumQueues];
  longint apply_count;
  longint pending_since;

  // Dequeue model
  drain_t drain_mode;
  int tready_percent;
  longint unsent;
  bit request;
  longint request_cycle;
  int latency_max;
  longint latency_sum;
  longint latency_count;

  // Reference model and checks
  sched_model model;
  bit eligible_before[NumClasses];
  bit exact;
  bit check_buckets;
  bucket_model class_bucket[NumClasses];
  bucket_model port_bucket;
  class_sched_cfg_t used_class[2][NumClasses];
  port_sched_cfg_t used_port[2];
  int predicted;
  int predicted_class;
  longint pops;
  longint refusals;
  longint class_bytes[NumClasses];
  longint queue_bytes[NumQueues];
  longint class_pops[NumClasses];
  logic [PauseWidth-1:0] pause_history[3];
  int pause_percent;
  longint paused_strict_pops;
  longint paused_other_pops;
  longint early_pops;

  // Pins change just after the edge, as if driven by flops
  bit pins_stale;

  task automatic publish();
    cfg.egr_pending <= pending;
    next.req <= request;
    qstate.unlink_done <= 1'b0;
    qstate.unlink_queue <= '0;
    if (!pins_stale) return;
    pins_stale = 0;
    for (int q = 0; q < NumQueues; q++) begin
      cls.queue_class[q] <= class_t'(queue_map[q]);
    end
    for (int k = 0; k < NumClasses; k++) cfg.class_sched[k] <= active_class[k];
    for (int q = 0; q < NumQueues; q++) cfg.queue_quantum[q] <= active_quantum[q];
    cfg.port <= active_port;
    for (int q = 0; q < NumQueues; q++) begin
      qstate.nonempty[q] <= (lengths[q].size() != 0);
      qstate.head_length[q] <= (lengths[q].size() != 0) ? len_t'(lengths[q][0]) : '0;
    end
  endtask

  function automatic int random_length(int q);
    return $urandom_range(max_length[q], min_length[q]);
  endfunction

  // A planted fault can fail a check in every cycle, so the run ends at the
  // error limit with the report of the test under way.
  task automatic fail(string message);
    errors++;
    $error("%s: cycle %0d: %s", test_name, cycle, message);
    if (errors >= ErrorLimit) begin
      report();
      $display("TEST FAILED: %0d errors, the limit, in test %s", errors, test_name);
      $fatal(1, "scheduler unit test stopped at the error limit");
    end
  endtask

  // Configuration helpers
  task automatic default_config();
    for (int k = 0; k < NumClasses; k++) begin
      active_class[k] = '{
          strict: 1'b0,
          shaped: 1'b0,
          port_early: 1'b0,
          quantum: 16'd2048,
          rate: 21'h100000,
          burst: 20'd16384
      };
    end
    for (int q = 0; q < NumQueues; q++) begin
      active_quantum[q] = 16'd2048;
      queue_map[q] = q / QueuesPerClass;
    end
    active_port = '{
        shaped: 1'b0,
        rate: 21'h100000,
        burst: 20'd0,
        overhead: 8'd20,
        lookahead: 5'd4
    };
    shadow_class = active_class;
    shadow_quantum = active_quantum;
    shadow_port = active_port;
  endtask

  task automatic fill(int q, int count, bit endless, int low, int high);
    min_length[q] = low;
    max_length[q] = high;
    backlogged[q] = endless;
    lengths[q].delete();
    for (int i = 0; i < count; i++) lengths[q].push_back(random_length(q));
  endtask

  // Fresh start of one test
  task automatic start(string name);
    test_name = name;
    rst_n <= 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      lengths[q].delete();
      backlogged[q] = 0;
      min_length[q] = MinLenBytes;
      max_length[q] = MinLenBytes;
    end
    default_config();
    ready_percent = 100;
    refuse_percent = 0;
    refuse_always = '{default: 0};
    watch_queue = -1;
    watch_refuse_percent = 0;
    watch_waited = 0;
    watch_refused = 0;
    watch_waits = 0;
    watch_refusals = 0;
    watch_worst = 0;
    watch_worst_bound = 0;
    watch_over_first = 0;
    tready_percent = 100;
    drain_mode = Instant;
    pause_percent = 0;
    pause_rx <= '0;
    pending = 0;
    exact = 1;
    check_buckets = 1;
    model = new();
    eligible_before = '{default: 0};
    port_bucket = new();
    for (int k = 0; k < NumClasses; k++) class_bucket[k] = new();
    used_class = '{default: '0};
    used_port = '{default: '0};
    pops = 0;
    refusals = 0;
    apply_count = 0;
    class_bytes = '{default: 0};
    queue_bytes = '{default: 0};
    class_pops = '{default: 0};
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    paused_strict_pops = 0;
    paused_other_pops = 0;
    early_pops = 0;
    offer_pending = 0;
    outcome_delay = 0;
    unsent = 0;
    request = 0;
    pop.ready <= 1'b0;
    pop.done <= 1'b0;
    pop.accepted <= 1'b0;
    pause_history = '{default: '0};
  endtask

  // Leave reset with the test's configuration on the pins
  task automatic begin_run();
    pins_stale = 1;
    used_class[0] = active_class;
    used_port[0] = active_port;
    publish();
    repeat (4) next_edge();
    rst_n <= 1'b1;
    cycle = 0;
    last_handshake = 0;
  endtask

  // Model view of the pins at this edge
  bit view_nonempty[NumQueues];
  bit view_usable[NumQueues];
  bit view_open[NumClasses];
  bit view_eligible[NumClasses];
  bit view_strict[NumClasses];
  bit view_shared[NumClasses];
  int view_class[NumQueues];
  longint view_queue_quantum[NumQueues];
  longint view_class_quantum[NumClasses];

  task automatic model_view();
    for (int q = 0; q < NumQueues; q++) begin
      view_nonempty[q] = lengths[q].size() != 0;
      view_class[q] = queue_map[q];
      view_queue_quantum[q] = active_quantum[q];
    end
    for (int k = 0; k < NumClasses; k++) begin
      view_open[k] = !pause_rx[k];
      view_strict[k] = active_class[k].strict;
      view_class_quantum[k] = active_class[k].quantum;
    end
    model.usable_queues(view_nonempty, view_usable);
    model.eligible_classes(view_usable, view_class, view_open, view_eligible);
  endtask

  // Deficits of the design against the model
  task automatic compare_deficits();
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_deficit(q) != model.queue_deficit[q]) begin
        fail($sformatf(
             "queue %0d deficit %0d, model %0d", q, queue_deficit(q), model.queue_deficit[q]));
        exact = 0;
      end
    end
    for (int k = 0; k < NumClasses; k++) begin
      if (longint'(dut.class_deficit[k]) != model.class_deficit[k]) begin
        fail($sformatf(
             "class %0d deficit %0d, model %0d", k, dut.class_deficit[k], model.class_deficit[k]));
        exact = 0;
      end
    end
  endtask

  // One clock of the environment, sampled at the rising edge
  task automatic step();
    bit handshake;
    bit accepted_now;
    bit drain;
    longint debit_bytes;
    int debit_class;

    next_edge();
    cycle++;
    handshake = pop.valid && pop.ready;
    accepted_now = pop.done && pop.accepted;
    if (exact) begin
      model_view();
      compare_deficits();
    end

    // Buckets: the design's value must equal the model's after the previous edge
    if (check_buckets) begin
      for (int k = 0; k < NumClasses; k++) begin
        longint observed;
        observed = bucket_value(k);
        if (observed != class_bucket[k].level) begin
          fail($sformatf("class %0d bucket %0d, model %0d", k, observed, class_bucket[k].level));
          check_buckets = 0;
        end
      end
      if (port_value() != port_bucket.level) begin
        fail($sformatf("port bucket %0d, model %0d", port_value(), port_bucket.level));
        check_buckets = 0;
      end
    end
    debit_bytes = accepted_now ? outcome_length + active_port.overhead : 0;
    debit_class = accepted_now ? outcome_class : -1;
    // The shapers use the configuration that the pins held at the edge before
    for (int k = 0; k < NumClasses; k++) begin
      class_bucket[k].tick(used_class[1][k].shaped, used_class[1][k].rate, used_class[1][k].burst,
                           debit_class == k, debit_bytes);
    end
    port_bucket.tick(used_port[1].shaped, used_port[1].rate, used_port[1].burst, accepted_now,
                     debit_bytes);
    used_class[1] = used_class[0];
    used_port[1]  = used_port[0];
    used_class[0] = active_class;
    used_port[0]  = active_port;

    // New decision
    if (pop.valid && !offer_pending) begin
      int k;
      int q;
      q = pop.queue;
      k = queue_map[q];
      if (request) begin
        int latency;
        latency = int'(cycle - request_cycle);
        if (latency > latency_max) latency_max = latency;
        latency_sum += latency;
        latency_count++;
      end else begin
        fail("pop without a request");
      end
      if (lengths[q].size() == 0 && refuse_percent == 0)
        fail($sformatf("pop of empty queue %0d", q));
      if (pause_history[0][k] && pause_history[1][k] && pause_history[2][k] && pause_rx[k]) begin
        fail($sformatf("class %0d chosen while paused", k));
      end
      if (active_class[k].shaped && !class_bucket[k].at_least(0)) begin
        fail($sformatf("class %0d chosen with its bucket below zero", k));
      end
      if (active_port.shaped) begin
        longint floor;
        floor = (active_class[k].strict && active_class[k].port_early) ? -active_port.overhead : 0;
        if (!port_bucket.at_least(floor))
          fail($sformatf("class %0d chosen past the port bucket", k));
        if (!port_bucket.at_least(0)) early_pops++;
      end
      if (exact) begin
        if (!(view_eligible.or())) begin
          model.unblock();
          model_view();
        end
        predicted =
            model.decide(view_usable, view_class, view_eligible, view_strict, predicted_class);
        if (predicted != q) begin
          fail($sformatf(
               "popped queue %0d (class %0d), model expects %0d (class %0d)",
               q,
               k,
               predicted,
               predicted_class
               ));
          exact = 0;
        end
      end
      offer_pending = 1;
    end

    // Queue manager: one pop at a time, outcome two cycles after it is taken
    pop.done <= 1'b0;
    pop.accepted <= 1'b0;
    if (outcome_delay > 0) begin
      outcome_delay--;
      if (outcome_delay == 0) begin
        pop.done <= 1'b1;
        pop.accepted <= outcome_accepted;
      end
    end
    if (handshake) begin
      int q;
      q = pop.queue;
      last_handshake = cycle;
      offer_pending = 0;
      outcome_queue = q;
      outcome_class = queue_map[q];
      outcome_strict = active_class[queue_map[q]].strict;
      outcome_delay = 2;
      outcome_accepted = (lengths[q].size() != 0) && ($urandom_range(99) >= refuse_percent) &&
          !((q == watch_queue) && ($urandom_range(99) < watch_refuse_percent)) && !refuse_always[q];
      if (outcome_accepted) begin
        pins_stale = 1;
        outcome_length = lengths[q].pop_front();
        if (backlogged[q]) lengths[q].push_back(random_length(q));
      end
    end
    pop.ready <= ($urandom_range(99) < ready_percent);

    // Background credit sees the deficits before this edge's debit. The
    // design registers the class eligibility, so the class level uses the
    // eligibility of the edge before.
    if (exact) begin
      for (int k = 0; k < NumClasses; k++) view_shared[k] = eligible_before[k] && !view_strict[k];
      model.credit(view_usable, view_class, view_queue_quantum, view_shared, view_class_quantum);
      eligible_before = view_eligible;
    end

    // Outcome seen by the model and by dequeue
    if (accepted_now) begin
      pops++;
      class_bytes[outcome_class] += outcome_length;
      queue_bytes[outcome_queue] += outcome_length;
      class_pops[outcome_class]++;
      if (pause_rx[NumClasses-1] && active_class[NumClasses-1].strict) begin
        if (outcome_class == NumClasses - 1) paused_strict_pops++;
        else paused_other_pops++;
      end
      model.accepted(outcome_class, outcome_queue, outcome_strict, outcome_length);
      watch_decision(outcome_queue, outcome_class);
      if (drain_mode == Paced) unsent += (outcome_length + BeatBytes - 1) / BeatBytes;
    end else if (pop.done) begin
      refusals++;
      model.refused(outcome_queue);
      if (outcome_queue == watch_queue) watch_refused++;
      check_refusal(outcome_queue, outcome_class);
    end

    // Dequeue: ask when the beats left after this cycle are within the lookahead
    drain = (unsent > 0) && ($urandom_range(99) < tready_percent);
    if (drain) unsent--;
    if (accepted_now) begin
      request = 0;
    end else if (!request && unsent <= active_port.lookahead) begin
      request = 1;
      request_cycle = cycle + 1;
    end

    // Registers: the active copy loads in the cycle after the apply strobe
    if (cfg.egr_apply) begin
      if (!pending) fail("apply without a pending commit");
      if (pop.valid) fail("apply during a decision");
      active_class = shadow_class;
      active_quantum = shadow_quantum;
      active_port = shadow_port;
      pending = 0;
      apply_count++;
      pins_stale = 1;
    end
    if (pending && cycle - pending_since > 16) fail("commit not applied");

    // Pause
    pause_history[2] = pause_history[1];
    pause_history[1] = pause_history[0];
    pause_history[0] = pause_rx;
    if (pause_percent > 0 && $urandom_range(199) == 0) begin
      logic [PauseWidth-1:0] value;
      for (int k = 0; k < PauseWidth; k++) value[k] = ($urandom_range(99) < pause_percent);
      pause_rx <= value;
    end

    publish();

    if (cycle - last_handshake > WatchdogCycles) begin
      fail("watchdog: no pop for too long");
      $fatal(1, "TEST FAILED");
    end
  endtask

  // Design state read for the checks only
  longint design_level[NumClasses];

  for (genvar k = 0; k < NumClasses; k++) begin : g_peek
    assign design_level[k] = ((longint'(dut.g_shaper[k].u_bucket.level) -
                               longint'(dut.g_shaper[k].u_bucket.owed)) <<< RateFracBits) +
        longint'(dut.g_shaper[k].u_bucket.fraction) +
        (longint'(dut.g_shaper[k].u_bucket.carry) <<< RateFracBits);
  end

  // A credit reaches the stored deficit one cycle late
  function automatic longint queue_deficit(int q);
    return longint'(dut.u_queues.stored[q]) +
        (dut.u_queues.owing[q] ? longint'(dut.u_queues.owed_quantum[q]) : 0);
  endfunction

  function automatic longint bucket_value(int k);
    return design_level[k];
  endfunction

  function automatic longint port_value();
    return ((longint'(dut.u_port_bucket.level) - longint'(dut.u_port_bucket.owed)) <<< RateFracBits) +
        longint'(dut.u_port_bucket.fraction) +
        (longint'(dut.u_port_bucket.carry) <<< RateFracBits);
  endfunction

  // A refused pop leaves the deficits of its queue and class as they were. We
  // compare them at the next edge in the process of the tests, since a forked
  // check makes Verilator evaluate the design at the falling edges too.
  bit refusal_due;
  int refusal_queue;
  int refusal_class;
  longint queue_deficit_before;
  longint class_deficit_before;

  task automatic check_refusal(int q, int k);
    refusal_due = 1;
    refusal_queue = q;
    refusal_class = k;
    queue_deficit_before = queue_deficit(q);
    class_deficit_before = longint'(dut.class_deficit[k]);
  endtask

  task automatic next_edge();
    @(posedge clk);
    if (refusal_due) begin
      refusal_due = 0;
      if (queue_deficit(
              refusal_queue
          ) != queue_deficit_before ||
              longint'(dut.class_deficit[refusal_class]) != class_deficit_before) begin
        fail($sformatf("refused pop of queue %0d changed a deficit", refusal_queue));
      end
    end
  endtask

  task automatic check_shares(string what, longint bytes[], longint weight[]);
    longint total_bytes;
    longint total_weight;
    total_bytes  = 0;
    total_weight = 0;
    foreach (bytes[i]) begin
      total_bytes += bytes[i];
      total_weight += weight[i];
    end
    foreach (bytes[i]) begin
      real share;
      real expected;
      if (weight[i] == 0) continue;
      share = real'(bytes[i]) / real'(total_bytes);
      expected = real'(weight[i]) / real'(total_weight);
      $display("%s: %s %0d share %.4f, weight %.4f", test_name, what, i, share, expected);
      if (share < expected * 0.98 || share > expected * 1.02) begin
        fail($sformatf("%s %0d share %.4f is not within 2%% of %.4f", what, i, share, expected));
      end
    end
  endtask

  task automatic report();
    $display("%s: %0d pops, %0d refused, %0d applies, decision latency max %0d mean %.2f cycles",
             test_name, pops, refusals, apply_count, latency_max,
             latency_count ? real'(latency_sum) / real'(latency_count) : 0.0);
  endtask

  // Queue bound of the specification for the watched queue: (ceil(L / Q_q) + 1)
  // rounds of S, the sum of ceil(Q_j / 64) over the other queues of its
  // class, plus one round of S for every refused pop in the wait.
  function automatic longint watch_bound(longint refused);
    longint others;
    longint rounds;
    others = 0;
    for (int j = 0; j < NumQueues; j++) begin
      if (j != watch_queue && queue_map[j] == queue_map[watch_queue])
        others += (longint'(active_quantum[j]) + 63) / 64;
    end
    rounds = (MaxLenBytes + longint'(active_quantum[watch_queue]) - 1) /
        longint'(active_quantum[watch_queue]) + 1;
    return rounds * others + refused * others;
  endfunction

  // Decisions of its class that pass over the watched queue while it waits
  task automatic watch_decision(int q, int k);
    if (watch_queue < 0) return;
    if (q == watch_queue) begin
      if (watch_waited > watch_bound(watch_refused)) begin
        fail($sformatf(
             "queue %0d waited %0d decisions with %0d refusals, bound %0d",
             watch_queue,
             watch_waited,
             watch_refused,
             watch_bound(
                 watch_refused
             )
             ));
      end
      if (watch_waited > watch_worst) begin
        watch_worst = watch_waited;
        watch_worst_bound = watch_bound(watch_refused);
      end
      if (watch_waited > watch_bound(0)) watch_over_first++;
      watch_waits++;
      watch_refusals += watch_refused;
      watch_waited  = 0;
      watch_refused = 0;
    end else if (k == queue_map[watch_queue] && lengths[watch_queue].size() != 0) begin
      watch_waited++;
    end
  endtask

  // Tests. Each test sets up its traffic and configuration, and names what ends
  // its run, then run_test() steps the cycles and calls its closing checks. The
  // loop lives in one place because Verilator copies a task into every caller,
  // and step() is large. For the same reason the loops over all queues that
  // call fill() or fail() are kept from being unrolled.
  longint stop_pops;
  int stop_class;
  longint stop_class_pops;
  longint stop_cycles;
  bit random_commits;
  longint run_start;

  function automatic bit running();
    if (stop_cycles >= 0) return cycle - run_start < stop_cycles;
    if (stop_class >= 0) return class_pops[stop_class] < stop_class_pops;
    return pops < stop_pops;
  endfunction

  // Commits of random quanta while the test runs, one cycle in a thousand
  task automatic random_commit();
    if (!pending && $urandom_range(999) == 0) begin
      for (int k = 0; k < NumClasses; k++) begin
        shadow_class[k].quantum = QuantumWidth'($urandom_range(3000, 200));
      end
      for (int q = 0; q < NumQueues; q++)
      shadow_quantum[q] = QuantumWidth'($urandom_range(3000, 200));
      shadow_class[NumClasses-1].strict = !shadow_class[NumClasses-1].strict;
      pending = 1;
      pending_since = cycle;
    end
  endtask

  int strict_low;

  task automatic setup_strict();
    strict_low = (NumClasses > 2) ? NumClasses - 2 : NumClasses - 1;
    for (int k = strict_low; k < NumClasses; k++) active_class[k].strict = 1'b1;
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_map[q] >= strict_low) fill(q, 40, 0, MinLenBytes, MaxLenBytes);
      else fill(q, 4, 1, MinLenBytes, MaxLenBytes);
    end
    stop_pops = 2000;
  endtask

  task automatic close_strict();
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_map[q] >= strict_low && lengths[q].size() != 0) begin
        fail($sformatf("strict queue %0d still holds packets", q));
      end
    end
    report();
  endtask

  task automatic setup_dwrr();
    for (int k = 0; k < NumClasses; k++) begin
      active_class[k].quantum = QuantumWidth'(500 * (k + 1));
    end
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++)
      fill(q, 4, 1, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
    stop_pops = 10000;
  endtask

  task automatic close_dwrr();
    longint weight[];
    weight = new[NumClasses];
    for (int k = 0; k < NumClasses; k++) weight[k] = 500 * (k + 1);
    check_shares("class", class_bytes, weight);
    report();
  endtask

  task automatic setup_drr();
    for (int i = 0; i < QueuesPerClass; i++) begin
      active_quantum[i] = QuantumWidth'(300 * (i + 1));
      fill(i, 4, 1, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
    end
    stop_pops = 10000;
  endtask

  task automatic close_drr();
    longint weight[];
    longint bytes [];
    weight = new[QueuesPerClass];
    bytes  = new[QueuesPerClass];
    for (int i = 0; i < QueuesPerClass; i++) begin
      weight[i] = 300 * (i + 1);
      bytes[i]  = queue_bytes[i];
    end
    check_shares("queue", bytes, weight);
    report();
  endtask

  task automatic setup_small_quantum();
    drain_mode = Paced;
    for (int k = 0; k < NumClasses; k++) active_class[k].quantum = 16'd128;
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      active_quantum[q] = 16'd64;
      fill(q, 4, 1, MinLenBytes, MaxLenBytes);
    end
    stop_pops = 600;
  endtask

  task automatic close_small_quantum();
    report();
    if (latency_max > DecisionLimit) begin
      fail($sformatf("decision took %0d cycles after the request", latency_max));
    end
  endtask

  int shaped_class;

  task automatic setup_shaper();
    int packets;
    exact = 0;
    shaped_class = 1;
    packets = (MaxLenBytes > 4096) ? 5 : 20;
    for (int k = 0; k < 2; k++) active_class[k].quantum = 16'd1500;
    active_class[shaped_class].shaped = 1'b1;
    active_class[shaped_class].rate   = 21'(OneHundredMegabit);
    for (int q = 0; q < 2 * QueuesPerClass; q++) fill(q, 4, 1, MaxLenBytes, MaxLenBytes);
    stop_class = shaped_class;
    stop_class_pops = packets;
  endtask

  task automatic close_shaper();
    longint allowed;
    longint sent;
    // The bucket starts empty, so the bytes with overhead may lead the rate by one packet
    sent = class_bytes[shaped_class] + class_pops[shaped_class] * active_port.overhead;
    allowed = (cycle - run_start) * OneHundredMegabit >>> RateFracBits;
    $display("%s: %0d bytes of class %0d in %0d cycles, the shaper allows %0d", test_name, sent,
             shaped_class, cycle - run_start, allowed);
    if (sent > allowed + MaxLenBytes + active_port.overhead || sent < allowed) begin
      fail("shaped class is off its rate by more than one packet");
    end
    report();
  endtask

  task automatic setup_port_shaper();
    exact = 0;
    active_class[NumClasses-1].strict = 1'b1;
    active_class[NumClasses-1].port_early = 1'b1;
    active_port.shaped = 1'b1;
    active_port.rate = 21'h8000;
    active_port.burst = 20'd2000;
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_map[q] == NumClasses - 1) fill(q, 30, 0, MinLenBytes, 256);
      else fill(q, 4, 1, MinLenBytes, 512);
    end
    stop_pops = 400;
  endtask

  task automatic close_port_shaper();
    $display("%s: %0d decisions of the early class below a port bucket of zero", test_name,
             early_pops);
    if (early_pops == 0) fail("the early class never passed the port bucket below zero");
    report();
  endtask

  task automatic setup_buckets();
    exact = 0;
    drain_mode = Paced;
    tready_percent = 50;
    for (int k = 0; k < NumClasses; k++) begin
      active_class[k].shaped = 1'b1;
      active_class[k].rate = 21'($urandom_range(21'h1fffff, 1));
      active_class[k].burst = 20'($urandom_range(4000, 64));
      active_class[k].port_early = 1'($urandom_range(1));
    end
    active_class[NumClasses-1].strict = 1'b1;
    active_class[NumClasses-1].rate = 21'($urandom_range(21'h10000, 21'h1000));
    active_port.shaped = 1'b1;
    active_port.rate = 21'($urandom_range(21'h80000, 21'h10000));
    active_port.burst = 20'($urandom_range(4000, 64));
    active_port.overhead = 8'($urandom_range(255));
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) fill(q, 4, 1, MinLenBytes, 256);
    stop_pops = 6000;
  endtask

  task automatic setup_pause();
    exact = 0;
    pause_percent = 40;
    active_class[NumClasses-1].strict = 1'b1;
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++)
      fill(q, 4, 1, MinLenBytes, MaxLenBytes > 2048 ? 2048 : MaxLenBytes);
    stop_pops = 4000;
  endtask

  task automatic close_pause();
    $display("%s: while the strict class was paused, %0d pops of it and %0d of others", test_name,
             paused_strict_pops, paused_other_pops);
    if (paused_other_pops == 0) fail("no other class served while the strict class was paused");
    report();
  endtask

  task automatic setup_refuse();
    ready_percent = 70;
    refuse_percent = 25;
    active_class[NumClasses-1].strict = 1'b1;
    for (int k = 0; k < NumClasses; k++) active_class[k].quantum = QuantumWidth'(700 + 300 * k);
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_map[q] == NumClasses - 1)
        fill(q, 60, 0, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
      else fill(q, 4, 1, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
    end
    stop_pops = 5000;
  endtask

  task automatic close_refuse();
    if (refusals == 0) fail("no pop was refused");
    report();
  endtask

  // One queue of a class has most of its pops refused while its siblings keep
  // sending. Every decision is checked against the model, and every wait of
  // the refused queue against the queue bound with its refusals counted.
  task automatic setup_refuse_round();
    watch_queue = 0;
    watch_refuse_percent = 60;
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_map[q] == 0) begin
        active_quantum[q] = QuantumWidth'(64 + 32 * q);
        fill(q, 4, 1, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
      end
    end
    stop_pops = 3000;
  endtask

  task automatic close_refuse_round();
    if (watch_refusals == 0) fail("no pop of the watched queue was refused");
    $display(
        "refuse_round: queue %0d served %0d times after %0d refusals, worst wait %0d decisions against a bound of %0d, %0d waits past the bound without refusals",
        watch_queue, watch_waits, watch_refusals, watch_worst, watch_worst_bound, watch_over_first);
    report();
  endtask

  // Every queue of class 0 is refused, as in a pushout storm whose slack fits
  // none of their heads. The refused queues must not unmark each other, so
  // class 0 drops out and class 1 is served.
  task automatic setup_refuse_all();
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_map[q] <= 1) fill(q, 4, 1, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
      refuse_always[q] = (queue_map[q] == 0);
    end
    stop_cycles = 4000;
  endtask

  task automatic close_refuse_all();
    longint class_one_pops;
    class_one_pops = class_pops[1];
    if (class_one_pops < 100) begin
      fail($sformatf("class 1 got %0d pops in 4000 cycles while class 0 was refused", class_one_pops
           ));
    end
    if (class_pops[0] != 0) fail("a refused queue was served");
    report();
  endtask

  task automatic setup_apply();
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++)
      fill(q, 4, 1, MinLenBytes, 1518 < MaxLenBytes ? 1518 : MaxLenBytes);
    random_commits = 1;
    stop_pops = 6000;
  endtask

  task automatic close_apply();
    if (apply_count == 0) fail("no commit was applied");
    report();
  endtask

  task automatic run_test(string name);
    start(name);
    stop_pops = -1;
    stop_class = -1;
    stop_cycles = -1;
    random_commits = 0;
    case (name)
      "strict": setup_strict();
      "dwrr": setup_dwrr();
      "drr": setup_drr();
      "small_quantum": setup_small_quantum();
      "shaper": setup_shaper();
      "port_shaper": setup_port_shaper();
      "buckets": setup_buckets();
      "pause": setup_pause();
      "refuse": setup_refuse();
      "refuse_round": setup_refuse_round();
      "refuse_all": setup_refuse_all();
      "apply": setup_apply();
      default: $fatal(1, "no test %s", name);
    endcase
    begin_run();
    run_start = cycle;
    while (running()) begin
      if (random_commits) random_commit();
      step();
    end
    case (name)
      "strict": close_strict();
      "dwrr": close_dwrr();
      "drr": close_drr();
      "small_quantum": close_small_quantum();
      "shaper": close_shaper();
      "port_shaper": close_port_shaper();
      "pause": close_pause();
      "refuse": close_refuse();
      "refuse_round": close_refuse_round();
      "refuse_all": close_refuse_all();
      "buckets": report();
      "apply": close_apply();
      default: ;
    endcase
  endtask

  initial begin
    string only;
    string names[$];
    names = '{
        "strict",
        "dwrr",
        "drr",
        "small_quantum",
        "refuse",
        "refuse_round",
        "refuse_all",
        "apply",
        "pause",
        "buckets",
        "port_shaper",
        "shaper"
    };
    errors = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", only)) only = "";
    foreach (names[i]) begin
      if (only == "" || only == names[i]) run_test(names[i]);
    end
    repeat (4) next_edge();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
