// Video storm past the evictable space against a running egress
package utm_storm_exhaust_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;

  class utm_storm_exhaust_test;
    localparam int PortRate = 182044;
    localparam int FirstVideoQueue = 40;
    localparam int LowerQueues = 40;
    localparam int BacklogPackets = 55;
    localparam int LowerReserve = 100;
    localparam int LowerAlpha = 9;
    localparam int LowerQuantum = 512;
    localparam int VideoQuantum = 256;
    localparam int StormLimit = 3000;
    localparam int DropTarget = 300;
    localparam int RefillTarget = 10;
    localparam int JumboLow = 16;
    localparam int JumboHigh = 48;

    // A decision may end up to DecideMax cycles after its first beat, a
    // little more behind a run, and the MAC takes a beat at most every five
    // cycles at this rate after its first two. So an arrival may start only
    // while GateBeats beats are still to come before the next pop or release.
    localparam int GateBeats = 22;

    utm_env env;
    utm_packet storm[$];
    utm_packet jumbo;
    int decided;
    int first_drop = -1;
    int admitted;
    int evicting;
    int dropped;
    int refilled;
    int evicting_late;
    int blocked_cycles;

    function int mixed_length();
      int pick = env.rng.range(0, 99);
      if (pick < 10) return env.rng.range(MinLenBytes, 512);
      if (pick < 45) return env.rng.range(1024, 2048);
      if (pick < 75) return env.rng.range(2049, 6000);
      if (pick < 90) return env.rng.range(6001, MaxLenBytes - 1);
      return MaxLenBytes;
    endfunction

    task wait_ingress();
      while (!env.ingress.idle() && error_count < error_limit) env.cycles(50);
    endtask

    function longint pushed_total();
      longint sum = 0;
      foreach (env.model.branches[0].pushed[q]) sum += env.model.branches[0].pushed[q];
      return sum;
    endfunction

    // Outcomes of the storm arrivals in arrival order, as far as decided
    function void tally();
      utm_state st = env.model.branches[0];
      while (decided < storm.size() && storm[decided].decided) begin
        utm_packet p = storm[decided];
        if (st.status[p.id] == StDropped) begin
          dropped++;
          if (first_drop < 0) first_drop = decided;
        end else begin
          admitted++;
          if (p.victim_count > 0) evicting++;
          if (p.victim_count > 0 && jumbo != null && p.id > jumbo.id) evicting_late++;
          if (first_drop >= 0) refilled++;
        end
        decided++;
      end
    endfunction

    // An arrival starts only when no release and no pop can fall inside its
    // decision window, so that every decision is exact: the previous packet
    // released, and the packet on the wire far enough from its release beat
    // and from the choice of the next packet
    function bit gate_open();
      utm_model m = env.model;
      utm_packet current = m.egress_current;
      longint until_release;
      longint until_choice;
      if (current == null || current.done) return 0;
      foreach (m.events[i]) begin
        if (m.events[i].stage == StageReleased && m.events[i].t_max != Never &&
            m.events[i].t_max + 2 > cycle)
          return 0;
        if (m.events[i].stage == StagePopped && m.events[i].t_max >= cycle) return 0;
      end
      until_release = m.release_index - m.out_beats + 1;
      until_choice = m.chosen_beats - m.out_beats - m.lookahead_bound();
      return min2(until_release, until_choice) >= GateBeats;
    endfunction

    // Room for the arrivals that are still undecided, as the model sees it
    function int room_left();
      utm_state st = env.model.branches[0];
      utm_trial view = new();
      utm_config cfg = env.model.ingress_config();
      view.occupancy = st.occupancy;
      view.inflight = st.inflight;
      return env.model.free_space(st.occupancy, cfg) + env.model.evictable(view, 5, cfg) -
          (storm.size() - decided);
    endfunction

    function bit storm_done();
      return jumbo != null && jumbo.decided && dropped >= DropTarget && refilled >= RefillTarget;
    endfunction

    // The storm, one arrival at a time while the gate is open, with the
    // jumbo arrival once the evictable space is nearly gone
    task run_storm();
      while (error_count < error_limit && storm.size() < StormLimit && !storm_done()) begin
        env.cycles(1);
        tally();
        if (env.ingress.waiting.size() > 0) continue;
        if (!gate_open()) begin
          blocked_cycles++;
          continue;
        end
        if (jumbo == null && room_left() >= JumboLow && room_left() <= JumboHigh) begin
          jumbo = env.packet(FirstVideoQueue, MaxLenBytes);
          continue;
        end
        storm.push_back(env.packet(FirstVideoQueue + storm.size() % 8, MinLenBytes));
      end
    endtask

    function void report_storm(longint pushed_before, int ambiguous_before);
      longint span = storm[storm.size()-1].t_first - storm[0].t_first;
      note($sformatf("storm: %0d arrivals of %0d bytes in %0d cycles, the gate closed for %0d cycles",
                     storm.size(), MinLenBytes, span, blocked_cycles));
      note($sformatf("storm: %0d admitted (%0d of them evicting, %0d victims), %0d dropped", admitted,
                     evicting, pushed_total() - pushed_before, dropped));
      note($sformatf("storm: first drop at arrival %0d, then %0d dropped and %0d admitted on released space",
                     first_drop, dropped, refilled));
      note($sformatf("storm: %0d decisions with several possible outcomes",
                     env.model.ambiguous - ambiguous_before));
      if (jumbo != null)
        note($sformatf("jumbo arrival: F %0d, E %0d, need %0d, admitted %0d, then %0d storm arrivals evicting",
                       jumbo.free_seen, jumbo.evictable_seen, jumbo.cells(), jumbo.admitted, evicting_late));
      if (decided != storm.size()) fail($sformatf("only %0d of %0d storm arrivals decided", decided, storm.size()));
      if (evicting == 0) fail("no storm arrival evicted");
      if (first_drop < 0) fail("the storm never outlasted the evictable space");
      else if (dropped < DropTarget)
        fail($sformatf("only %0d arrivals dropped past the evictable space", dropped));
      if (refilled < RefillTarget)
        fail($sformatf("only %0d arrivals admitted on released space past the first drop", refilled));
      if (jumbo == null) fail("the jumbo arrival was never sent");
      else if (env.model.branches[0].status[jumbo.id] != StDropped || jumbo.outcomes != 1 ||
               jumbo.victim_count != 0)
        fail($sformatf("the jumbo arrival is not a plain drop (%0d outcomes, %0d victims)", jumbo.outcomes,
                       jumbo.victim_count));
      else if (jumbo.evictable_seen <= 0 || jumbo.free_seen + jumbo.evictable_seen >= jumbo.cells())
        fail($sformatf("the jumbo arrival met F %0d and E %0d, not a shortfall with something evictable",
                       jumbo.free_seen, jumbo.evictable_seen));
      else if (evicting_late == 0) fail("no storm arrival found a victim after the jumbo arrival was dropped");
    endfunction

    static task run(utm_env env);
      utm_storm_exhaust_test test = new();
      utm_config cfg;
      longint pushed_before;
      int ambiguous_before;
      test.env = env;
      env.watchdog = 1_000_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.lookahead = 4;
      for (int k = 0; k < 5; k++) begin
        cfg.klass[k].reserve = LowerReserve;
        cfg.klass[k].alpha = LowerAlpha;
        cfg.klass[k].quantum = LowerQuantum;
      end
      cfg.klass[5].quantum = VideoQuantum;
      env.configure(cfg);

      // Backlog of long packets in classes 0 to 4 while the link partner holds them
      env.mac.set_rate(PortRate);
      env.mac.ready_percent = 80;
      env.pause.value = 8'h7F;
      for (int i = 0; i < BacklogPackets; i++)
        void'(env.packet(env.rng.range(0, LowerQueues - 1), test.mixed_length()));
      test.wait_ingress();
      env.cycles(500);
      pushed_before = test.pushed_total();
      ambiguous_before = env.model.ambiguous;

      // Storm against the running egress
      env.pause.value = 8'h00;
      fork
        env.sweep_registers(Never, 400);
      join_none
      test.run_storm();
      test.wait_ingress();
      env.cycles(200);
      env.stop_sweep();

      // Exact counters at a quiet point, once the packet on the wire is out,
      // then a fast drain
      env.pause.value = 8'hFF;
      env.cycles(200);
      while ((env.mac.in_packet || env.mac.presented) && error_count < error_limit) env.cycles(1);
      env.cycles(200);
      env.check_registers(0);
      test.tally();
      test.report_storm(pushed_before, ambiguous_before);
      env.pause.value = 8'h00;
      env.mac.set_rate(0);
      env.mac.ready_percent = 100;
      env.wait_drained();
      env.check_registers();
    endtask
  endclass
endpackage
