// Top-level tests of error clears, deficits, LOOKAHEAD, pause_tx timing, held links and refused pops
package utm_spec_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;

  localparam int SpecAudioClass = NumClasses - 1;
  localparam int SpecAudioQueue = 56;
  localparam int SpecControlQueue = 48;
  localparam int SpecVideoQueue = 40;

  // Scheduling decision limit of the Timing at the ports section
  localparam int DecisionLimit = 8;

  class utm_spec_tests;
    // irq and pause_tx of audio, each edge at the first cycle of its new level
    longint irq_edges[$];
    bit irq_levels[$];
    longint pause_edges[$];
    bit pause_levels[$];

    task record_edges(utm_env env);
      logic irq_last = 1'b0;
      logic pause_last = 1'b0;
      forever begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.rst_n !== 1'b1) begin
          irq_last   = 1'b0;
          pause_last = 1'b0;
          continue;
        end
        if (env.ctrl.irq !== irq_last) begin
          irq_edges.push_back(cycle);
          irq_levels.push_back(env.ctrl.irq);
          irq_last = env.ctrl.irq;
        end
        if (env.ctrl.pause_tx[SpecAudioClass] !== pause_last) begin
          pause_edges.push_back(cycle);
          pause_levels.push_back(env.ctrl.pause_tx[SpecAudioClass]);
          pause_last = env.ctrl.pause_tx[SpecAudioClass];
        end
      end
    endtask

    function longint irq_edge(bit level, longint from);
      foreach (irq_edges[i])
      if (irq_edges[i] >= from && irq_levels[i] == level) return irq_edges[i];
      return -1;
    endfunction

    function int irq_edge_count(longint from, longint to);
      int count = 0;
      foreach (irq_edges[i]) if (irq_edges[i] >= from && irq_edges[i] <= to) count++;
      return count;
    endfunction

    function longint pause_edge(bit level, longint from);
      foreach (pause_edges[i])
      if (pause_edges[i] >= from && pause_levels[i] == level) return pause_edges[i];
      return -1;
    endfunction

    function int pause_edge_count(longint from, longint to);
      int count = 0;
      foreach (pause_edges[i]) if (pause_edges[i] >= from && pause_edges[i] <= to) count++;
      return count;
    endfunction

    // Helpers
    task settle(utm_env env, int quiet = 200);
      env.wait_sent();
      env.cycles(quiet);
      env.model.flush(cycle);
    endtask

    task wait_for(utm_env env, utm_packet p, string what, int limit = 100_000);
      for (int i = 0; i < limit && error_count < error_limit; i++) begin
        if ((what == "started" && p.started) || (what == "finished" && p.finished) ||
            (what == "seen" && p.seen) || (what == "done" && p.done))
          return;
        env.cycles(1);
      end
      fail($sformatf("%s is not %s after %0d cycles", p.describe(), what, limit));
    endtask

    function void check_delivery(utm_env env);
      int admitted = 0;
      foreach (env.model.packets[i])
      if (env.model.packets[i].epoch == env.model.epoch &&
            env.model.branches[0].status[i] == StAdmitted)
        admitted++;
      if (admitted == 0) fail("the model admitted no packet, so the test checks nothing");
    endfunction

    function int free_now(utm_env env);
      utm_state st = env.model.branches[0];
      int f = NumCells;
      for (int k = 0; k < NumClasses; k++) begin
        int floor = env.shadow.klass[k].reserve +
            (env.shadow.klass[k].lossless ? env.shadow.klass[k].headroom : 0);
        f -= (st.occupancy[k] > floor) ? st.occupancy[k] : floor;
      end
      foreach (env.ingress.waiting[i]) f -= env.ingress.waiting[i].cells();
      return f;
    endfunction

    // One APB access with its access phase in a chosen cycle. The host drives
    // the setup phase right after an edge, so the wait ends two cycles ahead.
    task access_at(utm_env env, bit write, int address, int data, longint phase, output int value,
                   output longint t, output longint t_end);
      bit error;
      env.counter_lock.get();
      env.apb.lock.get();
      while (cycle < phase - 2) @(posedge env.ctrl.clk);
      env.apb.access(write, address, data, 4'hF, value, error, 0);
      t = env.apb.access_phase;
      t_end = env.apb.access_end;
      env.apb.lock.put();
      env.counter_lock.put();
      if (error)
        fail($sformatf("APB %s of %h ends with PSLVERR", write ? "write" : "read", address));
      if (t != phase)
        fail($sformatf(
             "the access to %h has its access phase in cycle %0d, not %0d", address, t, phase));
    endtask

    task set_irq_enable(utm_env env, int mask);
      env.write(RegIrqEnable, mask);
      env.shadow.irq_enable = mask;
    endtask

    // Error event and a clear of its bit
    localparam int AnchorQueue = 8;
    localparam int AnchorLength = 512;
    localparam int RaceLow = -3;
    localparam int RaceHigh = 3;

    int event_delay;
    int clear_delay;
    bit error_set;

    // An anchor packet and right behind it a packet that raises the bit. A
    // W1C may be placed with its access phase at a cycle after the anchor's
    // first beat, because the anchor's length fixes when the culprit arrives.
    task error_packet_trial(utm_env env, int error_bit, bit clear, int offset, output longint start,
                            output longint phase, output longint phase_end);
      utm_packet anchor = env.packet(AnchorQueue, AnchorLength);
      utm_packet culprit;
      int value;
      if (error_bit == ErrorLength) culprit = env.packet(3, MinLenBytes - 16, LenShort);
      else culprit = env.packet(SpecAudioQueue + 1, MinLenBytes);
      wait_for(env, anchor, "started");
      start = anchor.t_first;
      phase = -1;
      phase_end = -1;
      if (clear)
        access_at(env, 1, RegError, 1 << error_bit, start + offset, value, phase, phase_end);
      wait_for(env, culprit, "finished");
      settle(env, 60);
      if (culprit.t_first != start + AnchorLength / BeatBytes)
        fail($sformatf(
             "%s starts %0d cycles after the anchor, not %0d",
             culprit.describe(),
             culprit.t_first - start,
             AnchorLength / BeatBytes
             ));
    endtask

    // The bit from clear to set by its event, with the irq rise measured
    task raise_by_packet(utm_env env, int error_bit);
      longint start;
      longint phase;
      longint phase_end;
      longint rise;
      error_packet_trial(env, error_bit, 0, 0, start, phase, phase_end);
      rise = irq_edge(1, start);
      if (rise < 0) begin
        fail($sformatf("irq never rose for ERROR bit %0d", error_bit));
        return;
      end
      if (event_delay < 0) event_delay = int'(rise - start);
      else if (rise - start != event_delay)
        fail($sformatf(
             "irq rose %0d cycles after the anchor, earlier %0d, so the event cannot be placed",
             rise - start,
             event_delay
             ));
      error_set = 1;
    endtask

    // A W1C alone, with the irq fall measured
    task clear_alone(utm_env env, int error_bit);
      longint phase;
      longint phase_end;
      longint fall;
      int value;
      access_at(env, 1, RegError, 1 << error_bit, cycle + 4, value, phase, phase_end);
      env.cycles(8);
      env.model.clear_errors(1 << error_bit);
      fall = irq_edge(0, phase);
      if (fall < 0) begin
        fail($sformatf("irq did not fall after a clear of ERROR bit %0d", error_bit));
        return;
      end
      if (clear_delay < 0) clear_delay = int'(fall - phase);
      else if (fall - phase != clear_delay)
        fail($sformatf("irq fell %0d cycles after a clear, earlier %0d", fall - phase, clear_delay
             ));
      error_set = 0;
    endtask

    // The bit and irq after a race. A clear ahead of the event is undone by
    // it, so irq dips, a clear in the event's cycle leaves irq high, and a
    // clear after it wins.
    task check_race(utm_env env, int error_bit, int offset, longint start, longint phase);
      string what = $sformatf(
          "clear %0d cycles from the event of ERROR bit %0d", offset, error_bit
      );
      longint fall = phase + clear_delay;
      longint rise = start + event_delay;
      int edges;
      int value;
      bit keep = offset <= 0;
      env.read(RegError, value);
      edges = irq_edge_count(phase - 1, cycle);
      if (((value >> error_bit) & 1) != keep)
        fail($sformatf("%s: the bit reads %0d, expected %0d", what, (value >> error_bit) & 1, keep
             ));
      if (offset == 0 && edges != 0) fail($sformatf("%s: irq changed %0d times", what, edges));
      if (offset < 0 && (edges != 2 || irq_edge(
              0, phase - 1
          ) != fall || irq_edge(
              1, phase - 1
          ) != rise))
        fail($sformatf(
             "%s: irq has %0d edges, fall in %0d and rise in %0d, expected %0d and %0d",
             what,
             edges,
             irq_edge(
                 0, phase - 1
             ),
             irq_edge(
                 1, phase - 1
             ),
             fall,
             rise
             ));
      if (offset > 0 && (edges != 1 || irq_edge(0, phase - 1) != fall))
        fail($sformatf(
             "%s: irq has %0d edges and falls in %0d, expected one fall in %0d",
             what,
             edges,
             irq_edge(
                 0, phase - 1
             ),
             fall
             ));
      if (!keep) env.model.clear_errors(1 << error_bit);
      error_set = keep;
    endtask

    // The clear lands from three cycles before the event to three after it.
    // irq is registered from the ERROR bits, so its rise and fall lag the
    // event and the clear by the same cycles, and the offset of the two
    // measured edges is the offset of the event and the clear.
    task error_race_packet(utm_env env, int error_bit);
      event_delay = -1;
      clear_delay = -1;
      set_irq_enable(env, 1 << error_bit);
      env.write(RegError, 1 << error_bit);
      env.model.clear_errors(1 << error_bit);
      env.cycles(4);
      for (int i = 0; i < 2; i++) begin
        raise_by_packet(env, error_bit);
        clear_alone(env, error_bit);
      end
      if (event_delay < 0 || clear_delay < 0) return;
      note($sformatf(
           "ERROR bit %0d: irq rises %0d cycles after the anchor, falls %0d after a clear",
           error_bit,
           event_delay,
           clear_delay
           ));
      for (int offset = RaceLow; offset <= RaceHigh && error_count < error_limit; offset++) begin
        longint start;
        longint phase;
        longint phase_end;
        if (!error_set) raise_by_packet(env, error_bit);
        error_packet_trial(env, error_bit, 1, event_delay - clear_delay + offset, start, phase,
                           phase_end);
        check_race(env, error_bit, offset, start, phase);
      end
      env.write(RegError, 1 << error_bit);
      env.model.clear_errors(1 << error_bit);
      error_set = 0;
    endtask

    // COMMIT_REFUSED is raised by a COMMIT write, so the clear can only
    // follow it on the APB, at least one setup cycle after it ends
    task error_race_commit(utm_env env);
      longint phase;
      longint phase_end;
      longint rise;
      int value;
      int shortest = -1;
      event_delay = -1;
      clear_delay = -1;
      set_irq_enable(env, 1 << ErrorCommitRefused);
      env.write(env.class_address(0, RegClassReserve), NumCells);
      env.shadow.klass[0].reserve = NumCells;
      for (int i = 0; i < 2; i++) begin
        access_at(env, 1, RegCommit, 1, cycle + 4, value, phase, phase_end);
        env.model.commit_refused();
        env.model.cov.commit_cg.sample(1);
        env.cycles(8);
        rise = irq_edge(1, phase);
        if (rise < 0) fail("irq never rose after a refused COMMIT");
        else if (event_delay < 0) event_delay = int'(rise - phase);
        else if (rise - phase != event_delay)
          fail("irq rose at another delay after a refused COMMIT");
        if (shortest < 0) shortest = int'(phase_end - phase) + 2;
        clear_alone(env, ErrorCommitRefused);
      end
      if (event_delay < 0 || clear_delay < 0) return;
      note($sformatf(
           {
             "COMMIT_REFUSED: irq rises %0d cycles after the COMMIT's access phase and falls %0d ",
             "after a clear, and a clear can follow the COMMIT by %0d cycles at the least"
           },
           event_delay,
           clear_delay,
           shortest
           ));
      if (shortest + clear_delay > event_delay)
        note("a clear cannot meet the refusal at the ports, so only later clears are checked");
      for (int gap = shortest; gap < shortest + 5 && error_count < error_limit; gap++) begin
        longint clear_phase;
        longint clear_end;
        int data;
        bit error;
        env.counter_lock.get();
        env.apb.lock.get();
        env.apb.access(1, RegCommit, 1, 4'hF, data, error, 0);
        phase = env.apb.access_phase;
        while (cycle < phase + gap - 2) @(posedge env.ctrl.clk);
        env.apb.access(1, RegError, 1 << ErrorCommitRefused, 4'hF, data, error, 0);
        clear_phase = env.apb.access_phase;
        env.apb.lock.put();
        env.counter_lock.put();
        env.model.commit_refused();
        env.model.cov.commit_cg.sample(1);
        if (clear_phase != phase + gap)
          fail($sformatf(
               "the clear follows the COMMIT by %0d cycles, not %0d", clear_phase - phase, gap));
        env.cycles(8);

        // The bit was clear before this COMMIT, so irq rises at the refusal
        // and falls at the clear unless the two meet
        begin
          bit keep = gap + clear_delay <= event_delay;
          int bits;
          env.read(RegError, bits);
          if (((bits >> ErrorCommitRefused) & 1) != keep)
            fail($sformatf(
                 "clear %0d cycles after a refused COMMIT: COMMIT_REFUSED reads %0d, expected %0d",
                 gap,
                 (bits >> ErrorCommitRefused) & 1,
                 keep
                 ));
          if (keep && irq_edge_count(phase, cycle) != 1)
            fail($sformatf(
                 "clear %0d cycles after a refused COMMIT: irq has %0d edges, expected one rise",
                 gap,
                 irq_edge_count(
                     phase, cycle
                 )
                 ));
          if (!keep) begin
            longint fall = irq_edge(0, clear_phase);
            if (fall != clear_phase + clear_delay)
              fail($sformatf(
                   "clear %0d cycles after a refused COMMIT: irq fell in cycle %0d, not %0d",
                   gap,
                   fall,
                   clear_phase + clear_delay
                   ));
            env.model.clear_errors(1 << ErrorCommitRefused);
          end else begin
            env.write(RegError, 1 << ErrorCommitRefused);
            env.model.clear_errors(1 << ErrorCommitRefused);
          end
        end
      end
      env.write(env.class_address(0, RegClassReserve), 32);
      env.shadow.klass[0].reserve = 32;
    endtask

    // Every ERROR bit against a clear, audio held full so that each audio
    // arrival is a lossless drop
    task error_clear_race(utm_env env);
      utm_config cfg;
      env.watchdog = 500_000;
      env.reset();
      env.apb.idle_max = 0;
      fork
        record_edges(env);
      join_none
      cfg = env.shadow.copy();
      cfg.klass[SpecAudioClass].reserve = 8;
      cfg.klass[SpecAudioClass].headroom = 0;
      cfg.klass[SpecAudioClass].xoff = 8;
      cfg.klass[SpecAudioClass].xon = 4;
      env.configure(cfg);
      env.pause.value = 8'(1 << SpecAudioClass);
      void'(env.packet(SpecAudioQueue, 8 * CellBytes));
      settle(env, 100);

      error_race_packet(env, ErrorLength);
      error_race_packet(env, ErrorLosslessDrop);
      error_race_commit(env);

      set_irq_enable(env, 0);
      env.pause.value = 8'h00;
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // A queue moved by a map COMMIT keeps its deficit
    task map_commit_deficit(utm_env env);
      localparam int Moved = 1;
      localparam int Sibling = 8;
      localparam int Quantum = MinLenBytes;
      localparam int Backlog = 200;
      utm_config cfg;
      utm_packet jumbo;
      utm_packet sent[$];
      int passed = 0;
      int rounds;
      int bound;
      env.watchdog = 600_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.queue_quantum[Moved] = Quantum;
      cfg.queue_quantum[Sibling] = Quantum;
      env.configure(cfg);

      // The moved queue sends a jumbo alone in class 0, so its deficit ends
      // at most one quantum less the jumbo's length
      env.pause.value = 8'hFE;
      jumbo = env.packet(Moved, MaxLenBytes);
      wait_for(env, jumbo, "done");
      env.cycles(50);
      env.pause.value = 8'hFF;
      env.cycles(4);
      cfg = env.shadow.copy();
      cfg.queue_class[Moved] = 1;
      env.configure(cfg);

      for (int i = 0; i < Backlog; i++) sent.push_back(env.packet(Sibling, MinLenBytes));
      for (int i = 0; i < 4; i++) sent.push_back(env.packet(Moved, MinLenBytes));
      settle(env, 100);
      env.pause.value = 8'hFD;
      env.wait_drained();
      env.pause.value = 8'hFF;

      // Each credit round gives the moved queue one quantum and lets the
      // sibling send one packet, so it waits rounds - 1 sibling packets at
      // least, and its queue bound in class 1 at most
      sent.sort() with (item.t_present);
      foreach (sent[i]) begin
        if (!sent[i].seen) fail($sformatf("%s never left", sent[i].describe()));
        if (sent[i].queue == Moved) break;
        passed++;
      end
      rounds = (int'(MaxLenBytes) - Quantum + 1 + Quantum - 1) / Quantum;
      bound  = ((int'(MaxLenBytes) + Quantum - 1) / Quantum + 1) * ((Quantum + 63) / 64) + 1;
      note($sformatf(
           "the moved queue waited %0d sibling packets, %0d at least and under %0d",
           passed,
           rounds - 1,
           bound
           ));
      if (passed < rounds - 1)
        fail($sformatf(
             "the moved queue was served after %0d sibling packets, so it lost its deficit of %0d or less",
             passed,
             Quantum - int'(MaxLenBytes)
             ));
      if (passed >= bound)
        fail($sformatf(
             "the moved queue waited %0d decisions of class 1, its bound is %0d", passed, bound));
      check_delivery(env);
      env.pause.value = 8'h00;
      env.check_registers();
    endtask

    // LOOKAHEAD 0 and 31: a linked class 6 packet is unpaused around the
    // cycle in which the unsent beats of a 1,024-byte packet fall to
    // LOOKAHEAD. Unpaused before it, it goes next. Unpaused only after the
    // decision window closes, the next class 0 packet goes first.
    task lookahead_window(utm_env env);
      localparam int Length = 1024;
      localparam int Beats = Length / BeatBytes;
      int lookaheads[2] = '{0, 31};
      env.watchdog = 600_000;
      env.reset();
      foreach (lookaheads[i]) begin
        utm_config cfg = env.shadow.copy();
        int lookahead = lookaheads[i];
        int early = 0;
        int late = 0;
        string outcomes = "";
        cfg.lookahead = lookahead;
        env.configure(cfg);
        for (
            int offset = -4; offset <= DecisionLimit + 4 && error_count < error_limit; offset++
        ) begin
          utm_packet head;
          utm_packet next;
          utm_packet urgent;
          longint request;
          longint unpaused;
          bit urgent_first;
          env.pause.value = 8'hFF;
          env.cycles(4);
          head   = env.packet(0, Length);
          next   = env.packet(0, Length);
          urgent = env.packet(SpecControlQueue, MinLenBytes);
          settle(env, 100);
          env.pause.value = 8'hFE;
          wait_for(env, head, "seen");
          request = head.t_present + Beats - 1 - lookahead;
          while (cycle < request + offset - 2) env.cycles(1);
          env.pause.value = 8'hBE;
          wait_for(env, next, "done");
          wait_for(env, urgent, "done");
          env.pause.value = 8'hFF;
          if (head.t_out_last != head.t_present + Beats - 1) begin
            fail($sformatf(
                 "%s took %0d cycles at the egress with TREADY high",
                 head.describe(),
                 head.t_out_last - head.t_present + 1
                 ));
            continue;
          end
          unpaused = head.t_present;
          while (unpaused < cycle && env.model.pause_rx_history[6][unpaused%HistoryDepth])
          unpaused++;
          urgent_first = urgent.t_present < next.t_present;
          outcomes = {outcomes, $sformatf(" %0d:%s", unpaused - request, urgent_first ? "6" : "0")};
          if (unpaused <= request - 1) begin
            early++;
            if (!urgent_first)
              fail($sformatf(
                   {
                     "LOOKAHEAD %0d: class 6 unpaused in cycle %0d, before the request in %0d, ",
                     "but %s went first"
                   },
                   lookahead,
                   unpaused,
                   request,
                   next.describe()
                   ));
          end
          if (unpaused >= request + DecisionLimit + 1) begin
            late++;
            if (urgent_first)
              fail($sformatf(
                   {
                     "LOOKAHEAD %0d: class 6 unpaused in cycle %0d, after the decision window ",
                     "of cycles %0d to %0d, but went ahead of %s"
                   },
                   lookahead,
                   unpaused,
                   request,
                   request + DecisionLimit,
                   next.describe()
                   ));
          end
        end
        note($sformatf(
             "LOOKAHEAD %0d: unpause offset from the request and the class that went next:%s",
             lookahead,
             outcomes
             ));
        if (early == 0 || late == 0)
          fail($sformatf(
               "LOOKAHEAD %0d: the sweep did not reach both sides of the decision window", lookahead
               ));
      end
      env.pause.value = 8'h00;
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // A CLASS_OCCUPANCY read against the pause_tx edge of the same change.
    // pause_tx is registered, so we take it to move in the cycle after the
    // first cycle that holds the new occupancy, and the edge in cycle turn
    // puts the change in cycle turn - 2. A read includes it when its access
    // phase starts after it and excludes it when its access phase ends before.
    int determinate_reads;

    function void check_occupancy_read(string what, int value, longint t, longint t_end,
                                       longint turn, int old_level, int new_level);
      if (value != old_level && value != new_level) begin
        fail($sformatf(
             "%s: CLASS_OCCUPANCY reads %0d, the change is from %0d to %0d",
             what,
             value,
             old_level,
             new_level
             ));
        return;
      end
      if (t >= turn - 1) begin
        determinate_reads++;
        if (value != new_level)
          fail($sformatf(
               {
                 "%s: CLASS_OCCUPANCY read in cycles %0d to %0d gives %0d, but pause_tx moved ",
                 "in cycle %0d, so the change came in cycle %0d"
               },
               what,
               t,
               t_end,
               value,
               turn,
               turn - 2
               ));
      end
      if (t_end <= turn - 3) begin
        determinate_reads++;
        if (value != old_level)
          fail($sformatf(
               {
                 "%s: CLASS_OCCUPANCY read in cycles %0d to %0d gives %0d, but pause_tx moved ",
                 "only in cycle %0d"
               },
               what,
               t,
               t_end,
               value,
               turn
               ));
      end
    endfunction

    // A PAUSE read returns pause_tx as in the cycle before its access phase
    // or a cycle of it
    function void check_pause_read(string what, int value, longint t, longint t_end, longint turn,
                                   bit new_level);
      bit seen = value[SpecAudioClass];
      if (turn <= t - 1) begin
        determinate_reads++;
        if (seen != new_level)
          fail($sformatf(
               "%s: PAUSE read in cycles %0d to %0d gives pause_tx[7] %0d, which moved in cycle %0d",
               what,
               t,
               t_end,
               seen,
               turn
               ));
      end
      if (turn > t_end) begin
        determinate_reads++;
        if (seen == new_level)
          fail($sformatf(
               "%s: PAUSE read in cycles %0d to %0d gives pause_tx[7] %0d, which moved only in cycle %0d",
               what,
               t,
               t_end,
               seen,
               turn
               ));
      end
    endfunction

    // Read offsets from the edge at which each register showed the old and the new level
    int first_new[2][2];
    int last_old [2][2];

    function void note_offset(int register, int direction, int offset, bit shows_new);
      if (shows_new && offset < first_new[register][direction])
        first_new[register][direction] = offset;
      if (!shows_new && offset > last_old[register][direction])
        last_old[register][direction] = offset;
    endfunction

    // One read near a pause_tx edge, of PAUSE or of CLASS_OCCUPANCY
    function void check_edge_read(int direction, bit pause_read, int value, longint t,
                                  longint t_end, longint turn, int old_level, int new_level);
      string what = $sformatf(
          "%s, read %0d cycles from the edge", direction ? "fall" : "rise", t - turn
      );
      if (pause_read) begin
        check_pause_read(what, value, t, t_end, turn, !direction);
        note_offset(1, direction, int'(t - turn), value[SpecAudioClass] == !direction);
      end else begin
        check_occupancy_read(what, value & 'hFFF, t, t_end, turn, old_level, new_level);
        note_offset(0, direction, int'(t - turn), (value & 'hFFF) == new_level);
      end
    endfunction

    task pause_tx_timing(utm_env env);
      localparam int Xoff = 10;
      localparam int Xon = Xoff - 1;
      localparam int Trials = 17;
      localparam int OccupancyTrials = 9;
      int offsets[Trials] = '{0, -6, -5, -4, -3, -2, -1, 0, 1, 2, -4, -3, -2, -1, 0, 1, 2};
      utm_config cfg;
      int rise_delay = -1;
      int fall_delay = -1;
      env.watchdog = 400_000;
      env.reset();
      env.apb.idle_max = 0;
      foreach (first_new[i, j]) begin
        first_new[i][j] = 99;
        last_old[i][j]  = -99;
      end
      fork
        record_edges(env);
      join_none
      cfg = env.shadow.copy();
      cfg.klass[SpecAudioClass].reserve = 16;
      cfg.klass[SpecAudioClass].headroom = 16;
      cfg.klass[SpecAudioClass].xoff = Xoff;
      cfg.klass[SpecAudioClass].xon = Xon;
      cfg.lookahead = 0;
      env.configure(cfg);
      env.pause.value = 8'hFF;
      for (int i = 0; i < Xon; i++) void'(env.packet(SpecAudioQueue, MinLenBytes));
      settle(env, 100);
      if (env.ctrl.pause_tx[SpecAudioClass] !== 1'b0)
        fail($sformatf("pause_tx[7] is high with %0d cells at XON", Xon));

      for (int trial = 0; trial < Trials && error_count < error_limit; trial++) begin
        utm_packet anchor;
        utm_packet audio;
        utm_packet released;
        longint start;
        longint turn;
        longint t = -1;
        longint t_end = -1;
        longint unpaused = -1;
        int value = 0;
        int old_level;
        int new_level;
        bit pause_read = trial > OccupancyTrials;
        int address = pause_read ? RegPause : env.class_address(SpecAudioClass, RegClassOccupancy);

        // Rise by one audio cell behind a class 1 anchor
        old_level = env.model.branches[0].occupancy[SpecAudioClass];
        anchor = env.packet(AnchorQueue, 256);
        audio = env.packet(SpecAudioQueue, MinLenBytes);
        wait_for(env, anchor, "started");
        start = anchor.t_first;
        if (trial > 0)
          access_at(env, 0, address, 0, start + rise_delay + offsets[trial], value, t, t_end);
        wait_for(env, audio, "finished");
        settle(env, 60);
        new_level = env.model.branches[0].occupancy[SpecAudioClass];
        turn = pause_edge(1, start);
        if (new_level != Xoff || turn < 0 || pause_edge_count(start, cycle) != 1) begin
          fail($sformatf(
               "audio at %0d cells of XOFF %0d: pause_tx[7] rose in cycle %0d with %0d edges",
               new_level,
               Xoff,
               turn,
               pause_edge_count(
                   start, cycle
               )
               ));
          return;
        end
        if (trial == 0) rise_delay = int'(turn - start);
        else check_edge_read(0, pause_read, value, t, t_end, turn, old_level, new_level);

        // Fall by the release of one audio packet, lookahead 0 keeping the next one back
        old_level = new_level;
        fork
          begin
            env.pause.value = 8'(~(1 << SpecAudioClass));
            do @(posedge env.ctrl.clk); while (env.ctrl.pause_rx[SpecAudioClass] !== 1'b0);
            unpaused = cycle;
            if (trial > 0)
              access_at(env, 0, address, 0, unpaused + fall_delay + offsets[trial], value, t,
                        t_end);
          end
          begin
            while (!env.mac.presented && error_count < error_limit) env.cycles(1);
            env.pause.value = 8'hFF;
            released = env.mac.current;
          end
        join
        if (released == null) return;
        wait_for(env, released, "done");
        env.cycles(40);
        env.model.flush(cycle);
        new_level = env.model.branches[0].occupancy[SpecAudioClass];
        turn = pause_edge(0, unpaused);
        if (new_level != Xon || turn < 0 || pause_edge_count(unpaused, cycle) != 1) begin
          fail($sformatf(
               "audio at %0d cells of XON %0d: pause_tx[7] fell in cycle %0d with %0d edges",
               new_level,
               Xon,
               turn,
               pause_edge_count(
                   unpaused, cycle
               )
               ));
          return;
        end
        if (trial == 0) fall_delay = int'(turn - unpaused);
        else check_edge_read(1, pause_read, value, t, t_end, turn, old_level, new_level);
      end
      note($sformatf(
           {
             "pause_tx[7] rose %0d cycles after the anchor's first beat and fell %0d cycles ",
             "after pause_rx[7]; %0d reads placed the change exactly"
           },
           rise_delay,
           fall_delay,
           determinate_reads
           ));
      // Both registers sample their fields in the same cycle of the access
      // phase in the register unit, so CLASS_OCCUPANCY must show the new
      // level from one read offset ahead of PAUSE showing pause_tx
      for (int direction = 0; direction < 2; direction++) begin
        string name = direction ? "fall" : "rise";
        for (int register = 0; register < 2; register++)
        if (last_old[register][direction] >= first_new[register][direction] ||
              first_new[register][direction] == 99 || last_old[register][direction] == -99)
          fail($sformatf(
               "%s: %s reads show the old level up to offset %0d and the new from %0d",
               name,
               register ? "PAUSE" : "CLASS_OCCUPANCY",
               last_old[register][direction],
               first_new[register][direction]
               ));
        note($sformatf(
             "%s: CLASS_OCCUPANCY shows the new level from read offset %0d, PAUSE from %0d",
             name,
             first_new[0][direction],
             first_new[1][direction]
             ));
        if (first_new[1][direction] - first_new[0][direction] != 1)
          fail($sformatf(
               {
                 "%s: CLASS_OCCUPANCY shows the change from read offset %0d and PAUSE shows ",
                 "pause_tx from %0d, so pause_tx moves %0d cycles after the first cycle of the ",
                 "new occupancy, not one"
               },
               name,
               first_new[0][direction],
               first_new[1][direction],
               first_new[1][direction] - first_new[0][direction]
               ));
      end
      env.pause.value = 8'h00;
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // Links of packets whose decision may wait for a map COMMIT. Every packet
    // is read at the limit of a held decision, which also covers the others.
    // Every third stream is of 64-byte packets, so that the beat FIFO holds
    // several behind the walk, and gets a second COMMIT as soon as PENDING of
    // the first is seen low, which can hold some of them again. Its packets
    // are read at the limit of two COMMITs.
    localparam int MovedQueue = 60;
    int held_twice;

    task poll_pending(utm_env env, ref bit pending, ref int polls, ref bit second,
                      input utm_config next);
      int status;
      env.read(RegStatus, status);
      polls++;
      if ((status & 1) != 0) return;
      env.model.commit_done(cycle);
      pending = 0;
      if (!second) return;
      second = 0;
      env.write(RegQueueBase + 4 * MovedQueue, next.queue_word(MovedQueue));
      env.shadow = next.copy();
      env.write(RegCommit, 1);
      env.model.commit_ingress(next, cycle, Never);
      env.model.commit_egress(next, cycle, Never);
      pending = 1;
    endtask

    task commit_held_link(utm_env env);
      localparam int Trials = 12;
      localparam int Stream = 6;
      int checked = 0;
      int after_write = 0;
      int skipped = 0;
      env.watchdog = 800_000;
      env.apb.idle_max = 0;
      held_twice = 0;

      // Each trial starts from reset, because the model keeps a branch for
      // each map that a decision in the COMMIT window may have used
      for (int trial = 0; trial < Trials && error_count < error_limit; trial++) begin
        utm_config cfg;
        utm_config next;
        utm_packet stream[$];
        int queues[$];
        longint base[Stream];
        int value[Stream];
        bit read_done[Stream];
        longint t_write;
        int polls;
        bit pending;
        bit twice = trial % 3 == 2;
        bit second = twice;
        int limit = twice ? LinkHeld + LinkHeldFurther : LinkHeld;
        env.reset();
        env.pause.value = 8'hFF;
        env.cycles(4);
        for (int q = 0; q < NumQueues; q++)
        if (q < SpecVideoQueue || (q >= 48 && q < 56)) queues.push_back(q);
        queues.shuffle();
        env.model.flush(cycle);
        cfg = env.shadow.copy();
        cfg.queue_class[MovedQueue] = 6;
        next = cfg.copy();
        next.queue_class[MovedQueue] = SpecAudioClass;
        env.write(RegQueueBase + 4 * MovedQueue, cfg.queue_word(MovedQueue));
        env.shadow = cfg.copy();
        for (int j = 0; j < Stream; j++) begin
          base[j] = env.model.branches[0].enqueued[queues[j]];
          read_done[j] = 0;
          stream.push_back(env.packet(
                           queues[j], twice ? MinLenBytes : env.rng.range(8 * BeatBytes, 2000)));
        end

        // COMMIT while the stream arrives, then each packet read at its limit.
        // STATUS is polled in the gaps between those reads, because the model
        // keeps both maps open for every decision until PENDING is seen low.
        env.probing = 0;
        wait_for(env, stream[env.rng.range(0, 2)], "started");
        env.cycles(env.rng.range(0, 24));
        env.write(RegCommit, 1);
        t_write = cycle;
        env.model.commit_ingress(cfg, t_write, Never);
        env.model.commit_egress(cfg, t_write, Never);
        pending = 1;
        polls   = 0;
        for (int j = 0; j < Stream && error_count < error_limit;) begin
          longint t;
          longint t_end;
          longint target = stream[j].t_last + limit + 1;
          if (stream[j].finished && cycle >= target - 2 - 12) begin
            if (cycle > target - 2) skipped++;
            else begin
              access_at(env, 0, RegCounterBase + RegCounterStride * queues[j], 0, target, value[j],
                        t, t_end);
              read_done[j] = 1;
              if (stream[j].t_first > t_write) after_write++;
            end
            j++;
          end else if (pending) poll_pending(env, pending, polls, second, next);
          else env.cycles(1);
        end
        while (pending && polls < 1000) poll_pending(env, pending, polls, second, next);
        if (pending) fail("STATUS.PENDING stays set after COMMIT");
        env.probing = 1;
        settle(env, 100);
        foreach (stream[j]) begin
          int holds = 0;
          for (int v = 1; v < env.model.ingress.size(); v++)
          if (env.model.ingress_from[v] <= stream[j].decide_high &&
                env.model.ingress_until[v] >= stream[j].t_first)
            holds++;
          if (holds > 1) held_twice++;
          if (!read_done[j] || !stream[j].admitted) continue;
          checked++;
          if (longint'(unsigned'(value[j])) != ((base[j] + 1) & 64'hFFFF_FFFF))
            fail($sformatf(
                 {
                   "%s is not linked %0d cycles after its last beat, with a COMMIT written in ",
                   "cycle %0d: ENQ_LO of queue %0d reads %0d, not %0d"
                 },
                 stream[j].describe(),
                 limit,
                 t_write,
                 queues[j],
                 value[j],
                 base[j] + 1
                 ));
        end
        env.pause.value = 8'h00;
        env.wait_drained();
        check_delivery(env);
        env.check_registers();
      end
      note($sformatf(
           {
             "%0d packets read at the limit after their last beat, %0d of them started after ",
             "a COMMIT, %0d may have waited for two, %0d reads skipped"
           },
           checked,
           after_write,
           held_twice,
           skipped
           ));
      if (after_write == 0) fail("no packet arrived after a COMMIT, so no decision waited for one");
    endtask

    // A video storm whose pop slack stays under the head of a wide class 1
    // queue while a narrow queue of the same class keeps sending
    localparam int Narrow = 8;
    localparam int Wide = 9;

    task storm_refused_pops(utm_env env);
      localparam int Victims = 60;
      localparam int Storm = 56;
      localparam int Shared = 100;
      utm_config cfg;
      utm_packet storm[$];
      utm_packet lower[$];
      utm_packet out[$];
      longint slack_end = -1;
      int sum_other;
      int bound;
      int passed = 0;
      int passed_after = 0;
      bit wide_out = 0;
      env.watchdog = 800_000;
      env.reset();

      // Class 1 inside its reserve with only the two queues, class 0 the only
      // victims, and class 4's reserve taking all but 100 shared cells
      cfg = env.shadow.copy();
      cfg.klass[0].reserve = 0;
      cfg.klass[0].alpha = AlphaMax;
      cfg.klass[1].reserve = 200;
      for (int q = 10; q < 16; q++) cfg.queue_class[q] = 2;
      cfg.queue_quantum[Narrow] = MinLenBytes;
      cfg.queue_quantum[Wide] = 16384;
      cfg.klass[4].reserve = 0;
      cfg.klass[4].reserve = NumCells - Shared - cfg.reserved_total();
      env.configure(cfg);
      env.pause.value = 8'hFF;
      env.cycles(4);
      for (int i = 0; i < 40; i++) lower.push_back(env.packet(Narrow, MinLenBytes));
      for (int i = 0; i < 2; i++) lower.push_back(env.packet(Wide, MaxLenBytes));
      for (int i = 0; i < Victims; i++) void'(env.packet(i % 8, MinLenBytes));
      settle(env, 100);
      while (free_now(
          env
      ) > 0 && error_count < error_limit) begin
        void'(env.packet(SpecVideoQueue + env.rng.range(0, 7), MinLenBytes));
        if (free_now(env) <= 0) settle(env, 50);
      end
      env.check_registers(0);

      // Storm, with class 1 let out once the runs have begun
      for (int i = 0; i < Storm; i++)
        storm.push_back(env.packet(SpecVideoQueue + i % 8, MinLenBytes));
      wait_for(env, storm[2], "started");
      env.pause.value = 8'hFD;
      wait_for(env, storm[Storm-1], "finished");
      env.wait_drained(300);
      env.pause.value = 8'hFF;

      // A slack can be open until the last storm decision and its run end
      foreach (storm[i]) begin
        longint last = storm[i].decide_high + DecideSlack + 2 * storm[i].victim_count;
        if (!storm[i].decided) fail($sformatf("%s was never decided", storm[i].describe()));
        if (last > slack_end) slack_end = last;
      end

      // Passes of the wide queue's head by the narrow queue, in all and after
      // the last slack
      foreach (lower[i]) if (lower[i].seen) out.push_back(lower[i]);
      out.sort() with (item.t_present);
      foreach (out[i]) begin
        if (out[i].queue == Wide) begin
          wide_out = 1;
          break;
        end
        passed++;
        if (out[i].choose_low > slack_end) passed_after++;
      end
      sum_other = (cfg.queue_quantum[Narrow] + 63) / 64;
      bound = ((int'(MaxLenBytes) + cfg.queue_quantum[Wide] - 1) / cfg.queue_quantum[Wide] + 1) * sum_other + 1;
      note($sformatf(
           {
             "the wide queue waited %0d decisions of class 1, %0d of them after the last slack ",
             "in cycle %0d, with a bound of %0d and %0d more for every refused pop"
           },
           passed,
           passed_after,
           slack_end,
           bound,
           sum_other
           ));
      if (!wide_out) fail("the wide queue never left");
      if (passed < bound)
        fail($sformatf(
             {
               "the wide queue waited only %0d decisions, under its bound of %0d without ",
               "refusals, so the storm refused none of its pops"
             },
             passed,
             bound
             ));
      if (passed_after > sum_other)
        fail($sformatf(
             {
               "the wide queue waited %0d decisions after the last slack closed, but a refused ",
               "pop keeps its positive deficit and costs at most %0d"
             },
             passed_after,
             sum_other
             ));
      env.pause.value = 8'h00;
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  string spec_names[$] = '{
      "error_clear_race",
      "map_commit_deficit",
      "lookahead_window",
      "pause_tx_timing",
      "commit_held_link",
      "storm_refused_pops",
      "commit_settle_pop"
  };

  function automatic bit spec_test_known(string name);
    foreach (spec_names[i]) if (spec_names[i] == name) return 1;
    return 0;
  endfunction

  task automatic run_spec_test(utm_env env, string name);
    utm_spec_tests tests = new();
    case (name)
      "error_clear_race": tests.error_clear_race(env);
      "map_commit_deficit": tests.map_commit_deficit(env);
      "lookahead_window": tests.lookahead_window(env);
      "pause_tx_timing": tests.pause_tx_timing(env);
      "commit_held_link": tests.commit_held_link(env);
      "storm_refused_pops": tests.storm_refused_pops(env);
      "commit_settle_pop": utm_settle_test_pkg::utm_commit_settle_pop_test::run(env);
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
endpackage
