// Reference model of the scheduling rules and the token buckets
package sched_model_pkg;
  import utm_pkg::*;

  // Token bucket in units of 2^-16 bytes
  class bucket_model;
    longint level;

    function new();
      level = 0;
    endfunction

    function void tick(bit shaped, longint rate, longint burst, bit debit, longint bytes);
      if (!shaped) begin
        level = burst << RateFracBits;
        return;
      end
      level += rate;
      if (level > (burst << RateFracBits)) level = burst << RateFracBits;
      if (debit) level -= bytes << RateFracBits;
    endfunction

    function bit at_least(longint bytes);
      return level >= (bytes << RateFracBits);
    endfunction
  endclass

  // Both levels of the scheduler: deficits, turns and the refused queues
  class sched_model;
    longint queue_deficit[NumQueues];
    longint class_deficit[NumClasses];
    int last_class;
    int last_queue[NumClasses];
    bit blocked[NumQueues];

    function new();
      foreach (queue_deficit[q]) queue_deficit[q] = 0;
      foreach (class_deficit[k]) class_deficit[k] = 0;
      foreach (last_queue[k]) last_queue[k] = 0;
      last_class = 0;
      foreach (blocked[q]) blocked[q] = 0;
    endfunction

    // Queues a decision may take: non-empty, and not refused since the last
    // accepted pop
    function void usable_queues(input bit nonempty[NumQueues], output bit usable[NumQueues]);
      foreach (usable[q]) usable[q] = nonempty[q] && !blocked[q];
    endfunction

    // Classes with a usable queue that pause and the shapers let through
    function void eligible_classes(input bit usable[NumQueues], input int queue_class[NumQueues],
                                   input bit open[NumClasses], output bit eligible[NumClasses]);
      foreach (eligible[k]) eligible[k] = 0;
      foreach (usable[q]) begin
        if (usable[q] && open[queue_class[q]]) eligible[queue_class[q]] = 1;
      end
    endfunction

    // One cycle of background credit. Within each class, and among the classes
    // that are not strict, every eligible member gains its quantum when none is positive.
    function void credit(bit usable[NumQueues], int queue_class[NumQueues],
                         longint queue_quantum[NumQueues], bit shared[NumClasses],
                         longint class_quantum[NumClasses]);
      bit positive[NumClasses];
      bit any_shared;
      foreach (positive[k]) positive[k] = 0;
      foreach (usable[q]) begin
        if (usable[q] && queue_deficit[q] > 0) positive[queue_class[q]] = 1;
      end
      any_shared = 0;
      foreach (shared[k]) begin
        if (shared[k] && class_deficit[k] > 0) any_shared = 1;
      end
      foreach (usable[q]) begin
        if (usable[q] && !positive[queue_class[q]]) queue_deficit[q] += queue_quantum[q];
      end
      foreach (shared[k]) begin
        if (shared[k] && !any_shared) class_deficit[k] += class_quantum[k];
      end
    endfunction

    // The queue to pop now, or -1 when no eligible member may send yet
    function int decide(input bit usable[NumQueues], input int queue_class[NumQueues],
                        input bit eligible[NumClasses], input bit strict[NumClasses],
                        output int chosen_class);
      int k;
      chosen_class = -1;
      k = -1;
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (eligible[c] && strict[c]) begin
          k = c;
          break;
        end
      end
      if (k < 0) begin
        for (int step = 0; step < NumClasses; step++) begin
          int c;
          c = (last_class + step) % NumClasses;
          if (eligible[c] && !strict[c] && class_deficit[c] > 0) begin
            k = c;
            break;
          end
        end
      end
      if (k < 0) return -1;
      chosen_class = k;
      for (int step = 0; step < NumQueues; step++) begin
        int q;
        q = (last_queue[k] + step) % NumQueues;
        if (usable[q] && queue_class[q] == k && queue_deficit[q] > 0) return q;
      end
      return -1;
    endfunction

    // Refused queues take part again when no class is eligible without them
    function void unblock();
      foreach (blocked[q]) blocked[q] = 0;
    endfunction

    function void accepted(int k, int q, bit was_strict, longint length);
      unblock();
      queue_deficit[q] -= length;
      last_queue[k] = q;
      if (!was_strict) begin
        class_deficit[k] -= length;
        last_class = k;
      end
    endfunction

    function void refused(int q);
      blocked[q] = 1;
    endfunction
  endclass

endpackage
