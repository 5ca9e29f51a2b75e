// Video storm against a running egress, and the queue monitor of its cover points
package utm_storm_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;

  class utm_storm_egress_test;
    localparam int PortRate = 182044;
    localparam int FirstVideoQueue = 40;
    localparam int LowerQueues = 40;
    localparam int BacklogPackets = 400;
    localparam int StormPackets = 2000;
    localparam int Rounds = 3;
    localparam int LowerReserve = 16;
    localparam int StormMargin = 64;

    utm_env env;
    utm_packet storm[$];

    // Most packets are short, so that many victims are whole queues
    function int mixed_length();
      int pick = env.rng.range(0, 99);
      if (pick < 55) return MinLenBytes;
      if (pick < 80) return env.rng.range(MinLenBytes + 1, 512);
      if (pick < 95) return env.rng.range(513, 1518);
      return env.rng.range(1519, MaxLenBytes);
    endfunction

    // Shared space left once the packets still waiting at the ingress are in
    function int free_after_waiting();
      int f = env.model.free_space(env.model.branches[0].occupancy, env.shadow);
      foreach (env.ingress.waiting[i]) f -= env.ingress.waiting[i].cells();
      return f;
    endfunction

    task wait_ingress();
      while (!env.ingress.idle() && error_count < error_limit) env.cycles(50);
    endtask

    function longint pushed_total();
      longint sum = 0;
      foreach (env.model.branches[0].pushed[q]) sum += env.model.branches[0].pushed[q];
      return sum;
    endfunction

    // Arrival rate at the ingress, and what the storm did once the model is settled
    function void report_storm(int round, longint pushed_before);
      utm_state st = env.model.branches[0];
      longint span = storm[storm.size()-1].t_first - storm[0].t_first;
      int admitted = 0;
      foreach (storm[i]) if (st.status[storm[i].id] == StAdmitted) admitted++;
      note($sformatf("storm %0d: %0d arrivals of %0d bytes in %0d cycles, %.2f cycles per arrival",
                     round, storm.size(), MinLenBytes, span, real'(span) / real'(storm.size() - 1)));
      note($sformatf("storm %0d: %0d arrivals admitted, %0d victims", round, admitted,
                     pushed_total() - pushed_before));
      if (pushed_total() == pushed_before) fail($sformatf("storm %0d evicted nothing", round));
    endfunction

    // One storm: the backlog fills while the link partner holds classes 0 to
    // 6, video takes the shared space left, and the storm starts together
    // with the egress
    task storm_round(int round);
      int fill;
      int count;
      int evictable = 0;
      longint pushed_before = pushed_total();
      storm.delete();
      env.mac.set_rate(PortRate);
      env.mac.ready_percent = 80;
      env.pause.value = 8'h7F;
      for (int i = 0; i < BacklogPackets; i++)
        void'(env.packet(env.rng.range(0, LowerQueues - 1), mixed_length()));
      wait_ingress();
      env.cycles(500);

      // The storm stops short of the evictable space, because once that is
      // used up each arrival is admitted or dropped by whether a release came
      // before it, and a release is known only within its packet's serialization
      for (int k = 0; k < 5; k++) evictable += max2(0, env.model.branches[0].occupancy[k] - LowerReserve);
      fill = free_after_waiting() / 32 + 4;
      count = int'(min2(StormPackets, evictable - 32 * 4 - StormMargin));
      note($sformatf("storm %0d: %0d cells evictable before the video fill, %0d arrivals", round, evictable,
                     count));
      for (int i = 0; i < fill; i++) void'(env.packet(FirstVideoQueue + i % 8, 32 * CellBytes));
      for (int i = 0; i < count; i++) storm.push_back(env.packet(FirstVideoQueue + i % 8, MinLenBytes));
      while (!storm[0].started && error_count < error_limit) env.cycles(1);
      env.pause.value = 8'h00;
      fork
        env.sweep_registers(Never, 400);
      join_none
      wait_ingress();
      env.cycles(200);
      env.stop_sweep();

      // Exact counters at a quiet point, then a fast drain
      env.pause.value = 8'hFF;
      env.cycles(2000);
      env.check_registers(0);
      report_storm(round, pushed_before);
      env.pause.value = 8'h00;
      env.mac.set_rate(0);
      env.mac.ready_percent = 100;
      env.wait_drained();
      env.check_registers();
    endtask

    static task run(utm_env env);
      utm_storm_egress_test test = new();
      utm_config cfg;
      int unsigned refused_before = refused_pops;
      int unsigned meets_before = pop_eviction_meets;
      test.env = env;
      env.watchdog = 1_000_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.lookahead = 4;
      for (int k = 0; k < 5; k++) cfg.klass[k].reserve = LowerReserve;
      env.configure(cfg);
      for (int round = 0; round < Rounds; round++) test.storm_round(round);
      note($sformatf("storms: %0d pops refused, %0d pops and evictions of one packet that met in one cycle",
                     refused_pops - refused_before, pop_eviction_meets - meets_before));
      if (refused_pops == refused_before) fail("no pop was refused during the storms");
      if (pop_eviction_meets == meets_before) fail("no pop met the eviction of its packet in the same cycle");
      env.require_cover("pushout", 10);
    endtask
  endclass
endpackage
