// Top-level tests of the progress bounds across map and quantum COMMITs under backlog
package utm_progress_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;
  import utm_test_pkg::*;

  // A COMMIT holds links for up to two walks, so a packet whose last beat came
  // this long before a choice is linked by then whatever the COMMITs did
  localparam int LinkLate = 200;

  // Longest quantum of the tests, and so the most any deficit can hold
  localparam int HighQuantum = 16_384;

  function automatic longint earliest(longint a, longint b);
    if (a < 0) return b;
    if (b < 0) return a;
    return min2(a, b);
  endfunction

  function automatic longint latest(longint a, longint b);
    if (a < 0 || b < 0) return -1;
    return max2(a, b);
  endfunction

  class utm_progress_tests;
    // Results of the last scan. A turn is the first decision at which the
    // member lost its turn with a packet still linked, so its deficit was zero
    // or less. A credit is the first decision at which one member had sent
    // more than HighQuantum bytes in one run while the others of its level
    // stayed linked, so every member of that level was credited from zero or
    // less. Either way the deficits stay within their quanta from then on.
    longint queue_turn[NumQueues];
    longint class_turn[NumClasses];
    longint queue_credit[NumClasses];
    longint class_credit;
    int longest[NumQueues];
    int decisions;

    utm_packet admitted[NumQueues][$];
    int head[NumQueues];

    function void collect(utm_env env, int q);
      admitted[q].delete();
      foreach (env.model.queue_packets[q][i]) begin
        utm_packet p = env.model.packets[env.model.queue_packets[q][i]];
        if (env.model.branches[0].status[p.id] == StAdmitted) admitted[q].push_back(p);
      end
    endfunction

    // Head packet of the queue linked when p was chosen
    function bit linked(int q, utm_packet p);
      utm_packet x;
      if (head[q] >= admitted[q].size()) return 0;
      x = admitted[q][head[q]];
      return x.finished && x.t_last + LinkLate < p.choose_low;
    endfunction

    function bit class_linked(utm_env env, int queues[$], int k, utm_packet p);
      foreach (queues[i]) begin
        if (env.shadow.queue_class[queues[i]] == k && linked(queues[i], p)) return 1;
      end
      return 0;
    endfunction

    // Every other queue of the class of p, or every other class, linked when p was chosen
    function bit siblings_linked(utm_env env, int queues[$], utm_packet p);
      foreach (queues[i]) begin
        int q = queues[i];
        if (q != p.queue && env.shadow.queue_class[q] == p.out_class && !linked(q, p)) return 0;
      end
      return 1;
    endfunction

    function bit rivals_linked(utm_env env, int queues[$], utm_packet p);
      foreach (queues[i]) begin
        int k = env.shadow.queue_class[queues[i]];
        if (k != p.out_class && !class_linked(env, queues, k, p)) return 0;
      end
      return 1;
    endfunction

    // The packets of the listed queues presented from t0 to t1, in the order
    // they were chosen. The map must not change in that time.
    function void scan(utm_env env, int queues[$], longint t0, longint t1, longint wait_from);
      utm_packet out[$];
      int run[NumQueues];
      int last_queue[NumClasses];
      longint queue_bytes[NumClasses];
      bit queue_others[NumClasses];
      int last_class = -1;
      longint class_bytes = 0;
      bit class_others = 0;
      foreach (queue_turn[q]) begin
        queue_turn[q] = -1;
        longest[q] = 0;
        run[q] = 0;
        head[q] = 0;
      end
      foreach (class_turn[k]) begin
        class_turn[k]   = -1;
        queue_credit[k] = -1;
        last_queue[k]   = -1;
        queue_bytes[k]  = 0;
        queue_others[k] = 0;
      end
      class_credit = -1;
      decisions = 0;

      foreach (queues[i]) begin
        int q = queues[i];
        collect(env, q);
        foreach (admitted[q][j]) begin
          utm_packet p = admitted[q][j];
          if (p.seen && p.t_present < t0) head[q] = j + 1;
          if (p.seen && p.t_present >= t0 && p.t_present <= t1) out.push_back(p);
        end
      end
      out.sort() with (item.t_present);

      foreach (out[i]) begin
        utm_packet p = out[i];
        int k = p.out_class;

        // Class level
        if (k == last_class) begin
          class_bytes += p.length;
        end else begin
          if (last_class >= 0 && class_turn[last_class] < 0) begin
            if (class_linked(env, queues, last_class, p)) class_turn[last_class] = p.t_present;
          end
          class_bytes  = p.length;
          class_others = rivals_linked(env, queues, p);
        end
        if (class_bytes > HighQuantum && class_others && class_credit < 0) begin
          class_credit = p.t_present;
        end

        // Queue level
        if (p.queue == last_queue[k]) begin
          queue_bytes[k] += p.length;
        end else begin
          if (last_queue[k] >= 0 && queue_turn[last_queue[k]] < 0) begin
            if (linked(last_queue[k], p)) queue_turn[last_queue[k]] = p.t_present;
          end
          queue_bytes[k]  = p.length;
          queue_others[k] = siblings_linked(env, queues, p);
        end
        if (queue_bytes[k] > HighQuantum && queue_others[k] && queue_credit[k] < 0) begin
          queue_credit[k] = p.t_present;
        end

        // Waits of the other queues of its class
        foreach (queues[j]) begin
          int q = queues[j];
          if (q == p.queue || !linked(q, p)) run[q] = 0;
          else if (env.shadow.queue_class[q] == k) run[q]++;
          if (p.t_present >= wait_from && run[q] > longest[q]) longest[q] = run[q];
        end
        if (p.t_present >= wait_from) decisions++;

        head[p.queue]++;
        last_class = k;
        last_queue[k] = p.queue;
      end
    endfunction

    // Decision from which every deficit of the listed queues and their
    // classes is known to be within its quantum, or -1
    function longint bounded_from(utm_env env, int queues[$]);
      longint classes_known = 0;
      longint from = 0;
      bit seen_class[NumClasses];
      foreach (queues[i]) begin
        int k = env.shadow.queue_class[queues[i]];
        longint turns = 0;
        if (seen_class[k]) continue;
        seen_class[k] = 1;
        classes_known = latest(classes_known, class_turn[k]);
        foreach (queues[j]) begin
          if (env.shadow.queue_class[queues[j]] == k) turns = latest(turns, queue_turn[queues[j]]);
        end
        from = latest(from, earliest(queue_credit[k], turns));
      end
      return latest(from, earliest(class_credit, classes_known));
    endfunction

    // Closed-loop source for the listed queues, which adds nothing while held
    bit hold;

    task backlog(utm_env env, int queues[$], int depth, int max_length);
      utm_packet open[NumQueues][$];
      while (!env.stop_sources && error_count < error_limit) begin
        foreach (queues[i]) begin
          int q = queues[i];
          utm_packet keep[$];
          foreach (open[q][j]) if (in_block(env, open[q][j])) keep.push_back(open[q][j]);
          open[q] = keep;
          if (!hold && open[q].size() < depth)
            open[q].push_back(env.packet(q, env.rng.range(MinLenBytes, max_length)));
        end
        env.cycles(4);
      end
    endtask

    // Only the listed queues in their classes. A queue bound counts the
    // quantum of every queue mapped to the class, empty or not, so every
    // other queue goes to class 4, which no test traffic uses.
    function utm_config alone(utm_env env, int queues[$]);
      utm_config cfg = env.shadow.copy();
      for (int q = 0; q < NumQueues; q++) cfg.queue_class[q] = 4;
      foreach (queues[i]) cfg.queue_class[queues[i]] = queues[i] >> 3;
      return cfg;
    endfunction

    // Map COMMITs that move queue 0 between classes 0 and 1 while it and
    // queues of classes 0 to 2 stay backlogged and the egress runs. Queue 0
    // has the longest quantum, so the queue it leaves alone in a class has
    // nearly always waited for it, and the queue it joins waits for it
    // afterwards. The quanta never change, so the bounds apply again from the
    // first decision after each walk.
    task map_commit_backlog(utm_env env);
      localparam int Rounds = 8;
      localparam int Observe = 6000;
      localparam int MinWait = 8;
      int members[$] = '{0, 1, 8, 16, 17};
      utm_config cfg;
      env.watchdog = 600_000;
      env.reset();
      env.mac.ready_percent = 70;
      cfg = alone(env, members);
      cfg.queue_quantum[0] = MaxLenBytes;
      cfg.queue_quantum[1] = MinLenBytes;
      cfg.queue_quantum[8] = MinLenBytes;
      cfg.queue_quantum[16] = MaxLenBytes;
      cfg.queue_quantum[17] = MinLenBytes;
      env.configure(cfg);
      fork
        backlog(env, members, 12, 512);
      join_none
      env.cycles(3000);

      for (int round = 0; round < Rounds && error_count < error_limit; round++) begin
        int away = (round % 2 == 0) ? 1 : 0;
        int joined = (away == 1) ? 8 : 1;
        longint t_done;

        // The walk meets queue 0 at a random point of its turn. No packet
        // arrives while the COMMIT is open, because the model forks on every
        // admission that may have used either map.
        env.cycles(env.rng.range(0, 800));
        hold = 1;
        env.wait_sent();
        cfg = env.shadow.copy();
        cfg.queue_class[0] = away;
        env.configure(cfg);
        t_done = cycle;
        hold   = 0;
        env.cycles(Observe);

        scan(env, members, t_done, cycle, t_done);
        note($sformatf(
             "round %0d: queue 0 into class %0d, queue %0d waited up to %0d decisions",
             round,
             away,
             joined,
             longest[joined]
             ));
        if (longest[joined] < MinWait)
          fail($sformatf(
               "round %0d: queue %0d waited at most %0d decisions behind queue 0, under %0d",
               round,
               joined,
               longest[joined],
               MinWait
               ));
      end

      env.stop_sources = 1;
      env.cycles(100);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // COMMITs that lower the quanta of classes 0 and 1 and of both backlogged
    // queues in each, while the egress runs and the deficits stand at up to
    // HighQuantum. One queue of each class drops to 1 to 200 bytes and one
    // class to 64 to 200. Each round goes on until the deficits are known to
    // be within the new quanta from the ports, and then until the queue with
    // the short quantum has waited a while under the bound.
    task quanta_lower_backlog(utm_env env);
      localparam int Rounds = 4;
      localparam int Observe = 3000;
      localparam int Limit = 60_000;
      localparam int MinWait = 8;
      int members[$] = '{0, 1, 8, 9};
      env.watchdog = 800_000;
      env.reset();
      env.mac.ready_percent = 50;
      env.configure(alone(env, members));
      fork
        backlog(env, members, 16, 256);
      join_none

      for (int round = 0; round < Rounds && error_count < error_limit; round++) begin
        utm_config cfg = env.shadow.copy();
        int lowered[2];
        longint t_done;
        longint t_bounded;

        // Long quanta let the deficits grow
        for (int k = 0; k < 2; k++) cfg.klass[k].quantum = HighQuantum;
        foreach (members[i]) cfg.queue_quantum[members[i]] = HighQuantum;
        env.configure(cfg);
        env.cycles(env.rng.range(1500, 4000));

        cfg = env.shadow.copy();
        for (int k = 0; k < 2; k++) begin
          lowered[k] = 8 * k + (round + k) % 2;
          cfg.queue_quantum[lowered[k]] = env.rng.range(1, 200);
          cfg.queue_quantum[lowered[k]^1] = env.rng.range(2048, 4096);
          cfg.klass[k].quantum = (k == round % 2) ? env.rng.range(MinLenBytes, 200) :
              env.rng.range(201, 2000);
        end
        env.configure(cfg);
        t_done = cycle;

        t_bounded = -1;
        while (cycle - t_done < Limit && error_count < error_limit) begin
          env.cycles(1000);
          scan(env, members, t_done, cycle, t_done);
          t_bounded = bounded_from(env, members);
          if (t_bounded >= 0 && cycle - t_bounded >= Observe) break;
        end
        if (t_bounded < 0) begin
          fail($sformatf(
               "round %0d: the deficits were not known to be within their quanta %0d cycles after the COMMIT",
               round,
               Limit
               ));
          break;
        end

        scan(env, members, t_done, cycle, t_bounded);
        note($sformatf(
             {
               "round %0d: queues %0d and %0d at %0d and %0d bytes, classes 0 and 1 at %0d and %0d, ",
               "deficits within from %0d cycles after the COMMIT, then %0d decisions with ",
               "waits of queues %0d and %0d up to %0d and %0d"
             },
             round,
             lowered[0],
             lowered[1],
             cfg.queue_quantum[lowered[0]],
             cfg.queue_quantum[lowered[1]],
             cfg.klass[0].quantum,
             cfg.klass[1].quantum,
             t_bounded - t_done,
             decisions,
             lowered[0],
             lowered[1],
             longest[lowered[0]],
             longest[lowered[1]]
             ));
        for (int k = 0; k < 2; k++) begin
          if (longest[lowered[k]] < MinWait)
            fail($sformatf(
                 "round %0d: queue %0d waited at most %0d decisions once the bounds applied",
                 round,
                 lowered[k],
                 longest[lowered[k]]
                 ));
        end
      end

      env.stop_sources = 1;
      env.cycles(100);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  string progress_names[$] = '{"map_commit_backlog", "quanta_lower_backlog"};

  function automatic bit progress_test_known(string name);
    foreach (progress_names[i]) if (progress_names[i] == name) return 1;
    return 0;
  endfunction

  task automatic run_progress_test(utm_env env, string name);
    utm_progress_tests tests = new();
    case (name)
      "map_commit_backlog": tests.map_commit_backlog(env);
      "quanta_lower_backlog": tests.quanta_lower_backlog(env);
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
endpackage
