// Reference model of admission and pushout, from the interface specification
package admit_model_pkg;
  import utm_pkg::*;

  typedef enum int {
    OutcomeAdmit,
    OutcomeRun,
    OutcomeDrop
  } outcome_e;

  typedef struct {
    int cycle;
    int klass;
    int cells;
    bit in_run;
  } credit_t;

  // Class pool settings as software writes them
  typedef struct {
    bit lossless;
    bit pushout;
    int alpha;
    int reserve;
    int headroom;
    int xoff;
    int xon;
  } pool_t;

  localparam int HistoryDepth = 8;

  class admit_model;
    pool_t pool[NumClasses];
    int map[NumQueues];

    // O of each class, without the credits still pending below
    int occupancy[NumClasses];
    credit_t pending[$];

    // Linked packets of each queue, head first
    int queue_ids[NumQueues][$];
    int queue_cells[NumQueues][$];
    int linked[NumQueues];
    int history[HistoryDepth][NumQueues];
    int history_cycle[HistoryDepth];

    int last_victim[NumClasses];
    int writing;
    int errors;
    int victims_total;
    int decisions[3];
    outcome_e last_outcome;

    // Request under decision
    bit busy;
    int accept_cycle;
    int arrival_queue;
    int arrival_user_class;
    int arrival_class;
    int arrival_cells;
    credit_t ambiguous[$];
    bit evaluated;
    // One entry per view: credit subset and the outcome in that view
    int view_mask[$];
    outcome_e view_outcome[$];
    bit view_lossless_drop[$];
    int run_victims;

    function new();
      for (int k = 0; k < NumClasses; k++) begin
        occupancy[k]   = 0;
        last_victim[k] = NumQueues - 1;
      end
      for (int q = 0; q < NumQueues; q++) begin
        linked[q] = 0;
      end
      for (int h = 0; h < HistoryDepth; h++) begin
        history_cycle[h] = -100;
      end
      writing = 0;
      errors = 0;
      busy = 0;
      victims_total = 0;
      decisions = '{0, 0, 0};
    endfunction

    function void fail(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    // Pool arithmetic
    function int max2(int a, int b);
      return a > b ? a : b;
    endfunction

    function int min2(int a, int b);
      return a < b ? a : b;
    endfunction

    function int claimed_reserve(int k);
      return pool[k].reserve + (pool[k].lossless ? pool[k].headroom : 0);
    endfunction

    function int free_space(input int o[NumClasses]);
      int f = NumCells;
      for (int k = 0; k < NumClasses; k++) begin
        f -= max2(o[k], claimed_reserve(k));
      end
      return f;
    endfunction

    function int class_linked(input int lq[NumQueues], int k);
      int sum = 0;
      for (int q = 0; q < NumQueues; q++) begin
        if (map[q] == k) sum += lq[q];
      end
      return sum;
    endfunction

    function int evict_term(input int o[NumClasses], input int lq[NumQueues], int k);
      int i = o[k] - class_linked(lq, k);
      return max2(0, o[k] - pool[k].reserve) - max2(0, i - pool[k].reserve);
    endfunction

    function int evictable(input int o[NumClasses], input int lq[NumQueues], int c);
      int e = 0;
      for (int k = 0; k < c; k++) begin
        if (!pool[k].lossless) e += evict_term(o, lq, k);
      end
      return e;
    endfunction

    function int shared_need(input int o[NumClasses], int c, int n);
      int r = min2(n, max2(0, pool[c].reserve - o[c]));
      return n - r;
    endfunction

    function int alpha_limit(int f, int code);
      int a = code > AlphaMax ? AlphaMax : code;
      int base = max2(f, 0);
      return a >= AlphaUnity ? base * (1 << (a - AlphaUnity)) : base / (1 << (AlphaUnity - a));
    endfunction

    function int total_of(input int o[NumClasses]);
      int t = 0;
      for (int k = 0; k < NumClasses; k++) t += o[k];
      return t;
    endfunction

    // Room beside the lossless pools
    function int room(input int o[NumClasses]);
      int g = NumCells;
      for (int k = 0; k < NumClasses; k++) begin
        g -= pool[k].lossless ? max2(o[k], claimed_reserve(k)) : o[k];
      end
      return g;
    endfunction

    // Cells that admission's check of a COMMIT needs for the shadow pools and
    // map. A lossless class of the shadow counts its in-flight cells only when
    // the shadow map moves a queue with linked cells out of it.
    function int commit_need(input int o[NumClasses], input int lq[NumQueues],
                             input pool_t next[NumClasses], input int next_map[NumQueues]);
      int need = total_of(o);
      for (int k = 0; k < NumClasses; k++) begin
        int base = o[k];
        if (!next[k].lossless) continue;
        for (int q = 0; q < NumQueues; q++) begin
          if (map[q] == k && next_map[q] != k && lq[q] > 0) base = o[k] - class_linked(lq, k);
        end
        need += max2(0, next[k].reserve + next[k].headroom - base);
      end
      return need;
    endfunction

    function outcome_e decide(input int o[NumClasses], input int lq[NumQueues], int c, int n,
                              output bit lossless_drop);
      int f = free_space(o);
      int s = shared_need(o, c, n);
      bit total_ok = total_of(o) + n <= NumCells;
      lossless_drop = 0;
      if (pool[c].lossless) begin
        lossless_drop = !(o[c] + n <= claimed_reserve(c));
        return (!lossless_drop && total_ok) ? OutcomeAdmit : OutcomeDrop;
      end
      if (pool[c].pushout) begin
        if (s <= f) return total_ok ? OutcomeAdmit : OutcomeDrop;
        if (s <= f + evictable(o, lq, c)) return OutcomeRun;
        return OutcomeDrop;
      end
      if (((s == 0 && n <= room(
              o
          )) || (s <= f && o[c] + n - pool[c].reserve <= alpha_limit(
              f, pool[c].alpha
          ))) && total_ok) begin
        return OutcomeAdmit;
      end
      return OutcomeDrop;
    endfunction

    // O of one view: the committed O less the ambiguous credits the view takes
    function void view_occupancy(int mask, output int o[NumClasses]);
      o = occupancy;
      foreach (ambiguous[i]) begin
        if (mask[i]) o[ambiguous[i].klass] -= ambiguous[i].cells;
      end
    endfunction

    // Events, in the order of one cycle

    function void walk_switch(int q, int new_class);
      if (writing != 0)
        fail($sformatf("walk moved queue %0d with %0d packets being written", q, writing));
      if (busy) fail($sformatf("walk moved queue %0d during a decision", q));
      occupancy[map[q]] -= linked[q];
      occupancy[new_class] += linked[q];
      map[q] = new_class;
    endfunction

    function void link(int q, int id, int cells);
      queue_ids[q].push_back(id);
      queue_cells[q].push_back(cells);
      linked[q] += cells;
      writing--;
    endfunction

    function void pop(int q, int id, int cells);
      if (queue_ids[q].size() == 0 || queue_ids[q][0] != id) begin
        fail($sformatf("pop of queue %0d took packet %0d, not its head", q, id));
        return;
      end
      void'(queue_ids[q].pop_front());
      void'(queue_cells[q].pop_front());
      linked[q] -= cells;
    endfunction

    function void discard(int cycle, int k, int cells);
      writing--;
      add_credit(cycle, k, cells);
    endfunction

    function void add_credit(int cycle, int k, int cells);
      credit_t credit;
      credit.cycle  = cycle;
      credit.klass  = k;
      credit.cells  = cells;
      credit.in_run = 0;
      pending.push_back(credit);
    endfunction

    function void end_cycle(int cycle);
      history[cycle%HistoryDepth] = linked;
      history_cycle[cycle%HistoryDepth] = cycle;
      if (busy && !evaluated && cycle >= accept_cycle + 1) evaluate(cycle);
      if (busy && evaluated && run_victims > 0) check_feasible(cycle);
    endfunction

    function void accept(int cycle, int q, int user_class, int cells);
      credit_t keep[$];
      if (busy) fail("request taken while another is open");
      busy = 1;
      evaluated = 0;
      run_victims = 0;
      accept_cycle = cycle;
      arrival_queue = q;
      arrival_user_class = user_class;
      arrival_class = map[q];
      arrival_cells = cells;
      ambiguous.delete();
      foreach (pending[i]) begin
        if (pending[i].cycle <= cycle - 2 || pending[i].in_run) begin
          occupancy[pending[i].klass] -= pending[i].cells;
        end else begin
          ambiguous.push_back(pending[i]);
        end
      end
      pending.delete();
    endfunction

    // Outcome in every view: each subset of the ambiguous credits, and the queues as
    // they stood after cycle A or A + 1, so a pop just before the request always counts
    function void evaluate(int last_cycle);
      int views = 1 << ambiguous.size();
      view_mask.delete();
      view_outcome.delete();
      view_lossless_drop.delete();
      for (int mask = 0; mask < views; mask++) begin
        int o[NumClasses];
        view_occupancy(mask, o);
        for (int x = accept_cycle; x <= accept_cycle + 1 && x <= last_cycle; x++) begin
          int lq[NumQueues];
          bit lossless_drop;
          outcome_e outcome;
          if (history_cycle[x%HistoryDepth] != x) continue;
          lq = history[x%HistoryDepth];
          outcome = decide(o, lq, arrival_class, arrival_cells, lossless_drop);
          view_mask.push_back(mask);
          view_outcome.push_back(outcome);
          view_lossless_drop.push_back(lossless_drop);
        end
      end
      evaluated = 1;
    endfunction

    function void keep_views(bit keep[$], string what);
      int mask[$];
      outcome_e outcome[$];
      bit lossless_drop[$];
      foreach (keep[i]) begin
        if (keep[i]) begin
          mask.push_back(view_mask[i]);
          outcome.push_back(view_outcome[i]);
          lossless_drop.push_back(view_lossless_drop[i]);
        end
      end
      if (mask.size() == 0) begin
        fail($sformatf(
             "%s (arrival queue %0d class %0d cells %0d taken in cycle %0d)",
             what,
             arrival_queue,
             arrival_class,
             arrival_cells,
             accept_cycle
             ));
        return;
      end
      view_mask = mask;
      view_outcome = outcome;
      view_lossless_drop = lossless_drop;
    endfunction

    // A victim, checked against the queues just before its unlink
    function void victim(int cycle, int q, int id, int cells);
      int k = map[q];
      bit keep[$];
      if (!busy) begin
        fail($sformatf("queue %0d lost packet %0d to pushout with no arrival open", q, id));
        return;
      end
      if (!evaluated) evaluate(cycle - 1);
      foreach (view_outcome[i]) keep.push_back(view_outcome[i] == OutcomeRun);
      keep_views(keep, "eviction for an arrival that should not run");
      if (k >= arrival_class || pool[k].lossless) begin
        fail($sformatf(
             "victim from queue %0d of class %0d for an arrival of class %0d", q, k, arrival_class
             ));
      end

      // Next non-empty queue of the class after its last victim
      begin
        int expect_queue = -1;
        for (int step = 1; step <= NumQueues; step++) begin
          int candidate = (last_victim[k] + step) % NumQueues;
          if (map[candidate] == k && linked[candidate] > 0) begin
            expect_queue = candidate;
            break;
          end
        end
        if (expect_queue != q) begin
          fail($sformatf(
               "victim from queue %0d, round robin of class %0d gives %0d", q, k, expect_queue));
        end
      end
      if (queue_ids[q].size() == 0 || queue_ids[q][$] != id || queue_cells[q][$] != cells) begin
        fail($sformatf("victim %0d of queue %0d is not its tail", id, q));
      end

      // Lowest class with a positive term, and the arrival still short of space
      keep.delete();
      foreach (view_mask[i]) begin
        int o[NumClasses];
        bit ok = 1;
        view_occupancy(view_mask[i], o);
        for (int j = 0; j < k; j++) begin
          if (!pool[j].lossless && evict_term(o, linked, j) > 0) ok = 0;
        end
        if (evict_term(o, linked, k) <= 0) ok = 0;
        if (shared_need(o, arrival_class, arrival_cells) <= free_space(o)) ok = 0;
        keep.push_back(ok);
      end
      keep_views(keep, $sformatf(
                 "victim of class %0d from queue %0d is not the next the rules choose", k, q));

      void'(queue_ids[q].pop_back());
      void'(queue_cells[q].pop_back());
      linked[q] -= cells;
      occupancy[k] -= cells;
      last_victim[k] = q;
      run_victims++;
      victims_total++;
    endfunction

    // While a run is open, F + E must cover s in some view, or the run cannot end
    function void check_feasible(int cycle);
      bit keep[$];
      foreach (view_mask[i]) begin
        int o[NumClasses];
        view_occupancy(view_mask[i], o);
        keep.push_back(shared_need(o, arrival_class, arrival_cells) <= free_space(o) + evictable(
                       o, linked, arrival_class));
      end
      keep_views(keep, $sformatf("cycle %0d: pops left F + E below s during a run", cycle));
    endfunction

    function void response(int cycle, bit admit, int out_class, bit drop_strobe, int drop_queue,
                           bit lossless_strobe, bit mismatch_strobe);
      bit keep[$];
      if (!busy) begin
        fail("answer with no request open");
        return;
      end
      if (!evaluated) evaluate(cycle);
      if (out_class != arrival_class) begin
        fail($sformatf("answer class %0d, the map gives %0d", out_class, arrival_class));
      end
      if (drop_strobe != !admit || (!admit && drop_queue != arrival_queue)) begin
        fail("drop count strobe disagrees with the answer");
      end
      if (mismatch_strobe != (arrival_user_class != arrival_class)) begin
        fail("class mismatch strobe wrong");
      end
      foreach (view_mask[i]) begin
        int o  [NumClasses];
        bit ok;
        view_occupancy(view_mask[i], o);
        if (run_victims > 0) begin
          ok = admit && view_outcome[i] == OutcomeRun && shared_need(o, arrival_class, arrival_cells
              ) <= free_space(o) && total_of(o) + arrival_cells <= NumCells;
        end else begin
          ok = (admit ? view_outcome[i] == OutcomeAdmit : view_outcome[i] == OutcomeDrop) &&
              view_lossless_drop[i] == lossless_strobe;
        end
        keep.push_back(ok);
      end
      keep_views(keep, $sformatf(
                 "answer %s after %0d victims disagrees with every view",
                 admit ? "admit" : "drop",
                 run_victims
                 ));
      last_outcome = run_victims > 0 ? OutcomeRun : (admit ? OutcomeAdmit : OutcomeDrop);
      decisions[last_outcome]++;

      // Credits of a run are applied at its end, so the next decision sees them
      foreach (pending[i]) begin
        if (run_victims > 0 && pending[i].cycle < cycle) pending[i].in_run = 1;
      end
      foreach (ambiguous[i]) begin
        occupancy[ambiguous[i].klass] -= ambiguous[i].cells;
      end
      ambiguous.delete();
      if (admit) begin
        occupancy[arrival_class] += arrival_cells;
        writing++;
      end
      busy = 0;
    endfunction

    // Expected O and I of class k after every pending credit has been applied
    function int settled_occupancy(int k);
      int o = occupancy[k];
      foreach (pending[i]) begin
        if (pending[i].klass == k) o -= pending[i].cells;
      end
      return o;
    endfunction

    // The same for every class, in one pass over the pending credits
    function void settled_occupancies(output int o[NumClasses]);
      o = occupancy;
      foreach (pending[i]) o[pending[i].klass] -= pending[i].cells;
    endfunction

    function int settled_in_flight(int k, input int lq[NumQueues]);
      return settled_occupancy(k) - class_linked(lq, k);
    endfunction
  endclass

endpackage
