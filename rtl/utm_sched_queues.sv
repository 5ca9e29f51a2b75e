// Deficit round robin among the queues of each class. A class whose non-empty
// queues all have a deficit of zero or less credits all of them their quantum
// in the same cycle, so the rounds owed after a long packet pass in the
// background. For every class we register the next queue in round-robin order
// with a positive deficit, so a decision only selects one of these.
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
    input  logic   [   NumQueues-1:0] debit_select,
    input  queue_t                    debit_queue,
    input  class_t                    debit_class,
    input  len_t                      debit_length,
    output logic   [  NumClasses-1:0] class_ready,
    output queue_t                    class_pick   [NumClasses],
    output logic   [  NumClasses-1:0] class_backlog
);

  // The deficit of a queue is stored plus, in the cycle after a credit, the
  // quantum it was credited, which is added to stored in that cycle.
  logic signed [DeficitWidth-1:0] stored[NumQueues];
  logic [NumQueues-1:0] owing;
  logic [QuantumWidth-1:0] owed_quantum[NumQueues];
  logic signed [DeficitWidth-1:0] paid;
  logic [NumQueues-1:0] positive;
  logic signed [DeficitWidth-1:0] credited[NumQueues];
  logic [NumQueues-1:0] positive_credited;
  logic [NumQueues-1:0] member[NumClasses];
  logic [NumClasses-1:0] class_positive;
  logic [NumQueues-1:0] credit;
  queue_t last_served[NumClasses];

  // Class membership
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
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

  // The credit decision runs from registered sign bits through a wide OR, so
  // we keep the add out of its cycle. A credit only sets owing, the quantum
  // reaches stored one cycle later, and the sign after a credit is formed
  // beforehand from the registers.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      credited[q] = stored[q] + (owing[q] ? DeficitWidth'(owed_quantum[q]) : '0) +
          DeficitWidth'(quantum[q]);
      positive_credited[q] = credited[q] > 0;
    end
  end

  // A queue with a pop out is positive, so it gains no credit and its deficit
  // stands still until the outcome. We subtract its length a cycle ahead and
  // let the outcome, which arrives late, only select the result.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paid <= '0;
    end else begin
      paid <= stored[debit_queue] - DeficitWidth'(debit_length);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored       <= '{default: '0};
      owing        <= '0;
      owed_quantum <= '{default: '0};
      positive     <= '0;
    end else begin
      owing        <= credit;
      owed_quantum <= quantum;
      for (int q = 0; q < NumQueues; q++) begin
        if (debit_valid && debit_select[q]) begin
          stored[q]   <= paid;
          positive[q] <= paid > 0;
        end else begin
          stored[q]   <= stored[q] + (owing[q] ? DeficitWidth'(owed_quantum[q]) : '0);
          positive[q] <= credit[q] ? positive_credited[q] : positive[q];
        end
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
