// Deficit round robin among the queues of each class
//
// Every queue keeps a signed deficit. In each class whose non-empty queues all
// have a deficit of zero or less, all of them gain their quantum in the same
// cycle, so the rounds owed after a long packet are credited in the
// background. Each cycle we also register, for every class, the next queue in
// round-robin order with a positive deficit, so a decision only has to select
// one of these.
module utm_sched_queues
  import utm_pkg::*;
#(
    localparam int unsigned DeficitWidth = QuantumWidth + 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic   [   NumQueues-1:0] nonempty,
    input  class_t                    queue_class  [ NumQueues],
    input  logic   [QuantumWidth-1:0] quantum      [ NumQueues],
    input  logic                      debit_valid,
    input  queue_t                    debit_queue,
    input  class_t                    debit_class,
    input  len_t                      debit_length,
    output logic   [  NumClasses-1:0] class_ready,
    output queue_t                    class_pick   [NumClasses],
    output logic   [  NumClasses-1:0] class_backlog
);

  logic signed [DeficitWidth-1:0] deficit[NumQueues];
  logic [NumQueues-1:0] positive;
  logic [NumQueues-1:0] member[NumClasses];
  logic [NumClasses-1:0] class_positive;
  logic [NumQueues-1:0] credit;
  queue_t last_served[NumClasses];

  // Class membership and positive deficits
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      positive[q] = !deficit[q][DeficitWidth-1] && (deficit[q] != '0);
      for (int k = 0; k < NumClasses; k++) begin
        member[k][q] = nonempty[q] && (queue_class[q] == class_t'(k));
      end
    end
    for (int k = 0; k < NumClasses; k++) begin
      class_positive[k] = |(member[k] & positive);
      class_backlog[k]  = |member[k];
    end
  end

  // Background credit
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      credit[q] = nonempty[q] && !class_positive[queue_class[q]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '{default: '0};
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        deficit[q] <= deficit[q] + (credit[q] ? DeficitWidth'(quantum[q]) : '0) -
            ((debit_valid && (debit_queue == queue_t'(q))) ? DeficitWidth'(debit_length) : '0);
      end
    end
  end

  // Turn of each class
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_served <= '{default: '0};
    end else if (debit_valid) begin
      last_served[debit_class] <= debit_queue;
    end
  end

  // Next queue of each class
  for (genvar k = 0; k < NumClasses; k++) begin : g_class
    logic   found;
    queue_t index;

    utm_sched_rr #(
        .Width(NumQueues)
    ) u_rr (
        .mask (member[k] & positive),
        .start(last_served[k]),
        .found(found),
        .index(index)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        class_ready[k] <= 1'b0;
        class_pick[k]  <= '0;
      end else begin
        class_ready[k] <= found;
        class_pick[k]  <= index;
      end
    end
  end

endmodule
