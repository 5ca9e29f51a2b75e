// Top-level tests of the link limit behind length errors and of the decision window across refused pops and runs
package utm_link_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;
  import utm_test_pkg::answer_t;
  import utm_test_pkg::answer_log;
  import utm_test_pkg::refused_log;
  import utm_test_pkg::log_queue_events;

  localparam int LinkVideoClass = 5;
  localparam int LinkVideoQueue = 40;

  class utm_link_tests;
    int late_links;
    int early_links;
    int unplaced_reads;
    int worst_delay;
    int checked_links;
    int worst_limit;

    // Link row of the Timing relations, with no run under way and the egress
    // idle: 24 cycles after the last beat, and 5 more for each of the 16
    // packets that reached admission just before it that carried fewer than
    // four beats or was discarded for a length error
    function int link_limit(utm_env env, utm_packet p);
      int counted = 0;
      int short_packets = 0;
      int at = env.model.epoch_packets.size() - 1;
      while (at >= 0 && env.model.epoch_packets[at] != p.id) at--;
      for (int i = at - 1; i >= 0 && counted < LinkWindow; i--) begin
        utm_packet x = env.model.packets[env.model.epoch_packets[i]];
        if (!x.length_valid()) continue;
        counted++;
        if (x.beats < 4 || x.error != LenOk) short_packets++;
      end
      return LinkIdle + LinkPerShort * short_packets;
    endfunction

    // Helpers
    task settle(utm_env env, int quiet = 200);
      env.wait_sent();
      env.cycles(quiet);
      env.model.flush(cycle);
    endtask

    task wait_finished(utm_env env, utm_packet p, int limit = 100_000);
      for (int i = 0; i < limit && error_count < error_limit; i++) begin
        if (p.finished) return;
        env.cycles(1);
      end
      fail($sformatf("%s has not arrived after %0d cycles", p.describe(), limit));
    endtask

    // ENQ_LO read with its access phase in a chosen cycle. The host drives the
    // setup phase right after an edge, so the wait ends two cycles ahead.
    task read_enqueue_at(utm_env env, int q, longint access, output longint value, output longint phase,
                         output longint t_end);
      int data;
      bit error;
      env.counter_lock.get();
      env.apb.lock.get();
      while (cycle < access - 2) @(posedge env.ctrl.clk);
      env.apb.access(0, RegCounterBase + RegCounterStride * q, 0, 4'h0, data, error, 0);
      env.apb.lock.put();
      env.counter_lock.put();
      if (error) fail($sformatf("ENQ_LO of queue %0d ends with PSLVERR", q));
      value = longint'(unsigned'(data));
      phase = env.apb.access_phase;
      t_end = env.apb.access_end;
    endtask

    // One read of the queue of train[index] at the cycle after its limit. Every
    // good packet of that queue whose limit has passed must be counted, and none
    // whose last beat came after the read.
    task check_link(utm_env env, const ref utm_packet train[$], input int index, longint base, bit exact);
      utm_packet p = train[index];
      int limit = link_limit(env, p);
      longint due = p.t_last + limit + 1;
      longint value;
      longint phase;
      longint t_end;
      longint low = base;
      longint high = base;
      if (limit > worst_limit) worst_limit = limit;
      read_enqueue_at(env, p.queue, due, value, phase, t_end);
      if (phase != due) begin
        unplaced_reads++;
        if (phase - due > worst_delay) worst_delay = int'(phase - due);
        if (exact && unplaced_reads <= 3)
          fail($sformatf("the read for %s has its access phase in cycle %0d, not %0d", p.describe(), phase, due));
      end
      foreach (train[j]) begin
        if (train[j].error != LenOk || train[j].queue != p.queue || !train[j].finished) continue;
        if (train[j].t_last + link_limit(env, train[j]) < phase) low++;
        if (train[j].t_last < t_end) high++;
      end
      checked_links++;
      if (value < low) begin
        late_links++;
        if (late_links <= 3)
          fail($sformatf("%s is not linked %0d cycles after its last beat: ENQ of queue %0d reads %0d, not %0d",
                         p.describe(), limit, p.queue, value, low));
      end else if (value > high) begin
        early_links++;
        if (early_links <= 3)
          fail($sformatf("ENQ of queue %0d reads %0d in cycle %0d, over the %0d packets that had arrived",
                         p.queue, value, phase, high));
      end
    endtask

    function void report_links(string what, bit exact);
      note($sformatf({"%s: %0d links checked against a limit of up to %0d cycles, %0d late, %0d reads off their ",
                      "cycle by up to %0d"}, what, checked_links, worst_limit, late_links, unplaced_reads,
                     worst_delay));
      if (late_links > 3) fail($sformatf("%s: %0d links in all came after their limit", what, late_links));
      if (early_links > 3) fail($sformatf("%s: %0d reads in all counted a packet before its last beat", what,
                                          early_links));
      if (exact && unplaced_reads > 3) fail($sformatf("%s: %0d reads in all missed their cycle", what, unplaced_reads));
      if (checked_links == 0) fail($sformatf("%s: no link was checked", what));
    endfunction

    // The limits above took every good packet as linked, every length error
    // that reached admission as discarded, and no run
    function void check_train_outcomes(utm_env env, const ref utm_packet train[$]);
      utm_state st = env.model.branches[0];
      foreach (train[i]) begin
        if (!train[i].decided) fail($sformatf("the model never decided %s", train[i].describe()));
        else if (train[i].error == LenOk && st.status[train[i].id] != StAdmitted)
          fail($sformatf("the model does not admit %s, so its link check was void", train[i].describe()));
        else if (train[i].error != LenOk && train[i].length_valid() && st.status[train[i].id] != StDiscarded)
          fail($sformatf("the model does not discard %s, so the link limits behind it were wrong",
                         train[i].describe()));
        else if (train[i].victim_count > 0)
          fail($sformatf("%s started a run, so the link limit did not apply", train[i].describe()));
      end
    endfunction

    // Fifteen one-beat packets with TLAST on their first beat, then a 64-byte
    // packet, with the egress paused and no COMMIT. A second read at another
    // offset in each trial brackets the link cycle for the report.
    task link_error_burst(utm_env env);
      localparam int Trials = 48;
      localparam int Errors = 15;
      int latest_missing = 0;
      int earliest_counted = 1_000_000;
      env.watchdog = 400_000;
      env.reset();
      env.pause.value = 8'hFF;
      env.cycles(8);
      for (int i = 0; i < Trials && error_count < error_limit; i++) begin
        utm_packet train[$];
        utm_packet good;
        int q = env.rng.range(0, NumQueues - 1);
        int offset = (i < 24) ? 4 + 2 * i : 26 + i;
        int limit;
        longint base;
        longint value;
        longint phase;
        longint t_end;
        env.model.flush(cycle);
        base = env.model.branches[0].enqueued[q];
        for (int j = 0; j < Errors; j++) begin
          int declared = (i % 2 == 0) ? MinLenBytes : env.rng.range(MinLenBytes, 1518);
          utm_packet e = env.packet((i % 3 == 0) ? q : env.rng.range(0, NumQueues - 1), declared, LenLastEarly);
          e.beats = 1;
          train.push_back(e);
        end
        good = env.packet(q, MinLenBytes);
        train.push_back(good);
        wait_finished(env, good);
        limit = link_limit(env, good);

        // Bracketing read before or after the check, never on top of it
        if (offset < limit - 2) begin
          read_enqueue_at(env, q, good.t_last + offset, value, phase, t_end);
          if (value == base + 1 && phase - good.t_last < earliest_counted) earliest_counted = phase - good.t_last;
          if (value == base && phase - good.t_last > latest_missing) latest_missing = phase - good.t_last;
        end
        check_link(env, train, Errors, base, 1);
        if (offset > limit + 4) begin
          read_enqueue_at(env, q, good.t_last + offset, value, phase, t_end);
          if (value == base + 1 && phase - good.t_last < earliest_counted) earliest_counted = phase - good.t_last;
          if (value == base && phase - good.t_last > latest_missing) latest_missing = phase - good.t_last;
        end
        settle(env, 80);
        check_train_outcomes(env, train);
        if (i % 8 == 7) env.check_registers(0);
      end
      note($sformatf("link after the burst: a read %0d cycles after the last beat missed it, one %0d cycles after counted it",
                     latest_missing, earliest_counted));
      report_links("error burst", 1);
      env.pause.value = 8'h00;
      env.wait_drained();
      env.check_registers();
    endtask

    // A short packet with a length error, of a kind chosen at random
    function utm_packet error_packet(utm_env env);
      int q = env.rng.range(0, NumQueues - 1);
      utm_packet p;
      case (env.rng.range(0, 4))
        0: begin
          p = env.packet(q, env.rng.range(MinLenBytes, 1518), LenLastEarly);
          p.beats = env.rng.range(1, 3);
        end
        1: p = env.packet(q, env.rng.range(1, MinLenBytes - 1), LenShort);
        2: begin
          p = env.packet(q, env.rng.range(MaxLenBytes + 1, 16383), LenLong);
          p.beats = env.rng.range(1, 3);
        end
        3: p = env.packet(q, env.rng.range(MinLenBytes, 80), LenBadKeep);
        default: p = env.packet(q, MinLenBytes, LenLastLate);
      endcase
      return p;
    endfunction

    function int good_length(utm_env env);
      int pick = env.rng.range(0, 19);
      if (pick < 8) return MinLenBytes;
      if (pick < 14) return env.rng.range(MinLenBytes + 1, 256);
      if (pick < 19) return env.rng.range(257, 1518);
      return env.rng.range(1519, MaxLenBytes);
    endfunction

    // Reads of the good packets in the order of their limits. Two limits
    // closer than one read put the later read a few cycles past its cycle,
    // which still bounds that link, only less tightly.
    task read_train(utm_env env, const ref utm_packet train[$], input longint base[NumQueues]);
      bit read[int];
      int left = 0;
      longint start = cycle;
      foreach (train[i]) if (train[i].error == LenOk) left++;
      while (left > 0 && error_count < error_limit) begin
        int next = -1;
        longint next_due = Never;
        foreach (train[i]) begin
          longint due;
          if (train[i].error != LenOk || !train[i].finished || read.exists(i)) continue;
          due = train[i].t_last + link_limit(env, train[i]) + 1;
          if (due < next_due) begin
            next = i;
            next_due = due;
          end
        end
        if (next < 0 || cycle < next_due - 2) begin
          if (cycle - start > 200_000) begin
            fail("the train never finished");
            return;
          end
          env.cycles(1);
          continue;
        end
        check_link(env, train, next, base[train[next].queue], 0);
        read[next] = 1;
        left--;
      end
    endtask

    // Random trains of short length errors among good packets of random sizes
    // and queues, with the egress paused and every link read at its limit
    task link_error_train(utm_env env);
      localparam int Segments = 6;
      localparam int PerSegment = 60;
      localparam int CellBudget = 400;
      env.watchdog = 1_500_000;
      env.reset();
      for (int s = 0; s < Segments && error_count < error_limit; s++) begin
        utm_packet train[$];
        longint base[NumQueues];
        int cells = 0;
        int run = (s % 3 == 0) ? 15 : 0;
        env.pause.value = 8'hFF;
        env.ingress.gap_percent = (s % 4 == 3) ? 20 : 0;
        env.cycles(8);
        env.model.flush(cycle);
        foreach (base[q]) base[q] = env.model.branches[0].enqueued[q];

        // Some segments open with a burst of one-beat errors
        for (int i = 0; i < PerSegment; i++) begin
          if (run > 0 || env.rng.chance(55)) begin
            utm_packet e;
            if (run > 0) begin
              e = env.packet(env.rng.range(0, NumQueues - 1), MinLenBytes, LenLastEarly);
              e.beats = 1;
              run--;
            end else e = error_packet(env);
            train.push_back(e);
          end else begin
            int length = good_length(env);
            if (cells + cells_of_length(length) > CellBudget) length = MinLenBytes;
            cells += cells_of_length(length);
            train.push_back(env.packet(env.rng.range(0, NumQueues - 1), length));
          end
        end
        read_train(env, train, base);
        settle(env, 100);
        check_train_outcomes(env, train);
        env.check_registers(0);
        env.pause.value = 8'h00;
        env.wait_drained();
        env.check_registers();
      end
      env.ingress.gap_percent = 0;
      report_links("error trains", 0);
    endtask

    // Scheduling decision row of the Timing relations
    localparam int DecisionLimit = 8;
    localparam int PresentLimit = 8;
    localparam int RefusalCost = 5;

    // Class 1 holds a narrow queue and a wide one that no pop slack fits,
    // inside its reserve, and class 0 is the only victim class. Class 1 and
    // video take turns, so that class 1 is chosen often during the storm.
    localparam int Narrow = 8;
    localparam int Wide = 9;
    localparam int Shared = 100;
    localparam int Victims = 60;
    localparam int Storm = 56;

    int decisions_checked;
    int decisions_with_slack;
    int decisions_behind;
    int decisions_with_credit;
    int decisions_skipped;
    int late_decisions;
    int worst_without_slack;
    int worst_with_slack;
    int worst_beyond_allowance = -1_000_000;

    // First cycle in which dequeue asks for the packet after prev, once the
    // unsent beats of prev fall to LOOKAHEAD
    function longint request_after(utm_packet prev, int lookahead);
      int beats = beats_of_length(prev.length);
      return (beats <= lookahead) ? prev.t_present : prev.t_present + beats - lookahead - 1;
    endfunction

    function longint unpaused_from(utm_env env, int k, longint t);
      while (t < cycle && env.model.pause_rx_history[k][t%HistoryDepth]) t++;
      return t;
    endfunction

    // A slack may be open from the cycle before a video decision can start
    // until its run can have ended
    function bit slack_may_be_open(const ref utm_packet video[$], input longint t0, longint t1);
      foreach (video[i]) begin
        longint open = video[i].t_first - 1;
        longint close = video[i].decide_high + DecideSlack + 2 * video[i].victim_count;
        if (open <= t1 && close >= t0) return 1;
      end
      return 0;
    endfunction

    function longint slack_end(const ref utm_packet video[$]);
      longint close = -1;
      foreach (video[i]) close = max2(close, video[i].decide_high + DecideSlack + 2 * video[i].victim_count);
      return close;
    endfunction

    // Queues below video that a pop could be refused for between t0 and t1:
    // unpaused for a cycle and holding a packet that had not left by t0
    function int refusable_queues(utm_env env, const ref utm_packet lower[$], input longint t0, longint t1);
      bit seen[int];
      foreach (lower[i]) begin
        int k = env.model.ingress_config().queue_class[lower[i].queue];
        if (seen.exists(lower[i].queue) || k >= LinkVideoClass || env.model.ingress_config().klass[k].lossless)
          continue;
        if (lower[i].seen && lower[i].t_present < t0) continue;
        if (env.model.paused_throughout(k, t0, t1)) continue;
        seen[lower[i].queue] = 1;
      end
      return seen.size();
    endfunction

    // Every packet from the request to its first beat. A refused pop keeps its
    // queue out until a pop is accepted, and video is never refused, so while a
    // video packet is linked each lower queue is refused at most once per decision.
    function void check_decisions(utm_env env, const ref utm_packet lower[$], const ref utm_packet video[$],
                                  input longint from, longint last_cycle, int lookahead);
      utm_packet out[$];
      foreach (lower[i]) if (lower[i].seen && lower[i].t_present >= from && lower[i].t_present < last_cycle)
        out.push_back(lower[i]);
      foreach (video[i]) if (video[i].seen && video[i].t_present >= from && video[i].t_present < last_cycle)
        out.push_back(video[i]);
      out.sort() with (item.t_present);

      foreach (out[i]) begin
        longint request;
        longint limit;
        bit eligible = 0;
        bit video_linked = 0;
        bit slack;
        bit classes[NumClasses];
        bit queues[NumQueues];
        int refusals = 0;
        int credits;
        int wait_cycles;
        if (i == 0) request = unpaused_from(env, LinkVideoClass, from);
        else request = request_after(out[i-1], lookahead);

        // Members linked and unpaused from the request to the first beat
        foreach (classes[k]) classes[k] = 0;
        foreach (queues[q]) queues[q] = 0;
        for (int j = i; j < out.size(); j++) begin
          if (out[j].t_last + LinkMax >= request ||
              !env.model.unpaused_throughout(out[j].out_class, request, out[i].t_present))
            continue;
          eligible = 1;
          classes[out[j].out_class] = 1;
          if (out[j].out_class == out[i].out_class) queues[out[j].queue] = 1;
          if (out[j].out_class == LinkVideoClass) video_linked = 1;
        end

        // Every decision moves the deficits, whether its window is checked or not
        credits = env.model.deficits.decide(out[i].out_class, out[i].queue, out[i].length, classes, queues,
                                            env.model.egress);
        if (i > 0 && out[i].t_present == out[i-1].t_out_last + 1) begin
          decisions_behind++;
          continue;
        end
        slack = slack_may_be_open(video, request, out[i].t_present);
        if (!eligible || (slack && !video_linked)) begin
          decisions_skipped++;
          continue;
        end
        if (credits > 0) decisions_with_credit++;

        if (slack) refusals = refusable_queues(env, lower, request, out[i].t_present);
        limit = request + DecisionLimit + PresentLimit + RefusalCost * refusals + credits;
        wait_cycles = int'(out[i].t_present - request);
        decisions_checked++;
        if (wait_cycles - (limit - request - DecisionLimit - PresentLimit) > worst_beyond_allowance)
          worst_beyond_allowance = wait_cycles - int'(limit - request - DecisionLimit - PresentLimit);
        if (slack) begin
          decisions_with_slack++;
          if (wait_cycles > worst_with_slack) worst_with_slack = wait_cycles;
        end else if (wait_cycles > worst_without_slack) worst_without_slack = wait_cycles;
        if (out[i].t_present > limit) begin
          late_decisions++;
          if (late_decisions <= 3)
            fail($sformatf("%s is presented %0d cycles after the request in cycle %0d, over %0d with %0d refusable queues and %0d credit cycles, slacks closed from cycle %0d%s",
                           out[i].describe(), wait_cycles, request, limit - request, refusals, credits, slack_end(video),
                           (i == 0) ? "" : $sformatf(", behind %s presented in cycle %0d with its last beat in %0d",
                                                     out[i-1].describe(), out[i-1].t_present, out[i-1].t_out_last)));
        end
      end
    endfunction

    task storm_round(utm_env env, int round, int lookahead);
      utm_config cfg;
      utm_packet lower[$];
      utm_packet video[$];
      utm_packet storm[$];
      longint from;
      longint last_cycle;
      int unsigned refused_before = refused_pops;
      env.reset();
      cfg = env.shadow.copy();
      cfg.lookahead = lookahead;
      cfg.klass[0].reserve = 0;
      cfg.klass[0].alpha = AlphaMax;
      cfg.klass[1].reserve = 200;
      for (int q = 10; q < 16; q++) cfg.queue_class[q] = 2;
      cfg.queue_quantum[Narrow] = MinLenBytes;
      cfg.queue_quantum[Wide] = 16384;
      cfg.klass[1].quantum = MinLenBytes;
      cfg.klass[LinkVideoClass].quantum = MinLenBytes;
      cfg.klass[4].reserve = 0;
      cfg.klass[4].reserve = NumCells - Shared - cfg.reserved_total();
      env.configure(cfg);
      env.mac.set_rate(0);
      env.mac.ready_percent = 100;
      env.pause.value = 8'hFF;
      env.cycles(4);

      // Backlog, victims, then video up to the last shared cell
      for (int i = 0; i < 40; i++) lower.push_back(env.packet(Narrow, MinLenBytes));
      for (int i = 0; i < 2; i++) lower.push_back(env.packet(Wide, MaxLenBytes));
      for (int i = 0; i < Victims; i++) lower.push_back(env.packet(i % 8, MinLenBytes));
      settle(env, 100);
      while (utm_test_pkg::free_now(env) > 0 && error_count < error_limit) begin
        video.push_back(env.packet(LinkVideoQueue + env.rng.range(0, 7), MinLenBytes));
        if (utm_test_pkg::free_now(env) <= 0) settle(env, 50);
      end
      env.check_registers(0);

      // Storm, with video and class 1 let out once the runs have begun
      for (int i = 0; i < Storm; i++) begin
        utm_packet p = env.packet(LinkVideoQueue + i % 8, MinLenBytes);
        storm.push_back(p);
        video.push_back(p);
      end
      while (!storm[2].started && error_count < error_limit) env.cycles(1);
      from = cycle;
      env.pause.value = 8'hDD;
      while (!storm[Storm-1].finished && error_count < error_limit) env.cycles(1);
      env.wait_drained(300);
      last_cycle = cycle;
      env.pause.value = 8'hFF;

      foreach (storm[i]) if (!storm[i].decided) fail($sformatf("%s was never decided", storm[i].describe()));
      check_decisions(env, lower, video, from, last_cycle, lookahead);
      note($sformatf("round %0d, LOOKAHEAD %0d: %0d pops refused at the queue manager", round, lookahead,
                     refused_pops - refused_before));
      if (refused_pops == refused_before) fail($sformatf("round %0d refused no pop", round));
      env.pause.value = 8'h00;
      env.wait_drained();
      env.check_registers();
    endtask

    // Video storms that refuse pops of class 1 while it is scheduled beside video
    task refused_pop_decision(utm_env env);
      int lookaheads[3] = '{0, 4, 0};
      env.watchdog = 600_000;
      foreach (lookaheads[r]) begin
        if (error_count >= error_limit) break;
        storm_round(env, r, lookaheads[r]);
      end
      note($sformatf({"%0d first beats checked, %0d of them while a slack may have been open, %0d right behind ",
                      "the packet before, %0d with no class or, in a slack, no video linked at the request, ",
                      "%0d with credit cycles (worst %0d, %0d chosen out of turn); ",
                      "worst %0d cycles from the request without a slack and %0d with one, ",
                      "%0d after the refusal and credit allowances"},
                     decisions_checked, decisions_with_slack, decisions_behind, decisions_skipped,
                     decisions_with_credit, env.model.deficits.worst_credit_cycles, env.model.deficits.out_of_turn,
                     worst_without_slack, worst_with_slack, worst_beyond_allowance));
      if (late_decisions > 3) fail($sformatf("%0d first beats in all came after their limit", late_decisions));
      if (decisions_with_slack == 0) fail("no decision was checked while a slack may have been open");
    endtask

    // Class 0 holds one queue of 64-byte packets and is the only class let
    // out, while video arrivals evict runs from the tail of that queue
    localparam int OwnQueue = 0;
    localparam int OwnBacklog = 950;
    localparam int OwnWatch = 600;

    int beats_checked;
    int beats_late;
    int beats_worst;
    int beats_worst_limit;
    string beats_worst_text;
    int round_checked;
    int round_late;
    int round_worst;
    int round_worst_limit;

    // The slack is zero only between taking an arrival's request and its
    // decision, and elsewhere in these runs it is far above the one cell of a
    // class 0 head packet. We allow one refused pop for each arrival whose
    // decision may fall in the window, and keep the window of an arrival that
    // the model has not decided yet open.
    function int own_refusals(const ref utm_packet storm[$], input longint t0, longint t1);
      int count = 0;
      foreach (storm[i]) begin
        longint open;
        longint close;
        if (!storm[i].started) continue;
        open = storm[i].t_first - 1;
        close = storm[i].decided ? storm[i].decide_high : Never;
        if (open <= t1 && close >= t0) count++;
      end
      return count;
    endfunction

    // One class 0 first beat against the Scheduling decision row, given its
    // request and the credit cycles and refusable pops of its window
    function void first_beat_check(int round, utm_packet p, utm_packet prev, longint request, int credits,
                                   int refusals);
      longint limit = request + DecisionLimit + credits + RefusalCost * refusals;
      int wait_cycles = int'(p.t_present - request);
      string message;
      if (prev != null) begin
        if (!prev.done) fail($sformatf("%s is presented before the last beat of %s", p.describe(), prev.describe()));
        limit = max2(limit, prev.t_out_last);
      end
      limit += PresentLimit;

      round_checked++;
      beats_checked++;
      if (wait_cycles > round_worst) begin
        round_worst = wait_cycles;
        round_worst_limit = int'(limit - request);
      end
      if (wait_cycles > beats_worst) begin
        beats_worst = wait_cycles;
        beats_worst_limit = int'(limit - request);
        beats_worst_text = $sformatf("round %0d, %s with its request in cycle %0d", round, p.describe(), request);
      end
      if (p.t_present > limit) begin
        round_late++;
        beats_late++;
        message = $sformatf("round %0d: %s is presented %0d cycles after the request in cycle %0d, over %0d (%0d credit cycles, %0d refusable pops)",
                            round, p.describe(), wait_cycles, request, limit - request, credits, refusals);
        if (beats_late <= 3) fail(message);
        else note(message);
      end
    endfunction

    function void own_check(utm_env env, int round, utm_packet p, utm_packet prev, const ref utm_packet storm[$],
                            input longint from);
      bit classes[NumClasses];
      bit queues[NumQueues];
      longint request;
      int credits;
      foreach (classes[k]) classes[k] = (k == 0);
      foreach (queues[q]) queues[q] = (q == OwnQueue);
      credits = env.model.deficits.decide(0, OwnQueue, p.length, classes, queues, env.model.egress);
      if (prev == null) request = unpaused_from(env, 0, from);
      else request = request_after(prev, 0);
      first_beat_check(round, p, prev, request, credits, own_refusals(storm, request, p.t_present));
    endfunction

    // Class 0 packets in queue order as they come out, passing over those
    // that were dropped or evicted. The queue is FIFO and the victims come
    // from its tail, so the cursor only waits at a packet still linked.
    function void own_poll(utm_env env, int round, const ref utm_packet lower[$], const ref utm_packet storm[$],
                           input longint from, longint stop, inout int next, inout utm_packet prev);
      utm_state st = env.model.branches[0];
      while (next < lower.size()) begin
        utm_packet p = lower[next];
        if (p.seen) begin
          if (p.t_present >= stop) return;
          if (p.t_present < from) fail($sformatf("%s left while class 0 was paused", p.describe()));
          else own_check(env, round, p, prev, storm, from);
          prev = p;
        end else if (st.status[p.id] == StAdmitted || st.status[p.id] == StUndecided) return;
        next++;
      end
    endfunction

    task own_queue_round(utm_env env, int round, int length, int arrivals, int spacing);
      utm_config cfg;
      utm_packet lower[$];
      utm_packet storm[$];
      utm_packet prev;
      bit announced[$];
      longint from;
      longint last_cycle;
      int next = 0;
      int presented = 0;
      string victims = "";
      round_checked = 0;
      round_late = 0;
      round_worst = 0;
      round_worst_limit = 0;
      env.reset();
      cfg = env.shadow.copy();
      cfg.lookahead = 0;
      cfg.port_shaped = 0;
      cfg.klass[0].shaped = 0;
      cfg.klass[0].reserve = 0;
      cfg.klass[0].alpha = AlphaMax;
      env.configure(cfg);
      env.mac.set_rate(0);
      env.mac.ready_percent = 100;
      env.pause.value = 8'hFF;
      env.cycles(4);

      // Class 0 backlog, then video up to the last free cell
      for (int i = 0; i < OwnBacklog; i++) lower.push_back(env.packet(OwnQueue, MinLenBytes));
      settle(env, 100);
      while (utm_test_pkg::free_now(env) > 0 && error_count < error_limit) begin
        void'(env.packet(LinkVideoQueue + env.rng.range(0, 7), MinLenBytes));
        if (utm_test_pkg::free_now(env) <= 0) settle(env, 50);
      end
      env.check_registers(0);
      note($sformatf("own queue round %0d: class 0 holds %0d cells, video %0d, free space %0d", round,
                     env.model.branches[0].occupancy[0], env.model.branches[0].occupancy[LinkVideoClass],
                     utm_test_pkg::free_now(env)));
      if (env.model.branches[0].occupancy[0] < arrivals * cells_of_length(length) + 300)
        fail($sformatf("round %0d: class 0 holds too few cells for its head to stay clear of the runs", round));

      // Class 0 let out in the cycle the first arrival starts
      from = cycle;
      env.pause.value = 8'hFE;
      for (int i = 0; i < arrivals; i++) begin
        utm_packet p = env.packet(LinkVideoQueue + i % 8, length);
        p.gap_before = (i == 0) ? 0 : spacing;
        storm.push_back(p);
        announced.push_back(0);
      end
      last_cycle = Never;
      while (error_count < error_limit) begin
        env.cycles(1);
        own_poll(env, round, lower, storm, from, Never, next, prev);
        foreach (storm[i])
          if (storm[i].decided && !announced[i]) begin
            note($sformatf("own queue round %0d: %s decided in %0d..%0d with %0d victims", round,
                           storm[i].describe(), storm[i].decide_low, storm[i].decide_high, storm[i].victim_count));
            announced[i] = 1;
          end
        if (last_cycle == Never && storm[arrivals-1].finished) last_cycle = cycle + OwnWatch;
        if (cycle >= last_cycle) break;
      end
      env.pause.value = 8'hFF;
      env.wait_drained(300);
      own_poll(env, round, lower, storm, from, last_cycle, next, prev);

      // Every first beat of the window was checked, and every run happened
      foreach (lower[i]) if (lower[i].seen && lower[i].t_present >= from && lower[i].t_present < last_cycle)
        presented++;
      if (presented != round_checked)
        fail($sformatf("round %0d: %0d class 0 packets came out, but %0d were checked", round, presented,
                       round_checked));
      foreach (storm[i]) begin
        if (!storm[i].decided || !storm[i].admitted || storm[i].victim_count == 0)
          fail($sformatf("round %0d: %s was not admitted by a run", round, storm[i].describe()));
        victims = {victims, (i == 0) ? "" : ", ", $sformatf("%0d", storm[i].victim_count)};
      end
      note($sformatf("own queue round %0d: %0d arrivals of %0d bytes %0d cycles apart with %s victims, %0d class 0 first beats, %0d late, worst %0d cycles from the request against %0d",
                     round, arrivals, length, spacing, victims, round_checked, round_late, round_worst,
                     round_worst_limit));
      env.pause.value = 8'h00;
      env.wait_drained();
      env.check_registers();
    endtask

    // Pushout runs that evict from the one queue the scheduler can pop
    task pushout_own_queue(utm_env env);
      env.watchdog = 400_000;
      own_queue_round(env, 0, MaxLenBytes, 1, 0);
      if (error_count < error_limit) own_queue_round(env, 1, 20 * CellBytes, 4, 40);
      if (error_count < error_limit) own_queue_round(env, 2, MaxLenBytes, 3, 0);
      note($sformatf("own queue: %0d first beats checked, %0d late, worst %0d cycles from the request against %0d (%s)",
                     beats_checked, beats_late, beats_worst, beats_worst_limit, beats_worst_text));
      if (beats_late > 3) fail($sformatf("%0d class 0 first beats in all came after their limit", beats_late));
      if (beats_checked == 0) fail("no class 0 first beat was checked");
    endtask

    // Every class 0 queue of the reset map holds one to three 64-byte packets,
    // and class 1 holds evictable space that no pop takes, so the slack of a
    // run stays above the cells of class 0 and refuses no class 0 pop after
    // the decision. A video arrival then evicts from the class 0 tails in turn
    // while class 0 is let out around its first beat.
    localparam int PickQueues = 8;
    localparam int PickShared = 160;
    localparam int PickFillerQueue = 8;
    localparam int PickFillers = 6;
    localparam int PickFillerLength = 8 * CellBytes;
    localparam int PickLead = 20;
    localparam int PickWatch = 3000;
    localparam int PickQuiet = 100;
    localparam int PickSlackLow = 1;
    localparam int RunFirst = 3;
    localparam int RunFurther = 2;

    int picks_emptied;
    int picks_in_slack;
    int picks_unexplained;
    int runs_checked;
    int runs_late;
    int run_worst;
    int run_worst_limit;
    int offsets_seen[int];

    // Class 0 queues whose last packet an eviction may take between t0 and
    // t1 in some branch of the model, among those that the queue round robin
    // visits from the turn holder up to the chosen queue. A packet ahead of
    // the victim that is not evicted and whose request comes after the
    // eviction window keeps its queue from running empty.
    function int emptying_queues(utm_env env, const ref utm_packet lower[$], const ref longint requests[int],
                                 input longint t0, longint t1, int turn, int chosen);
      bit visited[int];
      bit queues[int];
      for (int q = turn; q != chosen; q = (q + 1) % PickQueues) visited[q] = 1;
      foreach (env.model.branches[b]) begin
        utm_state st = env.model.branches[b];
        foreach (lower[i]) begin
          longint t_min;
          longint t_max;
          bit last = 1;
          if (st.status[lower[i].id] != StEvicted || !visited.exists(lower[i].queue) ||
              queues.exists(lower[i].queue))
            continue;
          env.model.eviction_window(st, lower[i].id, t_min, t_max);
          if (t_max < t0 || t_min > t1) continue;
          for (int j = 0; j < i; j++)
            if (lower[j].queue == lower[i].queue && st.status[lower[j].id] != StEvicted &&
                !(requests.exists(lower[j].id) && requests[lower[j].id] <= t_max))
              last = 0;
          if (last) queues[lower[i].queue] = 1;
        end
      end
      return queues.num();
    endfunction

    // Refused pops that the queue manager took between t0 and t1, with two
    // cycles either side for the monitor's count of cycles
    function int refused_between(longint t0, longint t1);
      int count = 0;
      foreach (refused_log[r]) if (refused_log[r].taken >= t0 - 2 && refused_log[r].taken <= t1 + 2) count++;
      return count;
    endfunction

    // Class 0 first beats in the order they came out. A queue counts for the
    // credit while a later packet of it still waits, and a queue whose packet
    // was evicted in the window is left out, which can only raise the credit
    // cycles that the model counts. The queue served last keeps the turn, and
    // queue 0 holds it after reset. At LOOKAHEAD 0 dequeue asks again once the
    // last beat of the packet before is accepted.
    //
    // The row counts refused pops, which the ports do not show. We allow the
    // smaller of the pops that the model says may be refused in the window
    // and the pops that the queue manager refused there, so the model gives
    // the most there can be and the monitor the number there were.
    function void pick_first_beats(utm_env env, int round, const ref utm_packet lower[$],
                                   const ref utm_packet storm[$], input longint from, longint last_cycle,
                                   ref longint requests[int], output int allowed, output int seen);
      utm_packet out[$];
      allowed = 0;
      seen = 0;
      foreach (lower[i]) begin
        if (!lower[i].seen) continue;
        if (lower[i].t_present < from) fail($sformatf("%s left while class 0 was paused", lower[i].describe()));
        else if (lower[i].t_present < last_cycle) out.push_back(lower[i]);
      end
      out.sort() with (item.t_present);
      foreach (out[i]) requests[out[i].id] = (i == 0) ? unpaused_from(env, 0, from) : out[i-1].t_out_last;

      foreach (out[i]) begin
        bit classes[NumClasses];
        bit queues[NumQueues];
        longint request = requests[out[i].id];
        int credits;
        int refusable;
        int refused;
        foreach (classes[k]) classes[k] = (k == 0);
        foreach (queues[q]) queues[q] = (q == out[i].queue);
        for (int j = i + 1; j < out.size(); j++) queues[out[j].queue] = 1;
        credits = env.model.deficits.decide(0, out[i].queue, out[i].length, classes, queues, env.model.egress);
        refusable = own_refusals(storm, request, out[i].t_present) +
            emptying_queues(env, lower, requests, request, out[i].t_present, (i == 0) ? 0 : out[i-1].queue,
                            out[i].queue);
        refused = refused_between(request, out[i].t_present);
        allowed += refusable;
        seen += refused;
        first_beat_check(round, out[i], (i == 0) ? null : out[i-1], request, credits,
                         (refused < refusable) ? refused : refusable);
      end
      if (out.size() == 0) fail($sformatf("round %0d: no class 0 packet came out", round));
    endfunction

    // Pushout run row against the answer that the bound monitor saw. A pop
    // that may take a chosen packet during the run costs one more victim step.
    function void pick_run_check(utm_env env, int round, utm_packet video, const ref utm_packet lower[$],
                                 output string text);
      utm_state st = env.model.branches[0];
      answer_t answer;
      int victims;
      int pops = 0;
      int limit;
      text = "";
      if (answer_log.size() != 1) begin
        fail($sformatf("round %0d: the monitor saw %0d admission answers after the arrival, not one", round,
                       answer_log.size()));
        return;
      end
      answer = answer_log[0];
      victims = st.run_length.exists(video.id) ? st.run_length[video.id] : 0;
      if (victims == 0) return;
      foreach (lower[i])
        if (lower[i].seen && lower[i].choose_low <= answer.answer + 1 && lower[i].t_present >= answer.request - 1)
          pops++;
      limit = RunFirst + RunFurther * (victims - 1 + pops);
      runs_checked++;
      if (answer.answer - answer.request > run_worst) begin
        run_worst = int'(answer.answer - answer.request);
        run_worst_limit = limit;
      end
      text = $sformatf("answered %0d cycles after the request with %0d victims and %0d pops that may meet the run, limit %0d",
                       answer.answer - answer.request, victims, pops, limit);
      if (answer.answer - answer.request > limit) begin
        runs_late++;
        fail($sformatf("round %0d: %s was answered %0d cycles after its request in cycle %0d, over %0d for %0d victims and %0d pops",
                       round, video.describe(), answer.answer - answer.request, answer.request, limit, victims,
                       pops));
      end
    endfunction

    // Each refused pop seen at the queue manager, by its cause: a queue that
    // held no packet but a victim, or the zero slack between the request and
    // the decision. A packet whose request came after the pop still held its
    // queue.
    function void pick_refusals(utm_env env, int round, const ref utm_packet lower[$],
                                const ref longint requests[int], output int emptied, output int in_slack,
                                output int other);
      utm_state st = env.model.branches[0];
      emptied = 0;
      in_slack = 0;
      other = 0;
      foreach (refused_log[r]) begin
        int q = refused_log[r].queue;
        longint t = refused_log[r].taken;
        bit victim = 0;
        bit held = 0;
        foreach (lower[i]) begin
          longint t_min;
          longint t_max;
          if (lower[i].queue != q) continue;
          if (st.status[lower[i].id] == StEvicted) begin
            env.model.eviction_window(st, lower[i].id, t_min, t_max);
            if (t >= t_min - 2 && t <= t_max + 2) victim = 1;
          end else if (requests.exists(lower[i].id) && requests[lower[i].id] > t) held = 1;
        end
        if (victim && !held) emptied++;
        else if (answer_log.size() > 0 && t >= answer_log[0].request && t <= answer_log[0].request + PickSlackLow)
          in_slack++;
        else other++;
        note($sformatf("round %0d: pop of queue %0d refused, taken in cycle %0d%s", round, q, t,
                       (victim && !held) ? ", its queue emptied by the run" : ""));
      end
    endfunction

    function bit pick_resolved(utm_env env, const ref utm_packet lower[$], input utm_packet video);
      if (!video.decided) return 0;
      foreach (lower[i]) begin
        if (lower[i].done) continue;
        if (lower[i].seen) return 0;
        foreach (env.model.branches[b]) if (env.model.branches[b].status[lower[i].id] != StEvicted) return 0;
      end
      return 1;
    endfunction

    // One round: depth packets in each class 0 queue, a video arrival of the
    // given cells, class 0 let out offset cycles from its first beat
    task pick_round(utm_env env, int round, int depth, int cells, int offset, int rate);
      utm_config cfg;
      utm_packet lower[$];
      utm_packet storm[$];
      utm_packet video;
      utm_state st;
      longint requests[int];
      longint from;
      longint last_cycle;
      longint settled = Never;
      int actual;
      int slack;
      int evicted = 0;
      int emptied;
      int in_slack;
      int other;
      string run_text;
      int unsigned meets_before;
      int allowed;
      int seen;
      round_checked = 0;
      round_late = 0;
      round_worst = 0;
      round_worst_limit = 0;
      env.reset();
      cfg = env.shadow.copy();
      cfg.lookahead = 0;
      cfg.port_shaped = 0;
      for (int k = 0; k < 2; k++) begin
        cfg.klass[k].shaped = 0;
        cfg.klass[k].reserve = 0;
        cfg.klass[k].alpha = AlphaMax;
      end
      cfg.klass[4].reserve = 0;
      cfg.klass[4].reserve = NumCells - PickShared - cfg.reserved_total();
      env.configure(cfg);
      env.mac.set_rate(rate);
      env.mac.ready_percent = 100;
      env.pause.value = 8'hFF;
      env.cycles(4);

      // Class 0 a layer at a time, class 1, then video up to the last free cell
      for (int d = 0; d < depth; d++)
        for (int q = 0; q < PickQueues; q++) lower.push_back(env.packet(q, MinLenBytes));
      for (int i = 0; i < PickFillers; i++) void'(env.packet(PickFillerQueue + i, PickFillerLength));
      settle(env, 100);
      while (utm_test_pkg::free_now(env) > 0 && error_count < error_limit) begin
        void'(env.packet(LinkVideoQueue + env.rng.range(0, 7),
                         int'(min2(utm_test_pkg::free_now(env), 16)) * CellBytes));
        if (utm_test_pkg::free_now(env) <= 0) settle(env, 50);
      end
      env.check_registers(0);
      if (utm_test_pkg::free_now(env) != 0)
        fail($sformatf("round %0d: the fill left %0d cells of shared space", round, utm_test_pkg::free_now(env)));

      // The arrival, with class 0 let out offset cycles from its first beat
      answer_log.delete();
      refused_log.delete();
      log_queue_events = 1;
      meets_before = pop_eviction_meets;
      video = env.packet(LinkVideoQueue, cells * CellBytes);
      video.gap_before = PickLead;
      storm.push_back(video);
      env.cycles(PickLead + offset);
      from = cycle;
      env.pause.value = 8'hFE;
      for (int i = 0; i < PickWatch && error_count < error_limit; i++) begin
        env.cycles(1);
        if (settled == Never && pick_resolved(env, lower, video)) settled = cycle;
        if (cycle >= settled + PickQuiet) break;
      end
      if (settled == Never) fail($sformatf("round %0d: class 0 was not resolved %0d cycles after its release", round,
                                           PickWatch));
      last_cycle = cycle;
      log_queue_events = 0;
      env.mac.set_rate(0);
      env.pause.value = 8'h00;
      env.wait_drained();
      env.check_registers();

      // Outcomes: every class 0 packet leaves or is pushed out, the arrival is
      // admitted by a run, and nothing is dropped
      foreach (env.model.branches[b]) begin
        st = env.model.branches[b];
        foreach (lower[i]) begin
          bit pushed = st.status[lower[i].id] == StEvicted;
          if (lower[i].seen == pushed || !(st.status[lower[i].id] inside {StAdmitted, StEvicted}))
            fail($sformatf("round %0d: %s has model status %0d and %s", round, lower[i].describe(),
                           st.status[lower[i].id], lower[i].seen ? "left" : "never left"));
        end
        for (int q = 0; q < NumQueues; q++)
          if (st.dropped[q] != 0) fail($sformatf("round %0d: the model drops %0d packets of queue %0d", round,
                                                 st.dropped[q], q));
        if (st.status[video.id] != StAdmitted || !st.run_length.exists(video.id))
          fail($sformatf("round %0d: %s was not admitted by a run", round, video.describe()));
      end
      st = env.model.branches[0];
      foreach (lower[i]) if (st.status[lower[i].id] == StEvicted) evicted++;
      slack = video.free_seen + video.evictable_seen - video.cells();
      if (slack < lower.size())
        fail($sformatf("round %0d: the slack of %0d cells can refuse a class 0 pop", round, slack));

      // Timing against the Scheduling decision and Pushout run rows
      pick_first_beats(env, round, lower, storm, from, last_cycle, requests, allowed, seen);
      pick_run_check(env, round, video, lower, run_text);
      pick_refusals(env, round, lower, requests, emptied, in_slack, other);
      picks_emptied += emptied;
      picks_in_slack += in_slack;
      picks_unexplained += other;
      actual = int'(unpaused_from(env, 0, from) - video.t_first);
      offsets_seen[actual] = 1;
      note($sformatf({"pick round %0d: %0d per queue, class 0 let out %0d cycles from the first beat of %s, ",
                      "%0d class 0 packets left and %0d pushed out, %s; refused pops %0d on an emptied queue, ",
                      "%0d in the zero slack, %0d other, %0d lost to an eviction in the same cycle; refusable ",
                      "pops %0d by the model and %0d seen in the first beat windows; worst first beat %0d cycles ",
                      "from the request against %0d"},
                     round, depth, actual, video.describe(), lower.size() - evicted, evicted, run_text, emptied,
                     in_slack, other, pop_eviction_meets - meets_before, allowed, seen, round_worst,
                     round_worst_limit));
    endtask

    // Pushout runs that empty the class 0 queue that the scheduler has just
    // picked, at offsets across the start of the run
    task pushout_empties_pick(utm_env env);
      int round = 0;
      string offsets = "";
      env.watchdog = 1_500_000;
      for (int offset = -4; offset <= 8 && error_count < error_limit; offset++)
        pick_round(env, round++, 1, 6, offset, 0);
      for (int offset = -4; offset <= 8 && error_count < error_limit; offset += 2)
        pick_round(env, round++, 2, 12, offset, 0);

      // The model places every pop that may fall in a run before each of its
      // victims, so these rounds leave at 10 Gb/s to keep the pops around a
      // run of 12 victims few enough for it
      for (int offset = -4; offset <= 8 && error_count < error_limit; offset += 4)
        pick_round(env, round++, 3, 12, offset, utm_test_pkg::Rate10G);
      foreach (offsets_seen[o]) offsets = {offsets, (offsets == "") ? "" : " ", $sformatf("%0d", o)};
      note($sformatf({"empties pick: %0d rounds at offsets %s, %0d refused pops on an emptied queue, %0d in the ",
                      "zero slack, %0d other; %0d first beats checked, %0d late, worst %0d cycles from the request ",
                      "against %0d (%s); %0d runs checked, %0d late, worst %0d cycles against %0d"},
                     round, offsets, picks_emptied, picks_in_slack, picks_unexplained, beats_checked, beats_late,
                     beats_worst, beats_worst_limit, beats_worst_text, runs_checked, runs_late, run_worst,
                     run_worst_limit));
      if (beats_late > 3) fail($sformatf("%0d class 0 first beats in all came after their limit", beats_late));
      if (beats_checked == 0) fail("no class 0 first beat was checked");
      if (runs_checked == 0) fail("no pushout run was checked");
      if (picks_emptied == 0) fail("no pop met the eviction that emptied its queue, so the case is not reached");
    endtask
  endclass

  string link_names[$] = '{"link_error_burst", "link_error_train", "refused_pop_decision",
                              "pushout_own_queue", "pushout_empties_pick"};

  function automatic bit link_test_known(string name);
    foreach (link_names[i]) if (link_names[i] == name) return 1;
    return 0;
  endfunction

  task automatic run_link_test(utm_env env, string name);
    utm_link_tests tests = new();
    case (name)
      "link_error_burst": tests.link_error_burst(env);
      "link_error_train": tests.link_error_train(env);
      "refused_pop_decision": tests.refused_pop_decision(env);
      "pushout_own_queue": tests.pushout_own_queue(env);
      "pushout_empties_pick": tests.pushout_empties_pick(env);
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
endpackage
