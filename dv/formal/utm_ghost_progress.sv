// Ghost shapers and the decisions every eligible class and backlogged queue has waited through
module utm_ghost_progress
  import utm_pkg::*;
  import utm_ghost_pkg::*;
#(
    parameter int unsigned WaitWidth = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
           utm_pop_if                     pop,
           utm_pkt_if                     pkt,
           utm_qstate_if                  qstate,
           utm_class_if                   cls,
           utm_cfg_if                     cfg,
    input  logic         [PauseWidth-1:0] pause_rx,
    input  logic                          m_axis_tready,
    output logic         [ WaitWidth-1:0] waited       [NumClasses],
    output queue_wait_t                   queue_waited [ NumQueues],
    output queue_wait_t                   queue_bound  [ NumQueues],
    output logic         [ NumQueues-1:0] queue_bounded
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

  // Eligible by the rule, with an unshaped port draining at full rate
  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      eligible[k] = backlog[k] && !pause_rx[k] && allowed[k] && !cfg.port.shaped &&
          !cls.slack_active && m_axis_tready;
    end
  end

  // Decisions of other classes since a class became eligible
  always_ff @(posedge clk) begin
    for (int k = 0; k < NumClasses; k++) begin
      if (!rst_n || !eligible[k] || (pkt.valid && (pkt.desc.klass == class_t'(k)))) begin
        waited[k] <= '0;
      end else if (pkt.valid && (waited[k] != '1)) begin
        waited[k] <= waited[k] + 1'b1;
      end
    end
  end

  // Queue bound: N(q) of the specification less one, that is (ceil(L / Q_q) + 1)
  // times S(q), the sum of ceil(Q_j / 64) over the other queues j of the class,
  // plus S(q) for every refused pop of q in the wait. It applies while the map
  // and the quanta hold still and no quantum of the class is zero.
  localparam int unsigned RoundWidth = LenWidth + 1;
  localparam int unsigned ShareWidth = $clog2((NumQueues - 1) * 1024 + 1);
  localparam int unsigned RefusalWidth = 3;

  typedef logic [LenWidth:0] span_t;

  class_t last_class[NumQueues];
  logic [QuantumWidth-1:0] last_quantum[NumQueues];
  logic steady;
  queue_t granted_queue;
  logic refused;
  span_t quantum_upto_max[NumQueues];
  logic [RoundWidth-1:0] rounds[NumQueues];
  logic [ShareWidth-1:0] others[NumQueues];
  logic [RefusalWidth-1:0] refusals[NumQueues];

  always_ff @(posedge clk) begin
    last_class   <= cls.queue_class;
    last_quantum <= cfg.queue_quantum;
  end

  always_comb begin
    steady = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      steady &= (last_class[q] == cls.queue_class[q]) && (last_quantum[q] == cfg.queue_quantum[q]);
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      // ceil(L / Q) is one for any quantum of L or more, so the divider stays narrow.
      quantum_upto_max[q] = (cfg.queue_quantum[q] >= QuantumWidth'(MaxLenBytes)) ?
          span_t'(MaxLenBytes) : span_t'(cfg.queue_quantum[q]);
      rounds[q] = (quantum_upto_max[q] == '0) ? '0 :
          RoundWidth'((span_t'(MaxLenBytes) + quantum_upto_max[q] - 1'b1) / quantum_upto_max[q]) + 1'b1;
      others[q] = '0;
      queue_bounded[q] = (cfg.queue_quantum[q] != '0);
      for (int j = 0; j < NumQueues; j++) begin
        if ((j != q) && (cls.queue_class[j] == cls.queue_class[q])) begin
          others[q] += ShareWidth'((cfg.queue_quantum[j] + 63) >> 6);
          queue_bounded[q] &= (cfg.queue_quantum[j] != '0);
        end
      end
      // A saturated refusal count lifts the bound, so the wait is never held
      // to a bound it is not owed.
      queue_bound[q] = (refusals[q] == '1) ? '1 :
          QueueWaitWidth'(rounds[q] * others[q]) + QueueWaitWidth'(refusals[q] * others[q]);
    end
  end

  // A refused pop is no decision, but the wait goes on through it and the
  // bound grows by one round of the other queues.
  always_ff @(posedge clk) begin
    if (pop.valid && pop.ready) begin
      granted_queue <= pop.queue;
    end
  end

  assign refused = pop.done && !pop.accepted;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (!rst_n || !steady || !qstate.nonempty[q] ||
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
