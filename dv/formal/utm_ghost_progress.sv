// Ghost shapers and the decisions every eligible class and backlogged queue has waited through
module utm_ghost_progress
  import utm_pkg::*;
  import utm_ghost_pkg::*;
#(
    parameter int unsigned WaitWidth    = 6,
    parameter int unsigned RefusalWidth = 5,
    parameter int unsigned CycleWidth   = 10
) (
    input  logic                            clk,
    input  logic                            rst_n,
           utm_pop_if                       pop,
           utm_pkt_if                       pkt,
           utm_qstate_if                    qstate,
           utm_class_if                     cls,
           utm_cfg_if                       cfg,
    input  logic         [  PauseWidth-1:0] pause_rx,
    input  logic                            m_axis_tready,
    input  logic signed  [QuantumWidth+1:0] queue_deficit      [ NumQueues],
    input  logic signed  [QuantumWidth+1:0] class_deficit      [NumClasses],
    output logic         [   WaitWidth-1:0] waited             [NumClasses],
    output logic         [  CycleWidth-1:0] wait_cycles        [NumClasses],
    output queue_wait_t                     class_refused      [NumClasses],
    output logic         [  NumClasses-1:0] waited_past_refusal,
    output queue_wait_t                     queue_waited       [ NumQueues],
    output queue_wait_t                     queue_bound        [ NumQueues],
    output logic         [   NumQueues-1:0] queue_bounded,
    output logic                            class_bounded
);

  logic [NumClasses-1:0] backlog;
  logic [NumClasses-1:0] allowed;
  logic [NumClasses-1:0] eligible;

  localparam int unsigned BucketWidth = BurstWidth + RateFracBits + 3;

  typedef logic signed [BucketWidth-1:0] bucket_t;

  bucket_t bucket[NumClasses];
  bucket_t cap[NumClasses];
  bucket_t gain[NumClasses];
  bucket_t margin[NumClasses];
  bucket_t grown[NumClasses];
  bucket_t cost;

  assign cost = (bucket_t'(pkt.desc.length) + bucket_t'(cfg.port.overhead)) <<< RateFracBits;

  // Classes with a packet in one of their queues
  always_comb begin
    backlog = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (qstate.nonempty[q]) begin
        backlog[cls.queue_class[q]] = 1'b1;
      end
    end
  end

  // Class buckets by the rule: gain the rate, cap at the burst, pay on a decision
  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      cap[k]    = bucket_t'(cfg.class_sched[k].burst) <<< RateFracBits;
      gain[k]   = bucket_t'(cfg.class_sched[k].rate);
      grown[k]  = (bucket[k] + gain[k] > cap[k]) ? cap[k] : bucket[k] + gain[k];

      // The shaper takes up its settings and carries its fraction a cycle
      // late, so we ask for two cycles of rate and a byte beyond zero.
      margin[k] = (gain[k] <<< 1) + (bucket_t'(1) <<< RateFracBits);
      allowed[k] = !cfg.class_sched[k].shaped || (bucket[k] >= margin[k]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumClasses; k++) begin
      if (!rst_n) begin
        bucket[k] <= '0;
      end else if (!cfg.class_sched[k].shaped) begin
        bucket[k] <= cap[k];
      end else begin
        bucket[k] <= grown[k] - ((pkt.valid && (pkt.desc.klass == class_t'(k))) ? cost : '0);
      end
    end
  end

  // Eligible by the rule, with an unshaped port draining at full rate. An open
  // pop slack does not end a wait, so waits run on through refused pops.
  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      eligible[k] = backlog[k] && !pause_rx[k] && allowed[k] && !cfg.port.shaped && m_axis_tready;
    end
  end

  // Premise of the bounds. A change of the map or of a quantum restarts every
  // wait, and the waits count again only from the first decision at which
  // every deficit is within its quantum, because a deficit kept across the
  // change may exceed its new quantum and its member keeps the turn while it
  // stays positive. Any other class setting restarts the class waits, whose
  // bounds hold for one shaping. Nothing is checked in the cycle of a change,
  // whose waits were counted under the old settings, and the first cycle after
  // a reset, which compares with values from before it, is no change.
  class_t last_class[NumQueues];
  logic [QuantumWidth-1:0] last_quantum[NumQueues];
  class_sched_cfg_t last_sched[NumClasses];
  logic running;
  logic changed;
  logic reshaped;
  logic deficits_fit;
  logic settled;
  logic bounded;

  always_ff @(posedge clk) begin
    running      <= rst_n;
    last_class   <= cls.queue_class;
    last_quantum <= cfg.queue_quantum;
    last_sched   <= cfg.class_sched;
  end

  always_comb begin
    changed = 1'b0;
    reshaped = 1'b0;
    deficits_fit = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      changed |= (last_class[q] != cls.queue_class[q]) || (last_quantum[q] != cfg.queue_quantum[q]);
      deficits_fit &= queue_deficit[q] <= $signed({2'b00, cfg.queue_quantum[q]});
    end
    for (int k = 0; k < NumClasses; k++) begin
      changed |= last_sched[k].quantum != cfg.class_sched[k].quantum;
      reshaped |= last_sched[k] != cfg.class_sched[k];
      deficits_fit &= class_deficit[k] <= $signed({2'b00, cfg.class_sched[k].quantum});
    end
    changed &= running;
    reshaped &= running;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b1;
    end else if (changed) begin
      settled <= 1'b0;
    end else if (pkt.valid && deficits_fit) begin
      settled <= 1'b1;
    end
  end

  assign bounded = settled && !changed;
  assign class_bounded = bounded && !reshaped;

  // Pop outcomes, with the queue and class of the pop as granted
  queue_t granted_queue;
  class_t granted_class;
  logic   refused;

  always_ff @(posedge clk) begin
    if (pop.valid && pop.ready) begin
      granted_queue <= pop.queue;
      granted_class <= cls.queue_class[pop.queue];
    end
  end

  assign refused = pop.done && !pop.accepted;

  // Decisions of other classes, cycles and refused pops since a class became
  // eligible. The refusal term of the class bound is one decision for each
  // refused pop of a strict class, and S(c), the sum of ceil(Q_j / 64) over the
  // other classes that are not strict, for each of a class that is not. It is
  // summed at each refusal, and a sum that would pass its width lifts the term.
  localparam int unsigned ClassShareWidth = $clog2((NumClasses - 1) * 1024 + 1);

  logic [ClassShareWidth-1:0] class_others[NumClasses];
  logic [QueueWaitWidth:0] class_refused_next[NumClasses];
  logic [NumClasses-1:0] class_was_refused;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      class_others[k] = '0;
      for (int j = 0; j < NumClasses; j++) begin
        if ((j != k) && !cfg.class_sched[j].strict) begin
          class_others[k] += ClassShareWidth'((cfg.class_sched[j].quantum + 63) >> 6);
        end
      end
      class_refused_next[k] = {1'b0, class_refused[k]} + (cfg.class_sched[k].strict ?
          (QueueWaitWidth + 1)'(1) : (QueueWaitWidth + 1)'(class_others[k]));
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumClasses; k++) begin
      if (!rst_n || !class_bounded || !eligible[k] ||
          (pkt.valid && (pkt.desc.klass == class_t'(k)))) begin
        waited[k] <= '0;
        wait_cycles[k] <= '0;
        class_refused[k] <= '0;
        class_was_refused[k] <= 1'b0;
        waited_past_refusal[k] <= 1'b0;
      end else begin
        if (pkt.valid && (waited[k] != '1)) begin
          waited[k] <= waited[k] + 1'b1;
        end
        if (wait_cycles[k] != '1) begin
          wait_cycles[k] <= wait_cycles[k] + 1'b1;
        end
        if (refused && (granted_class == class_t'(k))) begin
          class_was_refused[k] <= 1'b1;
          class_refused[k] <= class_refused_next[k][QueueWaitWidth] ? '1 :
              class_refused_next[k][QueueWaitWidth-1:0];
        end
        if (pkt.valid && class_was_refused[k]) begin
          waited_past_refusal[k] <= 1'b1;
        end
      end
    end
  end

  // Queue bound: N(q) of the specification less one, that is (ceil(L / Q_q) + 1)
  // times S(q), the sum of ceil(Q_j / 64) over the other queues j of the class,
  // plus S(q) for every refused pop of q in the wait. It applies while the
  // premise above holds and no quantum of the class is zero.
  localparam int unsigned RoundWidth = LenWidth + 1;
  localparam int unsigned ShareWidth = $clog2((NumQueues - 1) * 1024 + 1);

  typedef logic [LenWidth:0] span_t;

  span_t quantum_upto_max[NumQueues];
  logic [RoundWidth-1:0] rounds[NumQueues];
  logic [ShareWidth-1:0] others[NumQueues];
  logic [RefusalWidth-1:0] refusals[NumQueues];

  // Rounds and shares from the map and the quanta alone. S(q) is the share
  // of its class less its own, and a class with a zero quantum bounds none of
  // its queues, so one pass over the queues gives both.
  logic [ShareWidth:0] class_share[NumClasses];
  logic [NumClasses-1:0] class_has_zero;

  always_comb begin
    class_share = '{default: '0};
    class_has_zero = '0;
    for (int q = 0; q < NumQueues; q++) begin
      class_share[cls.queue_class[q]] += (ShareWidth + 1)'((cfg.queue_quantum[q] + 63) >> 6);
      if (cfg.queue_quantum[q] == '0) class_has_zero[cls.queue_class[q]] = 1'b1;
    end
    for (int q = 0; q < NumQueues; q++) begin
      // ceil(L / Q) is one for any quantum of L or more, so the divider stays narrow.
      quantum_upto_max[q] = (cfg.queue_quantum[q] >= QuantumWidth'(MaxLenBytes)) ?
          span_t'(MaxLenBytes) : span_t'(cfg.queue_quantum[q]);
      rounds[q] = (quantum_upto_max[q] == '0) ? '0 :
          RoundWidth'((span_t'(MaxLenBytes) + quantum_upto_max[q] - 1'b1) / quantum_upto_max[q]) + 1'b1;
      others[q] = ShareWidth'(class_share[cls.queue_class[q]] -
                              (ShareWidth + 1)'((cfg.queue_quantum[q] + 63) >> 6));
      queue_bounded[q] = bounded && !class_has_zero[cls.queue_class[q]];
    end
  end

  // A saturated refusal count lifts the bound, so the wait is never held to a
  // bound it is not owed. The count saturates at 31 refusals, more than the
  // pop outcomes of any bounded task, one a cycle after reset.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_bound[q] = (refusals[q] == '1) ? '1 :
          QueueWaitWidth'(rounds[q] * others[q]) + QueueWaitWidth'(refusals[q] * others[q]);
    end
  end

  // A refused pop is no decision, but the wait goes on through it and the
  // bound grows by one round of the other queues.
  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (!rst_n || !bounded || !qstate.nonempty[q] ||
          (pkt.valid && (pkt.desc.queue == queue_t'(q)))) begin
        queue_waited[q] <= '0;
        refusals[q] <= '0;
      end else begin
        if (pkt.valid && (pkt.desc.klass == cls.queue_class[q]) && (queue_waited[q] != '1)) begin
          queue_waited[q] <= queue_waited[q] + 1'b1;
        end
        if (refused && (granted_queue == queue_t'(q)) && (refusals[q] != '1)) begin
          refusals[q] <= refusals[q] + 1'b1;
        end
      end
    end
  end

endmodule
