// Ghost shapers and the decisions every eligible class has waited through
module utm_ghost_progress
  import utm_pkg::*;
#(
    parameter int unsigned WaitWidth = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
           utm_pkt_if                     pkt,
           utm_qstate_if                  qstate,
           utm_class_if                   cls,
           utm_cfg_if                     cfg,
    input  logic         [PauseWidth-1:0] pause_rx,
    input  logic                          m_axis_tready,
    output logic         [ WaitWidth-1:0] waited       [NumClasses]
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

endmodule
