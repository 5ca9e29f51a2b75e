// Top-level tests, selected by name
package utm_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;

  // Port rates at 450 MHz in bytes per cycle with 16 fraction bits
  localparam int Rate100M = 1820;
  localparam int Rate2G5 = 45511;
  localparam int Rate10G = 182044;

  localparam int AudioQueue = 56;
  localparam int VideoQueue = 40;

  // Serialization of the longest packet at a port rate, and the audio target
  function automatic longint jumbo_cycles(int rate);
    return (longint'(MaxLenBytes) << 16) / rate;
  endfunction

  function automatic longint audio_target(int rate);
    return jumbo_cycles(rate) + 100;
  endfunction

  // Helpers
  function automatic void check_delivery(utm_env env);
    int admitted = 0;
    foreach (env.model.packets[i]) begin
      utm_packet p = env.model.packets[i];
      if (p.epoch == env.model.epoch && env.model.branches[0].status[i] == StAdmitted) admitted++;
    end
    if (admitted == 0) fail("the model admitted no packet, so the test checks nothing");
    note($sformatf("%0d packets admitted by the model, %0d left the block", admitted,
                   env.mac.packets_out));
  endfunction

  function automatic int mixed_length(utm_env env);
    int pick = env.rng.range(0, 99);
    if (pick < 45) return env.rng.range(MinLenBytes, 256);
    if (pick < 80) return env.rng.range(257, 1518);
    if (pick < 95) return env.rng.range(1519, 4000);
    return env.rng.range(4001, MaxLenBytes);
  endfunction

  function automatic int imix_length(utm_env env);
    int pick = env.rng.range(0, 99);
    if (pick < 55) return env.rng.range(MinLenBytes, 128);
    if (pick < 85) return env.rng.range(129, 700);
    if (pick < 98) return env.rng.range(701, 1518);
    return MaxLenBytes;
  endfunction

  function automatic int queue_of_class(utm_env env, int k);
    int members[$];
    for (int q = 0; q < NumQueues; q++) if (env.shadow.queue_class[q] == k) members.push_back(q);
    if (members.size() == 0) return -1;
    return members[env.rng.range(0, members.size() - 1)];
  endfunction

  // Nothing moves once the ingress is done, so the model is exact
  task automatic settle(utm_env env, int quiet = 200);
    env.wait_sent();
    env.cycles(quiet);
    env.model.flush(cycle);
  endtask

  task automatic pause_all(utm_env env);
    env.pause.value = 8'hFF;
    env.cycles(4);
  endtask

  task automatic resume_all(utm_env env);
    env.pause.value = 8'h00;
  endtask

  // Random traffic on every queue
  function automatic void random_traffic(utm_env env, int count, int mismatch_percent = 0);
    for (int i = 0; i < count; i++) begin
      int q = env.rng.range(0, NumQueues - 1);
      int k = env.shadow.queue_class[q];
      if (mismatch_percent > 0 && env.rng.chance(mismatch_percent)) k = (k + 1) % NumClasses;
      void'(env.packet(q, mixed_length(env), LenOk, k));
    end
  endfunction

  // Closed loop source: each listed queue keeps a few packets in the block
  function automatic bit in_block(utm_env env, utm_packet p);
    if (p.done || p.aborted) return 0;
    if (p.decided && env.model.branches[0].status[p.id] != StAdmitted) return 0;
    return 1;
  endfunction

  task automatic keep_backlog(utm_env env, int queues[$], int depth, longint until_cycle,
                              int kind = 0);
    utm_packet open[NumQueues][$];
    while (cycle < until_cycle && !env.stop_sources && error_count < error_limit) begin
      foreach (queues[i]) begin
        int q = queues[i];
        utm_packet keep[$];
        foreach (open[q][j]) if (in_block(env, open[q][j])) keep.push_back(open[q][j]);
        open[q] = keep;
        if (open[q].size() < depth) begin
          int length = (kind == 1) ? MaxLenBytes : (kind == 2) ? imix_length(env) :
              env.rng.range(MinLenBytes, 512);
          open[q].push_back(env.packet(q, length));
        end
      end
      env.cycles(4);
    end
  endtask

  // Counter reads at random points while traffic runs
  task automatic random_reads(utm_env env, longint until_cycle, int interval = 2000);
    while (cycle < until_cycle && error_count < error_limit) begin
      probe_t request;
      env.cycles(env.rng.range(interval / 2, interval));
      request.index = env.rng.range(0, NumQueues - 1);
      request.kind = env.rng.chance(50) ? ReadPushout : ReadDrop;
      request.after = cycle;
      env.model.ask(request);
    end
  endtask

  class utm_smoke_test;
    static task run(utm_env env);
      env.watchdog = 60_000;
      env.reset();
      for (int i = 0; i < 12; i++) void'(env.packet(9, env.random_length(MinLenBytes, 1518)));
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Random traffic with TREADY backpressure and an overloaded buffer
  class utm_random_backpressure_test;
    static task run(utm_env env);
      env.watchdog = 3_000_000;
      env.reset();
      env.ingress.gap_percent = 15;
      env.mac.ready_percent = 55;
      random_traffic(env, 1500, 2);
      fork
        random_reads(env, cycle + 120_000);
        env.sweep_registers(cycle + 150_000);
        begin
          env.cycles(env.read_rng.range(20_000, 60_000));
          env.clear_marks();
        end
      join_none
      env.wait_drained(300);
      wait fork;
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Every kind of length error among good packets of the same queues
  class utm_length_errors_test;
    static task run(utm_env env);
      utm_config cfg;
      int value;
      length_error_e kinds[5] = '{LenShort, LenLong, LenLastEarly, LenLastLate, LenBadKeep};
      env.watchdog = 400_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.irq_enable = 1 << ErrorLength;
      env.configure(cfg);
      env.mac.ready_percent = 70;
      for (int round = 0; round < 6; round++) begin
        foreach (kinds[i]) begin
          int q = env.rng.range(0, 47);
          int length;
          void'(env.packet(q, mixed_length(env)));
          case (kinds[i])
            LenShort: length = (round % 2) ? env.rng.range(1, MinLenBytes - 1) : MinLenBytes - 1;
            LenLong: length = (round % 2) ? env.rng.range(MaxLenBytes + 1, 16383) : MaxLenBytes + 1;
            LenLastEarly, LenLastLate: length = (round % 3 == 0) ? MinLenBytes : mixed_length(env);
            default: length = mixed_length(env);
          endcase
          void'(env.packet(q, length, kinds[i]));
          void'(env.packet(q, mixed_length(env)));
        end
      end
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
      if (env.ctrl.irq !== 1'b1) fail("irq is low after length errors with LENGTH_ERROR enabled");

      // Clear the sticky bit
      env.write(RegError, 1 << ErrorLength);
      env.model.clear_errors(1 << ErrorLength);
      env.read(RegError, value);
      if (value & (1 << ErrorLength)) fail("ERROR.LENGTH_ERROR stays set after a write of one");
      env.cycles(2);
      if (env.ctrl.irq !== 1'b0) fail("irq stays high after the error bit was cleared");
      void'(env.packet(3, 200));
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // Fill past every pool with the egress paused, drain, then fill again
  class utm_full_buffer_test;
    static task run(utm_env env);
      env.watchdog = 3_000_000;
      env.reset();
      pause_all(env);
      random_traffic(env, 2200);
      fork
        env.sweep_registers(Never, 1000);
      join_none
      settle(env);
      env.stop_sweep();
      env.check_registers(0);
      note($sformatf("full buffer holds %0d cells", env.model.branches[0].total()));
      if (env.model.covered("drop_reason_4") == 0) fail("the fill never reached a threshold");

      resume_all(env);
      env.wait_drained(300);
      env.check_registers();

      // The pools are whole again after the drain
      pause_all(env);
      for (int k = 0; k < NumClasses; k++) begin
        for (int i = 0; i < 40; i++) begin
          int q = queue_of_class(env, k);
          void'(env.packet(q, (k == 7) ? 2560 : MaxLenBytes));
        end
      end
      random_traffic(env, 300);
      settle(env);
      env.check_registers(0);
      for (int k = 0; k < NumClasses; k++) begin
        if (env.model.branches[0].occupancy[k] < env.shadow.klass[k].reserve)
          fail($sformatf("class %0d holds %0d cells after the refill, under its reserve %0d", k,
                         env.model.branches[0].occupancy[k], env.shadow.klass[k].reserve));
      end
      resume_all(env);
      env.wait_drained(300);
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Queues of one packet, and a link meeting the pop of the only packet
  class utm_one_packet_queues_test;
    static task run(utm_env env);
      int order[$];
      env.watchdog = 1_500_000;
      env.reset();
      for (int round = 0; round < 3; round++) begin
        order.delete();
        for (int q = 0; q < NumQueues; q++) order.push_back(q);
        order.shuffle();
        foreach (order[i]) begin
          utm_packet p = env.packet(order[i], mixed_length(env));
          p.gap_before = env.rng.range(0, 40);
        end
        env.wait_drained();
      end
      for (int i = 0; i < 150; i++) begin
        longint out_before = env.mac.packets_out;
        utm_packet p = env.packet(21, env.rng.range(MinLenBytes, 300));
        p.gap_before = env.rng.range(0, 12);
        while (env.mac.packets_out == out_before && !env.mac.presented) env.cycles(1);
        env.cycles(env.rng.range(0, 6));
      end
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Shortest and longest packets and every last-beat fill
  class utm_packet_sizes_test;
    static task run(utm_env env);
      int lengths[$];
      env.watchdog = 1_500_000;
      env.reset();
      env.mac.ready_percent = 80;
      for (int length = MinLenBytes; length <= MinLenBytes + 2 * BeatBytes; length++) lengths.push_back(length);
      for (int length = CellBytes - 8; length <= CellBytes + 8; length++) lengths.push_back(length);
      for (int length = MaxLenBytes - 2 * BeatBytes; length <= MaxLenBytes; length++) lengths.push_back(length);
      lengths.push_back(1500);
      lengths.push_back(1518);
      lengths.shuffle();
      foreach (lengths[i]) void'(env.packet(env.rng.range(0, 55), lengths[i]));
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Reset in mid-traffic, then an access on every port in the first cycle after it
  class utm_reset_traffic_test;
    static task run(utm_env env);
      env.watchdog = 2_000_000;
      env.ingress.drive_in_reset = 1;
      env.reset();
      env.mac.ready_percent = 70;
      fork
        env.sweep_registers(Never, 1000);
      join_none
      for (int round = 0; round < 4; round++) begin
        random_traffic(env, 150);
        env.cycles(env.rng.range(1500, 5000));
        if (round == 3) break;
        env.reset(round + 2, 1);
      end
      if (env.first_cycle_resets != 3) fail($sformatf("%0d resets checked the first cycle", env.first_cycle_resets));
      env.wait_drained();
      env.stop_sweep();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Started from a random state of every flop and RAM
  class utm_random_init_test;
    static task run(utm_env env);
      int value;
      env.watchdog = 1_000_000;
      env.reset(2);
      env.read(RegStatus, value);
      if (value != 0) fail($sformatf("STATUS reads %h after reset", value));
      env.read(RegPortCtrl, value);
      if (value != 'h0004_1400) fail($sformatf("PORT_CTRL reads %h after reset", value));
      env.check_registers();
      env.mac.ready_percent = 75;
      random_traffic(env, 400);
      fork
        env.sweep_registers(Never, 1000);
      join_none
      env.wait_drained();
      env.stop_sweep();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // A new queue-to-class map committed while packets arrive and leave
  class utm_map_rewrite_test;
    static task run(utm_env env);
      utm_config cfg;
      env.watchdog = 2_000_000;
      env.reset();
      env.ingress.gap_percent = 40;
      env.mac.ready_percent = 70;
      random_traffic(env, 250);
      fork
        random_reads(env, cycle + 20_000);
        env.sweep_registers(cycle + 30_000, 1000);
      join_none
      env.cycles(3000);
      cfg = env.shadow.copy();
      for (int q = 0; q < 8; q++) cfg.queue_class[q] = 2;
      for (int q = 8; q < 16; q++) cfg.queue_class[q] = 0;
      for (int q = 40; q < 44; q++) cfg.queue_class[q] = 4;
      cfg.queue_class[30] = 6;
      cfg.queue_class[50] = 1;
      env.configure(cfg);
      random_traffic(env, 250);
      env.cycles(2000);

      // Second map with the egress paused, checked while packets wait
      pause_all(env);
      cfg = env.shadow.copy();
      for (int q = 0; q < 8; q++) cfg.queue_class[q] = 3;
      cfg.queue_class[20] = 0;
      random_traffic(env, 150);
      env.cycles(500);
      env.configure(cfg);
      random_traffic(env, 100);
      settle(env);
      env.check_registers(0);
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
      env.require_cover("class_moved_at_egress", 0);
    endtask
  endclass

  // Video evicts lower classes from the tails of their queues
  class utm_pushout_test;
    static task run(utm_env env);
      env.watchdog = 2_000_000;
      env.reset();
      pause_all(env);
      for (int i = 0; i < 900; i++) void'(env.packet(env.rng.range(0, 39), env.rng.range(MinLenBytes, 1518)));
      for (int i = 0; i < 400; i++) void'(env.packet(env.rng.range(40, 47), mixed_length(env)));
      settle(env);
      env.check_registers(0);
      env.require_cover("pushout");
      env.require_cover("pushout_several");
      env.require_cover("drop_reason_3");
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Buffer with no shared space left, so every video arrival must evict
  task automatic fill_for_pushout(utm_env env, int lower_length);
    for (int i = 0; i < 700; i++) void'(env.packet(env.rng.range(0, 7), lower_length));
    settle(env, 100);
    while (free_now(env) > 0) begin
      void'(env.packet(VideoQueue + env.rng.range(0, 7), MinLenBytes));
      if (env.ingress.waiting.size() > 64) settle(env, 50);
    end
    settle(env, 100);
  endtask

  function automatic int free_now(utm_env env);
    utm_state st = env.model.branches[0];
    int f = NumCells;
    for (int k = 0; k < NumClasses; k++) begin
      int floor = env.shadow.klass[k].reserve + (env.shadow.klass[k].lossless ? env.shadow.klass[k].headroom : 0);
      f -= (st.occupancy[k] > floor) ? st.occupancy[k] : floor;
    end
    foreach (env.ingress.waiting[i]) f -= env.ingress.waiting[i].cells();
    return f;
  endfunction

  // A lower-class packet still being written when a video arrival needs room
  class utm_pushout_tail_arriving_test;
    static task run(utm_env env);
      env.watchdog = 2_000_000;
      env.reset();
      pause_all(env);
      fill_for_pushout(env, MinLenBytes);
      for (int i = 0; i < 48; i++) begin
        utm_packet lower = env.packet(env.rng.range(0, 7), env.rng.range(MinLenBytes, 300));
        utm_packet video = env.packet(VideoQueue + env.rng.range(0, 7), env.rng.range(MinLenBytes, 400));
        video.gap_before = i % 24;
        settle(env, 80);
        env.check_registers(0);
      end
      env.require_cover("pushout_decision_with_link_pending");
      resume_all(env);
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // An arrival larger than everything evictable is dropped and evicts nothing
  class utm_pushout_too_large_test;
    static task run(utm_env env);
      env.watchdog = 1_000_000;
      env.reset();
      pause_all(env);
      fill_for_pushout(env, 3 * CellBytes);
      for (int i = 0; i < 30; i++) void'(env.packet(env.rng.range(40, 47), MaxLenBytes));
      for (int i = 0; i < 30; i++) void'(env.packet(env.rng.range(40, 47), 1500));
      for (int i = 0; i < 10; i++) void'(env.packet(env.rng.range(40, 47), MaxLenBytes));
      settle(env);
      env.check_registers(0);
      env.require_cover("drop_reason_3");
      env.require_cover("pushout");
      resume_all(env);
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // Audio held by the link partner while its reserve fills; the source honours XOFF
  class utm_audio_pause_full_test;
    static task run(utm_env env);
      int drops;
      env.watchdog = 1_500_000;
      env.reset();
      env.ingress.xoff_delay = 900;
      env.pause.value = 8'h80;
      for (int i = 0; i < 360; i++) begin
        void'(env.packet(AudioQueue + env.rng.range(0, 7), 372));
        if (i % 3 == 0) void'(env.packet(env.rng.range(0, 39), env.rng.range(MinLenBytes, 1518)));
      end
      env.cycles(40_000);
      if (!env.saw_xoff[7]) fail("pause_tx[7] never rose while audio was held");
      env.wait_blocked();
      env.model.flush(cycle);
      env.check_registers(0);
      resume_all(env);
      env.wait_drained();
      env.check_registers();
      drops = 0;
      for (int q = AudioQueue; q < AudioQueue + 8; q++) drops += int'(env.model.branches[0].dropped[q]);
      if (drops != 0) fail($sformatf("%0d audio packets were dropped", drops));
    endtask
  endclass

  // No audio drop at a port rate, with video filling the rest of the buffer
  class utm_audio_no_drop_test;
    static task run(utm_env env, int rate, int lookahead);
      utm_config cfg;
      int drops;
      longint end_cycle;
      env.watchdog = 3_000_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.lookahead = lookahead;
      env.configure(cfg);
      env.mac.set_rate(rate);
      env.ingress.xoff_delay = 900;

      for (int i = 0; i < 600; i++) void'(env.packet(env.rng.range(0, 39), env.rng.range(MinLenBytes, 1518)));
      for (int i = 0; i < 700; i++) void'(env.packet(env.rng.range(40, 47), mixed_length(env)));
      for (int burst = 0; burst < 6; burst++) begin
        for (int i = 0; i < 120; i++) begin
          utm_packet p = env.packet(AudioQueue + env.rng.range(0, 7), env.rng.range(300, 400));
          if (i == 0) p.gap_before = 2000;
        end
        for (int i = 0; i < 100; i++) void'(env.packet(env.rng.range(40, 47), mixed_length(env)));
      end
      // At 100 Mb/s the audio queue takes far longer than the window to drain
      // to XON, so the run ends once the source holds only paused audio
      end_cycle = cycle + ((rate < Rate2G5) ? 400_000 : 300_000);
      while (cycle < end_cycle && !env.ingress.idle() &&
             !(rate < Rate2G5 && env.ingress.current == null && env.all_blocked()))
        env.cycles(100);
      env.ingress.waiting.delete();
      while (env.ingress.current != null) env.cycles(1);
      pause_all(env);
      env.mac.set_rate(0);
      env.cycles(2000);
      env.model.flush(cycle);
      env.check_registers(0);
      if (!env.saw_xoff[7]) fail("audio never reached XOFF, so the test shows nothing");
      drops = 0;
      for (int q = AudioQueue; q < AudioQueue + 8; q++) drops += int'(env.model.branches[0].dropped[q]);
      if (drops != 0) fail($sformatf("%0d audio packets were dropped", drops));
      note($sformatf("audio peak occupancy %0d cells of %0d", env.model.branches[0].peak[7],
                     env.shadow.klass[7].reserve + env.shadow.klass[7].headroom));
    endtask
  endclass

  // Audio latency behind jumbo packets at a port rate, with the port shaper at
  // that rate and a burst of zero, or with the port shaper off and only the MAC
  // taking that rate
  class utm_audio_latency_test;
    static task run(utm_env env, int rate, int lookahead, int samples, bit shaped = 1);
      utm_config cfg;
      longint serial = jumbo_cycles(rate);
      longint limit = audio_target(rate);
      longint worst = 0;
      int lower[$];
      env.watchdog = 200_000 + (samples + 1) * (serial + 2000) * 2;
      env.reset();
      cfg = env.shadow.copy();
      cfg.port_shaped = shaped;
      if (shaped) begin
        cfg.port_rate = rate;
        cfg.port_burst = 0;
      end
      cfg.lookahead = lookahead;
      env.configure(cfg);
      env.mac.set_rate(rate);
      for (int q = 0; q < 40; q += 9) lower.push_back(q);
      fork
        keep_backlog(env, lower, 2, Never, 1);
      join_none
      env.cycles(int'(min2(serial * 2, 20_000)));
      for (int i = 0; i < samples; i++) begin
        utm_packet p;
        env.cycles(env.rng.range(0, int'(serial)));
        p = env.packet(AudioQueue + (i % 8), env.rng.range(MinLenBytes, 372));
        while (!p.seen && error_count < error_limit) env.cycles(1);
        while (!p.done && error_count < error_limit) env.cycles(1);
        if (p.t_present - p.t_last > worst) worst = p.t_present - p.t_last;
        if (p.t_present - p.t_last > limit)
          fail($sformatf("%s waited %0d cycles, over the target of %0d", p.describe(),
                         p.t_present - p.t_last, limit));
      end
      note($sformatf("audio latency: worst %0d cycles, target %0d, margin %0d", worst, limit,
                     limit - worst));
      env.stop_sources = 1;
      wait fork;
      pause_all(env);
      env.mac.set_rate(0);
      env.wait_blocked();
      settle(env);
      env.check_registers(0);
    endtask
  endclass

  // Audio arrivals stepped across a stream of jumbo packets at one port rate,
  // once with the port shaper at that rate and a burst of zero and once with
  // the shaper off and only the MAC taking that rate. The phase of an arrival
  // is the cycle of its last beat less the cycle in which the jumbo ahead of
  // it left with its last beat. Each phase within Window of that cycle is
  // taken, and the rest of one period every Step cycles.
  //
  // Only one audio packet is in the block at a time, so each one reaches an
  // empty audio queue. Every audio packet is 64 bytes, so the phase of its
  // last beat is the only thing that changes from one sample to the next. The
  // lower classes hold two jumbos a queue, and the queue of each jumbo that
  // has started to leave gets a new one once the audio packet shows, or right
  // behind its last beat where the next one could otherwise meet the new
  // jumbos on the ingress.
  class utm_audio_latency_sweep_test;
    localparam int Window = 64;
    localparam int Step = 32;
    localparam int RefillCycles = 700;
    localparam int Retries = 3;

    utm_env env;
    utm_packet jumbos[$];
    utm_packet gone[$];
    longint period;
    int end_skew;
    int push_delay = 1;
    longint worst;
    int worst_phase;
    int samples;
    bit reached[int];

    // The first jumbo to show at the egress after cycle t. Those that showed
    // earlier are moved to the jumbos that left.
    task next_jumbo(longint t, output utm_packet jumbo);
      jumbo = null;
      while (jumbo == null && error_count < error_limit) begin
        utm_packet waiting[$];
        foreach (jumbos[i]) begin
          if (!jumbos[i].seen) waiting.push_back(jumbos[i]);
          else if (jumbos[i].t_present <= t) gone.push_back(jumbos[i]);
          else jumbo = jumbos[i];
        end
        jumbos = waiting;
        if (jumbo == null) env.cycles(1);
      end
    endtask

    // Cycle in which the MAC will take the last beat of the jumbo ahead,
    // found by running a copy of its wire forward from the end of this cycle.
    // The design holds TVALID from the first beat to the last, so only the
    // wire decides when each beat goes.
    task end_of(utm_packet ahead, output longint last_beat);
      longint segments[$];
      bit gaps[$];
      longint data;
      int left;
      bit ready;
      @(negedge env.mac.vif.clk);
      segments = env.mac.segment_bytes;
      gaps = env.mac.segment_gap;
      data = env.mac.queued_data;
      left = ahead.beats - ((env.mac.current == ahead) ? env.mac.keeps.size() : 0);
      ready = env.mac.vif.tready === 1'b1;
      last_beat = cycle - 1 + end_skew;
      while (left > 0) begin
        longint budget = env.mac.rate;
        last_beat++;
        if (ready) begin
          int bytes = (left == 1) ? ahead.length - (ahead.beats - 1) * BeatBytes : BeatBytes;
          segments.push_back(longint'(bytes) << 16);
          gaps.push_back(0);
          data += longint'(bytes) << 16;
          left--;
        end
        while (budget > 0 && segments.size() > 0) begin
          longint take = min2(budget, segments[0]);
          segments[0] -= take;
          budget -= take;
          if (!gaps[0]) data -= take;
          if (segments[0] == 0) begin
            void'(segments.pop_front());
            void'(gaps.pop_front());
          end
        end
        ready = data + (longint'(BeatBytes) << 16) <= (longint'(env.mac.buffer_bytes) << 16);
      end
    endtask

    // A new jumbo for the queue of every one that left
    function void refill();
      foreach (gone[i]) jumbos.push_back(env.packet(gone[i].queue, MaxLenBytes));
      gone.delete();
    endfunction

    // One audio packet whose last beat is aimed at the given phase behind the
    // next jumbo to start after cycle t. A phase that can no longer be aimed
    // at takes the jumbo after. The audio packet is returned once it shows.
    task measure(int phase, longint t, longint limit, output utm_packet audio);
      utm_packet ahead;
      int beats = beats_of_length(MinLenBytes);
      longint last_beat;
      longint push;
      longint pushed;
      bit clear;
      bit behind;
      audio = null;
      forever begin
        next_jumbo(t, ahead);
        if (ahead == null) return;
        gone.push_back(ahead);
        end_of(ahead, last_beat);
        push = last_beat + phase - (beats - 1) - push_delay;
        if (push > cycle) break;
        refill();
        t = ahead.t_present;
      end

      behind = push - cycle < RefillCycles * gone.size();
      while (cycle < push) env.cycles(1);
      pushed = cycle;
      clear  = env.ingress.idle();
      audio  = env.packet(AudioQueue + samples % 8, MinLenBytes);
      while (!audio.finished && error_count < error_limit) env.cycles(1);
      if (behind) refill();
      while (!audio.seen && error_count < error_limit) env.cycles(1);
      refill();
      if (!audio.seen) return;

      // The jumbo ahead has left once the audio packet shows
      if (clear) push_delay = int'(audio.t_last - pushed) - (beats - 1);
      if (debug)
        note($sformatf(
             "audio aimed at phase %0d behind %s ends at %0d, %0d cycles after the jumbo's first beat",
             phase,
             ahead.describe(),
             audio.t_last - ahead.t_out_last,
             audio.t_last - ahead.t_present
             ));
      phase = int'(audio.t_last - ahead.t_out_last);
      if (phase >= -Window && phase <= Window) reached[phase] = 1;
      samples++;
      if (audio.t_present - audio.t_last > worst) begin
        worst = audio.t_present - audio.t_last;
        worst_phase = phase;
      end
      if (audio.t_present - audio.t_last > limit)
        fail($sformatf(
             "%s, %0d cycles from the last beat of %s, waited %0d cycles, over the target of %0d",
             audio.describe(),
             phase,
             ahead.describe(),
             audio.t_present - audio.t_last,
             limit
             ));
    endtask

    static task sweep(utm_env env, string setting, int rate, bit shaped);
      utm_audio_latency_sweep_test test = new();
      utm_config cfg;
      utm_packet first;
      utm_packet second;
      utm_packet audio;
      longint predicted;
      longint after;
      longint limit = audio_target(rate);
      int phases[$];
      string missing;
      test.env = env;
      env.reset();
      resume_all(env);
      cfg = env.shadow.copy();
      cfg.port_shaped = shaped;
      if (shaped) begin
        cfg.port_rate  = rate;
        cfg.port_burst = 0;
      end
      cfg.lookahead = 4;
      env.configure(cfg);
      env.mac.set_rate(rate);
      for (int q = 0; q < 40; q += 9) begin
        test.jumbos.push_back(env.packet(q, MaxLenBytes));
        test.jumbos.push_back(env.packet(q, MaxLenBytes));
      end

      // Period of the stream, and the copy of the wire against the cycle
      // numbers of the egress
      test.next_jumbo(0, first);
      test.next_jumbo(first.t_present, second);
      if (first == null || second == null) return;
      test.gone.push_back(first);
      test.gone.push_back(second);
      test.refill();
      test.end_of(second, predicted);
      while (!second.done && error_count < error_limit) env.cycles(1);
      test.period   = second.t_out_last - first.t_out_last;
      test.end_skew = int'(second.t_out_last - predicted);

      // One period of phases, every one near the jumbo's last beat
      for (int phase = Window - int'(test.period) + 1; phase < -Window; phase += Step)
        phases.push_back(phase);
      for (int phase = -Window; phase <= Window; phase++) phases.push_back(phase);
      after = second.t_present;
      foreach (phases[i]) begin
        test.measure(phases[i], after, limit, audio);
        if (audio == null || !audio.seen) return;
        after = audio.t_present;
      end

      // Phases that the aim missed by a cycle
      for (int round = 0; round < Retries; round++) begin
        for (int phase = -Window; phase <= Window; phase++) begin
          if (test.reached.exists(phase)) continue;
          test.measure(phase, after, limit, audio);
          if (audio == null || !audio.seen) return;
          after = audio.t_present;
        end
      end
      missing = "";
      for (int phase = -Window; phase <= Window; phase++)
        if (!test.reached.exists(phase)) missing = {missing, $sformatf(" %0d", phase)};
      if (missing != "") fail($sformatf("%s: no audio packet ended at phases%s", setting, missing));

      note($sformatf(
           "%s: %0d audio packets, jumbo period %0d cycles, phases %0d to %0d, wire copy %0d cycles off",
           setting,
           test.samples,
           test.period,
           phases[0],
           Window,
           test.end_skew
           ));
      note($sformatf(
           "audio latency %s: worst %0d cycles, target %0d, margin %0d, at phase %0d",
           setting,
           test.worst,
           limit,
           limit - test.worst,
           test.worst_phase
           ));
      pause_all(env);
      env.mac.set_rate(0);
      env.wait_blocked();
      settle(env);
      env.check_registers(0);
    endtask

    // A sample takes at most two jumbo periods, and the phases near the last
    // beat are allowed to be taken twice
    static task run(utm_env env, int rate);
      longint serial = jumbo_cycles(rate);
      longint budget = serial / Step + 2 * (2 * Window + 1);
      env.watchdog = cycle + 2 * 2 * budget * (serial + 200);
      sweep(env, "with the port shaper at the port rate", rate, 1);
      sweep(env, "with the port shaper off", rate, 0);
    endtask
  endclass

  // Walk reads near queue operations and admission answers, counted by the
  // bound monitor utm_tb_walk_cover. An offset is the cycle in which the walk
  // read the queue minus the cycle in which the queue manager took the
  // operation. An answer time runs from the cycle admission took the request
  // to the cycle of its answer.
  localparam int WalkNearPop = 0;
  localparam int WalkNearUnlink = 1;
  localparam int WalkNearLink = 2;
  localparam int WalkKinds = 3;
  localparam int WalkOffsetLow = -6;
  localparam int WalkOffsetHigh = 6;
  localparam int MaxRunVictims = 8;
  int walk_offsets[WalkKinds][WalkOffsetHigh-WalkOffsetLow+1];
  longint walk_read_cycle[NumQueues];
  longint last_operation[WalkKinds][NumQueues];
  int answer_count[MaxRunVictims+1];
  longint answer_cycles[MaxRunVictims+1];
  longint answer_longest[MaxRunVictims+1];
  bit run_active;
  bit link_waiting;
  int link_waiting_queue;
  longint commit_cycle;
  bit commit_in_run;
  int commit_link_queue;

  // Admission answers and refused pops, kept by the same monitor while a test
  // sets log_queue_events. The cycles are those of the monitor's edges.
  typedef struct {
    longint request;
    longint answer;
  } answer_t;

  typedef struct {
    int queue;
    longint taken;
  } refused_pop_t;

  bit log_queue_events;
  answer_t answer_log[$];
  refused_pop_t refused_log[$];

  // 64-byte video every four cycles, each evicting one 64-byte packet, then
  // storms that need two and four victims an arrival. The time a run takes is
  // specified from the cycle admission takes the request, which the ports do
  // not show, and those arrivals are longer in beats than their runs, so the
  // two storms are reported and not checked.
  class utm_video_storm_test;
    // Video arrivals back to back that each evict the given number of 64-byte
    // packets, as short as their cells allow. The cycles per arrival are
    // measured at the ingress, and the answer times by the walk monitor.
    static task video_storm_of(utm_env env, int victims, int count, output real per_arrival);
      int length = (victims == 1) ? MinLenBytes : (victims - 1) * CellBytes + 1;
      utm_packet storm[$];
      longint first = -1;
      longint last = -1;
      int evicting = 0;
      per_arrival = 0.0;
      pause_all(env);
      fill_for_pushout(env, MinLenBytes);
      foreach (answer_count[i]) begin
        answer_count[i] = 0;
        answer_cycles[i] = 0;
        answer_longest[i] = 0;
      end
      for (int i = 0; i < count; i++) storm.push_back(env.packet(VideoQueue + (i % 8), length));
      settle(env);
      foreach (storm[i]) begin
        if (storm[i].outcomes == 1 && storm[i].admitted && storm[i].victim_count == victims) begin
          if (first < 0) first = storm[i].t_first;
          last = storm[i].t_first;
          evicting++;
        end
      end
      if (evicting < count / 3) begin
        fail($sformatf("only %0d of %0d storm arrivals evicted %0d packets each", evicting, count, victims));
      end else if (answer_count[victims] == 0) begin
        fail($sformatf("the walk monitor saw no answer after a run of %0d victims", victims));
      end else begin
        per_arrival = real'(last - first) / real'(evicting - 1);
        note($sformatf({"video storm of %0d arrivals of %0d bytes that each evict %0d: %.2f cycles per ",
                        "arrival, answer %.2f cycles after the request on average and %0d at most"},
                       evicting, length, victims, per_arrival,
                       real'(answer_cycles[victims]) / real'(answer_count[victims]),
                       answer_longest[victims]));
      end
      env.check_registers(0);
      resume_all(env);
      env.wait_drained();
      env.check_registers();
    endtask

    static task run(utm_env env);
      real per_arrival;
      env.watchdog = 1_500_000;
      env.reset();
      video_storm_of(env, 1, 300, per_arrival);
      if (per_arrival > 4.0) fail($sformatf("video storm takes %.2f cycles per arrival", per_arrival));
      video_storm_of(env, 2, 150, per_arrival);
      video_storm_of(env, 4, 75, per_arrival);
    endtask
  endclass

  // 10 Gb/s egress kept full with mixed sizes and a quantum under the longest packet
  class utm_utilization_test;
    static task run(utm_env env);
      utm_config cfg;
      int classes[$];
      real used;
      env.watchdog = 1_500_000;
      env.reset();
      cfg = env.shadow.copy();
      for (int k = 0; k < 5; k++) cfg.klass[k].quantum = 1500;
      for (int q = 0; q < 40; q++) cfg.queue_quantum[q] = 1500;
      env.configure(cfg);
      env.mac.set_rate(Rate10G);
      for (int q = 0; q < 40; q += 3) classes.push_back(q);
      fork
        keep_backlog(env, classes, 3, cycle + 450_000, 2);
      join_none
      env.cycles(20_000);
      env.mac.drained = 0;
      env.mac.measured_cycles = 0;
      env.mac.measuring = 1;
      env.cycles(400_000);
      env.mac.measuring = 0;
      used = env.mac.utilization();
      note($sformatf("egress utilization at 10 Gb/s: %.4f over %0d cycles", used, env.mac.measured_cycles));
      if (used < 0.99) fail($sformatf("utilization %.4f is under 0.99", used));
      wait fork;
      env.mac.set_rate(0);
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // DWRR shares of classes and of queues within a class over 10,000 packets
  class utm_dwrr_shares_test;
    static task run(utm_env env);
      utm_config cfg;
      int members[$];
      int weights[4] = '{1000, 2000, 3000, 4000};
      real total;
      real class_total;
      longint packets;
      env.watchdog = 3_000_000;
      env.reset();
      cfg = env.shadow.copy();
      for (int k = 0; k < 4; k++) cfg.klass[k].quantum = weights[k];
      cfg.queue_quantum[1] = 1000;
      cfg.queue_quantum[2] = 3000;
      env.configure(cfg);
      env.mac.ready_percent = 70;
      members = '{1, 2, 9, 10, 17, 18, 25, 26};
      fork
        keep_backlog(env, members, 6, Never);
      join_none
      env.cycles(20_000);
      env.model.measure = 1;
      while (packets < 10_000 && error_count < error_limit) begin
        env.cycles(1000);
        packets = 0;
        for (int k = 0; k < 4; k++) packets += env.model.class_packets[k];
      end
      env.model.measure = 0;
      total = 0;
      for (int k = 0; k < 4; k++) total += real'(env.model.class_bytes[k]);
      for (int k = 0; k < 4; k++) begin
        real share = real'(env.model.class_bytes[k]) / total;
        real want = real'(weights[k]) / 10000.0;
        note($sformatf("class %0d: %.4f of the bytes, configured %.4f", k, share, want));
        if (share < want * 0.98 || share > want * 1.02)
          fail($sformatf("class %0d share %.4f is not within 2%% of %.4f", k, share, want));
      end
      // Within a class the bound is one longest packet plus one quantum
      class_total = real'(env.model.queue_bytes[1] + env.model.queue_bytes[2]);
      begin
        real share = real'(env.model.queue_bytes[1]) / class_total;
        real error = real'(env.model.queue_bytes[1]) - 0.25 * class_total;
        note($sformatf("queue 1: %.4f of class 0, configured 0.2500, off by %.0f bytes", share, error));
        if (error > real'(MaxLenBytes + 1000) || -error > real'(MaxLenBytes + 1000))
          fail($sformatf("queue 1 is %.0f bytes off its share", error));
      end
      env.stop_sources = 1;
      env.cycles(100);
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // A 100 Mb/s class shaper against jumbo packets, with a quantum under one packet
  class utm_shaper_jumbo_test;
    static task run(utm_env env);
      utm_config cfg;
      int shaped[$];
      int others[$];
      longint window;
      real rate_bytes;
      real bound;
      env.watchdog = 3_000_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.klass[2].shaped = 1;
      cfg.klass[2].rate = Rate100M;
      cfg.klass[2].burst = MaxLenBytes;
      for (int k = 0; k < 5; k++) cfg.klass[k].quantum = 1500;
      env.configure(cfg);

      // The port runs at 10 Gb/s, the highest port rate, where the other
      // classes stay backlogged with a sixth of the packets of an unpaced port
      env.mac.set_rate(Rate10G);
      shaped = '{16, 17};
      others = '{1, 9, 25};
      fork
        keep_backlog(env, shaped, 2, cycle + 710_000, 1);
        keep_backlog(env, others, 4, cycle + 710_000);
      join_none
      env.cycles(5000);
      env.model.measure = 1;
      window = cycle;
      env.cycles(700_000);
      env.model.measure = 0;
      window = cycle - window;
      rate_bytes = real'(Rate100M) / 65536.0 * real'(window);
      bound = rate_bytes + real'(MaxLenBytes) + 2.0 * real'(MaxLenBytes + cfg.overhead);
      note($sformatf("shaped class sent %0d bytes in %0d cycles, the rate allows %.0f",
                     env.model.class_bytes[2], window, rate_bytes));
      if (real'(env.model.class_bytes[2]) > bound)
        fail($sformatf("shaped class sent %0d bytes, over %.0f", env.model.class_bytes[2], bound));
      if (real'(env.model.class_bytes[2]) < rate_bytes - 2.0 * real'(MaxLenBytes + cfg.overhead))
        fail($sformatf("shaped class sent only %0d bytes", env.model.class_bytes[2]));
      if (env.model.class_bytes[0] + env.model.class_bytes[1] + env.model.class_bytes[3] == 0)
        fail("the other classes sent nothing");
      wait fork;
      env.mac.set_rate(0);
      cfg.klass[2].shaped = 0;
      env.configure(cfg);
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // A one-packet lower-class queue becomes eligible around the cycle of a
  // pushout decision that needs exactly that packet
  class utm_pop_at_pushout_test;
    static task run(utm_env env);
      env.watchdog = 1_500_000;
      for (int offset = -12; offset <= 12; offset++) begin
        utm_config cfg;
        utm_packet lower;
        utm_packet video;
        env.reset();
        cfg = env.shadow.copy();
        cfg.klass[0].reserve = 900;
        cfg.klass[1].reserve = 0;
        env.configure(cfg);
        pause_all(env);
        lower = env.packet(8, CellBytes * 2);
        while (free_now(env) > 0) begin
          void'(env.packet(VideoQueue + env.rng.range(0, 7), (free_now(env) >= 4) ? CellBytes * 4 : MinLenBytes));
          if (env.ingress.waiting.size() > 8) settle(env, 50);
        end
        settle(env, 100);
        if (free_now(env) != 0) fail($sformatf("the fill left %0d cells of shared space", free_now(env)));
        video = env.packet(VideoQueue, CellBytes * 2);
        video.gap_before = 20;
        fork
          begin
            env.cycles(21 + offset);
            env.pause.value = 8'hFD;
          end
        join_none
        settle(env, 200);
        env.check_registers(0);
        pause_all(env);
        resume_all(env);
        env.wait_drained();
        env.check_registers();
      end
      env.require_cover("pushout_decision_with_pop_pending");
    endtask
  endclass

  // Pools that claim more than the buffer: headroom under the occupancy, and a
  // full queue moved into the lossless class
  class utm_overclaim_test;
    static task run(utm_env env);
      utm_config cfg;
      env.watchdog = 1_500_000;
      env.reset();
      pause_all(env);
      for (int i = 0; i < 90; i++) void'(env.packet(AudioQueue + (i % 8), 1000));
      settle(env);
      cfg = env.shadow.copy();
      cfg.klass[7].headroom = 50;
      env.configure(cfg);
      for (int i = 0; i < 10; i++) void'(env.packet(AudioQueue, 372));
      for (int i = 0; i < 300; i++) void'(env.packet(env.rng.range(0, 47), mixed_length(env)));
      settle(env);
      env.check_registers(0);
      for (int i = 0; i < 60; i++) void'(env.packet(3, 1500));
      settle(env);
      cfg = env.shadow.copy();
      cfg.klass[7].headroom = 320;
      cfg.queue_class[3] = 7;
      env.configure(cfg);
      for (int i = 0; i < 20; i++) void'(env.packet(AudioQueue + (i % 8), 372));
      for (int i = 0; i < 200; i++) void'(env.packet(env.rng.range(0, 47), mixed_length(env)));
      settle(env);
      env.check_registers(0);
      env.require_cover("drop_reason_2");
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Register reset values and access rules
  class utm_registers_test;
    static task run(utm_env env);
      int value;
      env.watchdog = 200_000;
      env.reset();
      env.read(RegId, value);
      if (value != IdValue) fail($sformatf("ID reads %h", value));
      env.read(RegPortCtrl, value);
      if (value != 'h0004_1400) fail($sformatf("PORT_CTRL reads %h", value));
      env.read(RegPortRate, value);
      if (value != 'h100000) fail($sformatf("PORT_RATE reads %h", value));
      env.read(RegPortBurst, value);
      if (value != 0) fail($sformatf("PORT_BURST reads %h", value));
      for (int k = 0; k < NumClasses; k++) begin
        utm_config reset_values = new();
        env.read(env.class_address(k, RegClassMode), value);
        if (value != reset_values.mode_word(k)) fail($sformatf("class %0d MODE reads %h", k, value));
        env.read(env.class_address(k, RegClassReserve), value);
        if (value != reset_values.klass[k].reserve) fail($sformatf("class %0d RESERVE reads %h", k, value));
        env.read(env.class_address(k, RegClassHeadroom), value);
        if (value != reset_values.klass[k].headroom) fail($sformatf("class %0d HEADROOM reads %h", k, value));
        env.read(env.class_address(k, RegClassXoff), value);
        if (value != reset_values.xoff_word(k)) fail($sformatf("class %0d XOFF reads %h", k, value));
        env.read(env.class_address(k, RegClassQuantum), value);
        if (value != 2048) fail($sformatf("class %0d QUANTUM reads %h", k, value));
        env.read(env.class_address(k, RegClassRate), value);
        if (value != 'h100000) fail($sformatf("class %0d RATE reads %h", k, value));
        env.read(env.class_address(k, RegClassBurst), value);
        if (value != 16384) fail($sformatf("class %0d BURST reads %h", k, value));
      end
      for (int q = 0; q < NumQueues; q++) begin
        env.read(RegQueueBase + 4 * q, value);
        if (value != ((q >> 3) | (2048 << 16))) fail($sformatf("queue %0d config reads %h", q, value));
      end

      // Access rules
      env.write(RegId, 0, 1);
      env.read(RegId, value);
      if (value != IdValue) fail("a write to ID changed it");
      env.write(RegTotalOccupancy, 5, 1);
      env.read('h034, value, 1);
      env.write('h0FC, 1, 1);
      env.read(RegCommit, value);
      if (value != 0) fail($sformatf("COMMIT reads %h", value));
      env.read(RegHwmClear, value);
      if (value != 0) fail($sformatf("HWM_CLEAR reads %h", value));
      env.write(env.class_address(3, RegClassReserve), 'h12345678, 0, 4'b0001);
      env.read(env.class_address(3, RegClassReserve), value);
      if (value != 'h78) fail($sformatf("a byte write of RESERVE reads back %h", value));
      env.write(env.class_address(3, RegClassReserve), 'hFFFF_FFFF);
      env.read(env.class_address(3, RegClassReserve), value);
      if (value != 'hFFF) fail($sformatf("RESERVE keeps reserved bits: %h", value));
      env.write(env.class_address(3, RegClassReserve), 32);
      env.write(RegIrqEnable, 'hFFFF_FFFF);
      env.read(RegIrqEnable, value);
      if (value != 7) fail($sformatf("IRQ_ENABLE reads %h", value));
      env.write(RegIrqEnable, 0);
      env.shadow.klass[3].reserve = 32;

      // A commit whose reserves do not fit is refused
      begin
        utm_config cfg = env.shadow.copy();
        cfg.klass[0].reserve = 1500;
        env.configure(cfg, 1);
        env.read(RegError, value);
        if (!(value & (1 << ErrorCommitRefused))) fail("COMMIT_REFUSED is not set");
        env.write(RegError, 1 << ErrorCommitRefused);
        env.model.clear_errors(1 << ErrorCommitRefused);
        cfg.klass[0].reserve = 32;
        env.configure(cfg);
      end
      void'(env.packet(5, 100));
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // Edge counts of one pause_tx bit, and the longest ingress stall
  int pause_rises;
  int pause_falls;
  longint stall_worst;
  bit stall_hold;

  // Video storm while two lower classes are backlogged and the egress runs
  class utm_video_storm_share_test;
    static task run(utm_env env);
      localparam int StormLength = 300;
      localparam int BacklogLength = 512;
      localparam int MinClassOne = 10;
      utm_config cfg;
      utm_packet storm[$];
      int evicting = 0;
      longint total;
      longint bound;
      longint error;
      env.watchdog = 1_500_000;
      env.reset();

      // Classes 1 and 2 stay inside raised reserves, so their traffic never moves F
      cfg = env.shadow.copy();
      cfg.klass[1].reserve = 200;
      cfg.klass[2].reserve = 200;
      env.configure(cfg);
      pause_all(env);
      for (int i = 0; i < 48; i++) begin
        void'(env.packet(8 + i % 8, BacklogLength));
        void'(env.packet(16 + i % 8, BacklogLength));
      end
      fill_for_pushout(env, MinLenBytes);
      env.check_registers(0);

      // Storm with class 0 and video masked, classes 1 and 2 served
      for (int i = 0; i < StormLength; i++) storm.push_back(env.packet(VideoQueue + (i % 8), MinLenBytes));
      env.model.measure = 1;
      env.pause.value = 8'hF9;
      while (!storm[StormLength-1].finished && error_count < error_limit) env.cycles(1);
      env.model.measure = 0;
      pause_all(env);
      settle(env);
      env.check_registers(0);

      foreach (storm[i])
        if (storm[i].outcomes == 1 && storm[i].admitted && storm[i].victim_count == 1) evicting++;
      if (evicting < StormLength * 9 / 10)
        fail($sformatf("only %0d of %0d storm arrivals evicted one packet", evicting, StormLength));
      note($sformatf("storm of %0d arrivals over %0d cycles: class 1 sent %0d packets, class 2 %0d",
                     StormLength, storm[StormLength-1].t_last - storm[0].t_first,
                     env.model.class_packets[1], env.model.class_packets[2]));
      if (env.model.class_packets[1] < MinClassOne)
        fail($sformatf("class 1 sent %0d packets during the storm, under %0d", env.model.class_packets[1],
                       MinClassOne));

      // Equal quanta, so each class is within a quantum and a packet of half, plus
      // one packet at each end of the window because bytes are counted at the egress
      total = env.model.class_bytes[1] + env.model.class_bytes[2];
      bound = cfg.klass[1].quantum + 3 * BacklogLength;
      error = 2 * env.model.class_bytes[1] - total;
      if (error < 0) error = -error;
      if (error > 2 * bound)
        fail($sformatf("class 1 sent %0d of %0d bytes, over %0d bytes off half", env.model.class_bytes[1],
                       total, bound));

      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Map commit in an XOFF episode, while audio still arrives from its source
  class utm_xoff_map_commit_test;
    static task count_pause_edges(utm_env env, int k);
      logic last = 0;
      forever begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.rst_n !== 1'b1) last = 0;
        else begin
          if (env.ctrl.pause_tx[k] === 1'b1 && last !== 1'b1) pause_rises++;
          if (env.ctrl.pause_tx[k] === 1'b0 && last === 1'b1) pause_falls++;
          last = env.ctrl.pause_tx[k];
        end
      end
    endtask

    static task run(utm_env env);
      utm_config cfg;
      int drops = 0;
      env.watchdog = 1_500_000;
      env.reset();
      env.ingress.xoff_delay = 900;
      env.pause.value = 8'h80;
      fork
        count_pause_edges(env, 7);
      join_none
      for (int i = 0; i < 360; i++) begin
        void'(env.packet(AudioQueue + env.rng.range(0, 7), 372));
        if (i % 3 == 0) void'(env.packet(env.rng.range(0, 39), env.rng.range(MinLenBytes, 1518)));
      end
      while (env.ctrl.pause_tx[7] !== 1'b1) env.cycles(1);
      env.cycles(300);

      // The walk holds the ingress inside the source's reaction time
      cfg = env.shadow.copy();
      for (int q = 0; q < 8; q++) cfg.queue_class[q] = 2;
      for (int q = 24; q < 28; q++) cfg.queue_class[q] = 1;
      cfg.queue_class[45] = 0;
      if (env.ingress.idle()) fail("the ingress went idle before the commit");
      env.configure(cfg);
      if (env.ctrl.pause_tx[7] !== 1'b1) fail("pause_tx[7] fell during the commit with audio held");

      env.wait_blocked();
      env.model.flush(cycle);
      env.check_registers(0);
      resume_all(env);
      env.wait_drained();
      env.check_registers();
      for (int q = AudioQueue; q < AudioQueue + 8; q++) drops += int'(env.model.branches[0].dropped[q]);
      if (drops != 0) fail($sformatf("%0d audio packets were dropped", drops));
      if (pause_rises == 0 || pause_falls == 0)
        fail($sformatf("pause_tx[7] rose %0d and fell %0d times", pause_rises, pause_falls));
      if (env.ctrl.pause_tx[7] !== 1'b0) fail("pause_tx[7] is high after the drain");
      note($sformatf("audio peak occupancy %0d cells of %0d, pause_tx[7] rose %0d and fell %0d times",
                     env.model.branches[0].peak[7],
                     env.shadow.klass[7].reserve + env.shadow.klass[7].headroom, pause_rises, pause_falls));
    endtask
  endclass

  // Jumbo video runs that meet releases of a running class and discarded packets
  class utm_pushout_release_discard_test;
    static task run(utm_env env);
      length_error_e kinds[3] = '{LenLastEarly, LenBadKeep, LenLastLate};
      utm_packet runs[$];
      utm_packet running[$];
      int evicting = 0;
      int overlaps = 0;
      env.watchdog = 2_000_000;
      env.reset();
      pause_all(env);
      for (int i = 0; i < 80; i++) running.push_back(env.packet(16 + i % 8, 512));
      fill_for_pushout(env, MinLenBytes);
      env.check_registers(0);

      // Class 2 sits over its reserve, so every release it makes raises F
      env.mac.set_rate(Rate10G);
      env.pause.value = 8'hFB;
      for (int round = 0; round < 8; round++) begin
        utm_packet bad = env.packet(8 + round % 8, env.rng.range(300, 1500), kinds[round % 3]);
        utm_packet video = env.packet(VideoQueue + round % 8, MaxLenBytes);
        bad.gap_before = env.rng.range(0, 300);
        video.gap_before = round % 4;
        runs.push_back(video);
      end
      env.wait_sent();
      pause_all(env);
      env.mac.set_rate(0);
      settle(env);
      env.check_registers(0);

      foreach (runs[i]) begin
        longint run_end;
        if (runs[i].victim_count == 0) continue;
        evicting++;
        run_end = runs[i].decide_high + 2 * runs[i].victim_count + 4;
        foreach (running[j]) begin
          if (running[j].seen && running[j].choose_low <= run_end &&
              running[j].t_out_last + 2 >= runs[i].decide_low) begin
            overlaps++;
            break;
          end
        end
      end
      note($sformatf("%0d of %0d jumbo arrivals evicted, %0d of them with a release open in the run",
                     evicting, runs.size(), overlaps));
      if (evicting < 6) fail($sformatf("only %0d jumbo arrivals needed a pushout run", evicting));
      if (overlaps == 0) fail("no release fell inside a pushout run");

      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Three ways to claim more cells than the buffer: a commit over the buffer,
  // a headroom under the audio occupancy, a full queue moved into audio
  class utm_pool_overclaim_test;
    // Longest stretch of ingress TREADY low against a waiting beat, outside commits
    static task watch_stalls(utm_env env);
      longint run = 0;
      forever begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.rst_n === 1'b1 && !stall_hold && env.ingress.vif.tvalid === 1'b1 &&
            env.ingress.vif.tready !== 1'b1)
          run++;
        else run = 0;
        if (run > stall_worst) stall_worst = run;
      end
    endtask

    static task configure_held(utm_env env, utm_config cfg, bit expect_refusal = 0);
      stall_hold = 1;
      env.configure(cfg, expect_refusal);
      stall_hold = 0;
    endtask

    static task run(utm_env env);
      localparam int StallLimit = 2 * MaxPktCells + 64;
      utm_config cfg;
      int value;
      int threshold_drops;
      int lossless_drops;
      env.watchdog = 2_000_000;
      env.reset();
      fork
        watch_stalls(env);
      join_none

      // Refused because of the lossless headroom of class 3
      cfg = env.shadow.copy();
      cfg.klass[3].lossless = 1;
      cfg.klass[3].headroom = 700;
      cfg.klass[3].xoff = 600;
      cfg.klass[3].xon = 500;
      cfg.klass[0].reserve = 400;
      configure_held(env, cfg, 1);
      env.read(env.class_address(3, RegClassHeadroom), value);
      if (value != 700) fail($sformatf("class 3 HEADROOM reads %0d after the refused commit", value));

      // Traffic under the kept values: class 3 lossy, class 0 on its old reserve
      threshold_drops = env.model.covered("drop_reason_4");
      pause_all(env);
      for (int i = 0; i < 120; i++) begin
        void'(env.packet(24 + i % 8, 1500));
        if (i % 2 == 0) void'(env.packet(i % 8, 1500));
      end
      settle(env);
      env.check_registers(0);
      if (env.model.covered("drop_reason_4") == threshold_drops)
        fail("no threshold drop under the kept values, so the refusal shows nothing");
      resume_all(env);
      env.wait_drained();
      env.check_registers();
      env.write(RegError, 1 << ErrorCommitRefused);
      env.model.clear_errors(1 << ErrorCommitRefused);
      cfg.klass[3].lossless = 0;
      cfg.klass[3].headroom = 0;
      cfg.klass[3].xoff = 0;
      cfg.klass[3].xon = 0;
      cfg.klass[0].reserve = 32;
      configure_held(env, cfg);

      // Headroom lowered under the audio occupancy
      pause_all(env);
      for (int i = 0; i < 90; i++) void'(env.packet(AudioQueue + i % 8, 1024));
      settle(env);
      cfg = env.shadow.copy();
      cfg.klass[7].headroom = 50;
      configure_held(env, cfg);
      lossless_drops = env.model.covered("drop_reason_2");
      for (int i = 0; i < 12; i++) void'(env.packet(AudioQueue + i % 8, 372));
      for (int i = 0; i < 300; i++) void'(env.packet(env.rng.range(0, 47), mixed_length(env)));
      settle(env);
      env.check_registers(0);
      if (env.model.covered("drop_reason_2") == lossless_drops) fail("no lossless drop under the lowered headroom");

      // A full lower queue moved into audio, filled under the largest alpha once
      // classes 0 to 4 have drained
      env.pause.value = 8'hE0;
      env.wait_blocked();
      pause_all(env);
      cfg = env.shadow.copy();
      cfg.klass[0].alpha = AlphaMax;
      configure_held(env, cfg);
      for (int i = 0; i < 80; i++) void'(env.packet(3, 1500));
      settle(env);
      cfg = env.shadow.copy();
      cfg.klass[7].headroom = 320;
      cfg.queue_class[3] = 7;
      configure_held(env, cfg);
      env.cycles(10);
      env.model.flush(cycle);
      if (env.model.branches[0].occupancy[7] <= cfg.klass[7].reserve + cfg.klass[7].headroom)
        fail($sformatf("the remap leaves audio at %0d cells, within its pool", env.model.branches[0].occupancy[7]));
      for (int i = 0; i < 20; i++) void'(env.packet(AudioQueue + i % 8, 372));
      for (int i = 0; i < 200; i++) void'(env.packet(env.rng.range(0, 47), mixed_length(env)));
      settle(env);
      env.check_registers(0);
      note($sformatf("audio holds %0d cells against R + H of %0d", env.model.branches[0].occupancy[7],
                     cfg.klass[7].reserve + cfg.klass[7].headroom));
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
      note($sformatf("longest ingress stall outside commits: %0d cycles", stall_worst));
      if (stall_worst > StallLimit)
        fail($sformatf("the ingress stalled for %0d cycles, over %0d", stall_worst, StallLimit));
    endtask
  endclass

  // A legal commit that leaves F negative, then a video arrival larger than F + E
  class utm_negative_free_space_test;
    static task run(utm_env env);
      utm_config cfg;
      utm_packet oversized;
      utm_packet one_cell;
      env.watchdog = 1_500_000;
      env.reset();
      cfg = env.shadow.copy();
      for (int k = 0; k < 7; k++) cfg.klass[k].reserve = 0;
      env.configure(cfg);

      // Class 0 holds about 350 linked cells and video the rest
      pause_all(env);
      for (int i = 0; i < 88; i++) void'(env.packet(i % 8, 4 * CellBytes));
      settle(env);
      while (free_now(env) > 0) begin
        void'(env.packet(VideoQueue + env.rng.range(0, 7), (free_now(env) >= 8) ? 8 * CellBytes : CellBytes));
        if (env.ingress.waiting.size() > 16) settle(env, 50);
      end
      settle(env);
      if (free_now(env) != 0) fail($sformatf("the fill left %0d cells of shared space", free_now(env)));
      env.check_registers(0);
      note($sformatf("class 0 holds %0d cells, video %0d", env.model.branches[0].occupancy[0],
                     env.model.branches[0].occupancy[5]));

      // Class 6 reserve raised by 300 over cells in use. A raise of the audio
      // reserve would promise audio cells that others hold, and is refused.
      cfg = env.shadow.copy();
      cfg.klass[6].reserve += 300;
      env.configure(cfg);
      env.cycles(10);
      if (free_now(env) != -300) fail($sformatf("F is %0d after the commit, not -300", free_now(env)));
      oversized = env.packet(VideoQueue, MaxLenBytes);
      settle(env);
      env.check_registers(0);
      if (oversized.outcomes != 1 || oversized.admitted || oversized.victim_count != 0)
        fail("the model does not drop the 72-cell arrival without eviction, so the case is not reached");

      // One cell still fits F + E, so this run must climb out of the negative F
      one_cell = env.packet(VideoQueue + 1, MinLenBytes);
      settle(env);
      env.check_registers(0);
      if (!one_cell.admitted || one_cell.victim_count == 0) fail("the one-cell arrival did not start a run");

      // The block keeps working
      for (int i = 0; i < 20; i++) begin
        void'(env.packet(AudioQueue + i % 8, 372));
        void'(env.packet(16 + i % 8, env.rng.range(MinLenBytes, 1518)));
        void'(env.packet(VideoQueue + i % 8, env.rng.range(MinLenBytes, 1518)));
      end
      settle(env);
      env.check_registers(0);
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  // Audio that reaches its empty queue around the choice of a jumbo of another
  // class, at 100 Mb/s with the port shaper at burst 0
  class utm_audio_behind_jumbo_test;
    // The MAC takes the rest unpaced, and the port shaper is switched off,
    // which holds its bucket at the burst of zero
    static task release_port(utm_env env, utm_config cfg);
      env.mac.set_rate(0);
      cfg.port_shaped = 0;
      env.configure(cfg);
    endtask

    // Once a pair is measured, its packets leave at once and the shaper is
    // switched on again. The next pair then starts as it would after the
    // jumbo had left at 100 Mb/s, about 330,000 cycles later.
    static task restart_pair(utm_env env, utm_config cfg, utm_packet first, utm_packet second);
      if (cfg.port_shaped) release_port(env, cfg);
      while (!first.done || !second.done) env.cycles(1);
      env.cycles(100);
      cfg.port_shaped = 1;
      env.configure(cfg);
      env.mac.set_rate(Rate100M);
    endtask

    static task run(utm_env env, int jumbo_queue);
      localparam int MaxSamples = 8;
      utm_config cfg;
      longint serial = jumbo_cycles(Rate100M);
      longint limit = audio_target(Rate100M);
      longint delay = 0;
      longint worst = 0;
      int ahead_offset = -32;
      int behind_offset = 0;
      int skew = 0;
      bit saw_ahead = 0;
      bit saw_behind = 0;
      bit measured = 0;
      env.watchdog = 100_000 + (MaxSamples + 2) * (serial + 10_000);
      env.reset();
      cfg = env.shadow.copy();
      cfg.port_shaped = 1;
      cfg.port_rate = Rate100M;
      cfg.port_burst = 0;
      cfg.overhead = 20;
      cfg.lookahead = 0;
      env.configure(cfg);
      env.mac.set_rate(Rate100M);

      // A short lead packet empties the port bucket, so the jumbo behind it is
      // chosen when the bucket is back at zero; the first pair measures when.
      // Then the audio arrival is bisected between overtaking the jumbo and
      // waiting for it, down to one cycle. The two simulators land the last beat
      // a cycle apart, so the push is corrected by the skew last measured.
      //
      // A probe that waits is told by the jumbo showing first, and the port is
      // then released. The first waiting offset, the longest wait of the
      // sweep, is then measured again with the port shaped.
      for (int i = -1; i < MaxSamples + 2 && !measured && error_count < error_limit; i++) begin
        utm_packet lead = env.packet(jumbo_queue, MinLenBytes);
        utm_packet jumbo = env.packet(jumbo_queue, MaxLenBytes);
        utm_packet audio;
        longint latency;
        bit last_pair = behind_offset - ahead_offset <= 1;
        int aim = last_pair ? behind_offset : (ahead_offset + behind_offset) / 2;
        int offset;
        bit behind;
        bit paced;
        while (!lead.seen) env.cycles(1);
        if (i < 0) begin
          while (!jumbo.seen) env.cycles(1);
          delay = jumbo.t_present - lead.t_present;
          restart_pair(env, cfg, jumbo, jumbo);
          continue;
        end

        // Four beats of audio, pushed so that the last lands at the offset
        while (cycle < lead.t_present + delay + aim - 4 - skew) env.cycles(1);
        audio = env.packet(AudioQueue + i % 8, MinLenBytes);
        while (!audio.seen && !jumbo.seen) env.cycles(1);
        paced = last_pair || audio.seen;
        if (!paced) release_port(env, cfg);
        while (!audio.seen || !jumbo.seen) env.cycles(1);
        offset = int'(audio.t_last - lead.t_present - delay);
        skew += offset - aim;
        latency = audio.t_present - audio.t_last;
        behind = jumbo.t_present < audio.t_present;
        if (behind && offset < behind_offset) behind_offset = offset;
        if (!behind && offset > ahead_offset) ahead_offset = offset;
        if (behind) saw_behind = 1;
        else saw_ahead = 1;
        if (last_pair && behind && offset == behind_offset) measured = 1;
        if (paced) begin
          note($sformatf("audio last beat %0d cycles from the jumbo's expected first beat, %s it, latency %0d",
                         offset, behind ? "behind" : "ahead of", latency));
          if (latency > worst) worst = latency;
          if (latency > limit)
            fail($sformatf("%s waited %0d cycles, over the target of %0d", audio.describe(), latency, limit));
        end else begin
          note($sformatf("audio last beat %0d cycles from the jumbo's expected first beat, behind it", offset));
        end
        restart_pair(env, cfg, audio, jumbo);
      end
      note($sformatf("audio latency: worst %0d cycles, target %0d, last overtaking offset %0d, first waiting %0d",
                     worst, limit, ahead_offset, behind_offset));
      if (!saw_ahead || !saw_behind || behind_offset - ahead_offset != 1)
        fail("the sweep did not find the cycle in which the audio stops overtaking the jumbo");
      else if (!measured)
        fail($sformatf("no audio waited behind a paced jumbo from offset %0d", behind_offset));
      env.wait_drained();
      env.check_registers();
    endtask
  endclass

  // Audio that reaches its empty queue just after the scheduler offered the
  // pop of a class 0 jumbo. The jumbo heads queue 0 with one-cell packets
  // behind it, video holds the rest of the buffer, and a jumbo video arrival
  // right behind the audio packet evicts 72 one-cell packets from the tail of
  // queue 0. The link partner holds every class until class 0 and audio are
  // released, at an offset stepped across the audio packet's last beat,
  // each from reset. The port shaper runs at the port rate with a burst of
  // zero, as in the other audio latency tests.
  //
  // Offsets -1 and 0 put the offer of the jumbo's pop at the start of the
  // run, just before the audio packet is linked. They come first at each
  // rate, because a Verilator run stops at the first failed assertion, and
  // one in the steps around them would end it before the latency is measured.
  class utm_audio_behind_pushout_test;
    localparam int JumboQueue = 0;
    localparam int SmallPackets = 120;
    localparam int Lead = 20;
    localparam logic [7:0] Release = 8'h7E;

    utm_env env;
    longint worst[string];
    int worst_at[string];
    int waited[string];
    int fewest = NumCells;

    task fill(output utm_packet jumbo);
      int i = 0;
      jumbo = env.packet(JumboQueue, MaxLenBytes);
      for (int j = 0; j < SmallPackets; j++) void'(env.packet(JumboQueue, MinLenBytes));
      settle(env, 100);

      // Nothing is evicted, because no arrival needs more than the space left
      do begin
        while (free_now(env) > 0)
          void'(env.packet(VideoQueue + i++ % 8, int'(min2(free_now(env), MaxLenBytes / CellBytes)) * CellBytes));
        settle(env, 100);
      end while (free_now(env) > 0 && error_count < error_limit);
      if (free_now(env) != 0) fail($sformatf("the fill left %0d cells of shared space", free_now(env)));
    endtask

    // One step. The release is written Lead + 5 + offset cycles after the
    // audio packet is queued. On the simulator that is offset cycles after the
    // cycle stamped on the packet's last beat, and on Verilator one more,
    // because Verilator stamps the beats at both ports a cycle earlier.
    task step(string setting, int rate, int offset);
      utm_config cfg;
      utm_packet jumbo;
      utm_packet audio;
      utm_packet video;
      longint serial = jumbo_cycles(rate);
      longint limit = audio_target(rate);
      longint latency;
      bit behind;
      string place = "ahead of";
      env.watchdog = cycle + serial + 40_000;
      env.reset();
      cfg = env.shadow.copy();
      cfg.port_shaped = 1;
      cfg.port_rate = rate;
      cfg.port_burst = 0;
      cfg.lookahead = 4;
      env.configure(cfg);
      env.mac.set_rate(rate);
      pause_all(env);
      fill(jumbo);

      // Four beats of audio after the lead, the video arrival on their heels
      audio = env.packet(AudioQueue, MinLenBytes);
      audio.gap_before = Lead;
      video = env.packet(VideoQueue, MaxLenBytes);
      env.cycles(Lead + 5 + offset);
      env.pause.value = Release;
      while (!(audio.seen && jumbo.seen) && error_count < error_limit) env.cycles(1);
      latency = audio.t_present - audio.t_last;
      behind = jumbo.t_present < audio.t_present;
      if (behind) place = "behind";

      // The jumbo leaves unpaced, then the counters are read
      pause_all(env);
      env.mac.set_rate(0);
      env.wait_blocked();
      env.model.flush(cycle);
      env.check_registers(0);

      note($sformatf("%s, offset %0d: audio %s the jumbo, latency %0d, %0d victims",
                     setting, offset, place, latency, video.victim_count));
      if (!worst.exists(setting) || latency > worst[setting]) begin
        worst[setting] = latency;
        worst_at[setting] = offset;
      end
      if (!waited.exists(setting)) waited[setting] = 0;
      if (behind) waited[setting]++;
      if (video.victim_count < fewest) fewest = video.victim_count;
      if (latency > limit)
        fail($sformatf("%s, offset %0d: audio waited %0d cycles, over the target of %0d",
                       setting, offset, latency, limit));
    endtask

    function void summary(string setting, int rate);
      longint limit = audio_target(rate);
      note($sformatf("audio latency %s behind a pushout run: worst %0d cycles at offset %0d, target %0d, margin %0d",
                     setting, worst[setting], worst_at[setting], limit, limit - worst[setting]));
      if (waited[setting] == 0)
        fail($sformatf("%s: no audio packet waited behind the jumbo, so the case is not reached", setting));
    endfunction

    static task run(utm_env env);
      utm_audio_behind_pushout_test test = new();
      int at_offer[$] = '{-1, 0};
      int around[$] = '{-6, -5, -4, -3, -2, 1, 2, 3};
      test.env = env;
      foreach (at_offer[i]) test.step("at 10 Gb/s", Rate10G, at_offer[i]);
      foreach (at_offer[i]) test.step("at 2.5 Gb/s", Rate2G5, at_offer[i]);
      foreach (around[i]) test.step("at 10 Gb/s", Rate10G, around[i]);
      test.summary("at 10 Gb/s", Rate10G);
      test.summary("at 2.5 Gb/s", Rate2G5);
      if (test.fewest < MaxLenBytes / CellBytes)
        fail($sformatf("a video arrival evicted only %0d packets", test.fewest));
    endtask
  endclass

  // Two queues alone in class 0, with quanta of 9,216 and 64 bytes. The wide
  // queue's bound is then three decisions of its class, so the narrow queue
  // may take at most two in a row while the wide one holds a packet.
  class utm_queue_bound_test;
    static task run(utm_env env);
      localparam int Wide = 0;
      localparam int Narrow = 1;
      utm_config cfg;
      utm_packet sent[$];
      int run = 0;
      int longest = 0;
      env.watchdog = 1_500_000;
      env.reset();
      cfg = env.shadow.copy();
      for (int q = 2; q < 8; q++) cfg.queue_class[q] = 1;
      cfg.queue_quantum[Wide] = MaxLenBytes;
      cfg.queue_quantum[Narrow] = MinLenBytes;
      env.configure(cfg);

      // Both queues fill while class 0 is paused, then drain together
      for (int round = 0; round < 4; round++) begin
        env.pause.value = 8'h01;
        for (int i = 0; i < 8; i++) begin
          sent.push_back(env.packet(Wide, (i % 2 == 0) ? MaxLenBytes : env.rng.range(MaxLenBytes - 256, MaxLenBytes)));
          for (int j = 0; j < 6; j++) sent.push_back(env.packet(Narrow, MinLenBytes));
        end
        settle(env);
        resume_all(env);
        env.wait_drained();
      end
      check_delivery(env);
      env.check_registers();

      // Narrow packets chosen back to back while a wide packet waited linked
      sent.sort() with (item.t_present);
      foreach (sent[i]) begin
        bit waiting = 0;
        if (!sent[i].seen) continue;
        if (sent[i].queue == Wide) begin
          run = 0;
          continue;
        end
        foreach (sent[j])
          if (sent[j].queue == Wide && sent[j].seen && sent[j].t_last + LinkMax < sent[i].choose_low &&
              sent[j].t_present > sent[i].t_present)
            waiting = 1;
        run = waiting ? run + 1 : 0;
        if (run > longest) longest = run;
      end
      note($sformatf("the narrow queue took at most %0d decisions in a row while the wide queue waited", longest));
      if (longest > 2) fail($sformatf("the wide queue waited %0d decisions, over its bound of three", longest));
      if (longest < 2) fail("the wide queue never waited two decisions, so the bound is not reached");
    endtask
  endclass

  // These tests are class methods, because Verilator inlines package tasks into
  // run_test, and one function that holds every test compiles far more slowly
  class utm_rule_tests;
    // pause_tx edges
    longint pause_edge_cycle[NumClasses][$];
    bit pause_edge_level[NumClasses][$];
    int pause_edges_checked[NumClasses];
    bit pause_expected[NumClasses];

    task record_pause_edges(utm_env env);
      logic [7:0] last = 0;
      forever begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.rst_n !== 1'b1) last = 0;
        else begin
          for (int k = 0; k < NumClasses; k++) begin
            if (env.ctrl.pause_tx[k] !== last[k]) begin
              pause_edge_cycle[k].push_back(cycle);
              pause_edge_level[k].push_back(env.ctrl.pause_tx[k]);
            end
          end
          last = env.ctrl.pause_tx;
        end
      end
    endtask

    // pause_tx after one step. A bit may change once in the step, within the
    // cycles low to high.
    function void check_pause_step(utm_env env, string step, longint low, longint high);
      utm_state st = env.model.branches[0];
      utm_config cfg = env.model.ingress_config();
      for (int k = 0; k < NumClasses; k++) begin
        int occupancy = st.occupancy[k];
        bit want = pause_expected[k];
        int edges = pause_edge_cycle[k].size() - pause_edges_checked[k];
        if (!cfg.klass[k].lossless) want = 0;
        else if (occupancy >= cfg.klass[k].xoff) want = 1;
        else if (occupancy <= cfg.klass[k].xon) want = 0;
        if (env.ctrl.pause_tx[k] !== want)
          fail($sformatf("%s: pause_tx[%0d] is %b with occupancy %0d, XOFF %0d, XON %0d, expected %0d",
                         step, k, env.ctrl.pause_tx[k], occupancy, cfg.klass[k].xoff, cfg.klass[k].xon,
                         want));
        if (edges != int'(want != pause_expected[k]))
          fail($sformatf("%s: pause_tx[%0d] changed %0d times, expected %0d", step, k, edges,
                         int'(want != pause_expected[k])));
        for (int i = pause_edges_checked[k]; i < pause_edge_cycle[k].size(); i++) begin
          if (pause_edge_cycle[k][i] < low || pause_edge_cycle[k][i] > high)
            fail($sformatf("%s: pause_tx[%0d] went to %0d in cycle %0d, outside cycles %0d to %0d", step,
                           k, pause_edge_level[k][i], pause_edge_cycle[k][i], low, high));
        end
        pause_edges_checked[k] = pause_edge_cycle[k].size();
        pause_expected[k] = want;
      end
    endfunction

    // One arrival, egress paused
    task pause_step_arrival(utm_env env, int q, int length);
      utm_packet p = env.packet(q, length);
      settle(env, 80);
      check_pause_step(env, $sformatf("arrival %0d of queue %0d", p.id, q), p.decide_low,
                       p.decide_high + DecideSlack + 2);
    endtask

    // Class k is let through until one packet is presented, so only that one leaves
    task pause_step_release(utm_env env, int k);
      utm_packet p;
      env.pause.value = ~(8'(1) << k);
      while (!env.mac.presented && error_count < error_limit) env.cycles(1);
      env.pause.value = 8'hFF;
      p = env.mac.current;
      if (p == null) return;
      while (!p.done && error_count < error_limit) env.cycles(1);
      env.cycles(40);
      env.model.flush(cycle);
      check_pause_step(env, $sformatf("release of %s", p.describe()), p.choose_low,
                       p.t_out_last + ReleaseLag + 2);
    endtask

    // Lossless classes below video, one with its pushout bit set
    task lossless_classes(utm_env env);
      localparam int Lossless = 2;
      localparam int Both = 3;
      localparam int Lower = 0;
      utm_config cfg;
      int value;
      int no_room;
      env.watchdog = 1_500_000;
      env.reset();
      fork
        record_pause_edges(env);
      join_none
      cfg = env.shadow.copy();
      cfg.klass[Lossless].lossless = 1;
      cfg.klass[Lossless].headroom = 64;
      cfg.klass[Lossless].xoff = 64;
      cfg.klass[Lossless].xon = 40;
      cfg.klass[Both].lossless = 1;
      cfg.klass[Both].pushout = 1;
      cfg.klass[Both].headroom = 32;
      cfg.klass[Both].xoff = 48;
      cfg.klass[Both].xon = 40;
      cfg.irq_enable = 1 << ErrorLosslessDrop;
      env.configure(cfg);
      pause_all(env);
      check_pause_step(env, "commit", cycle, cycle);

      // Class 0 over its reserve, video fill
      for (int i = 0; i < 20; i++) void'(env.packet(8 * Lower + i % 8, 4 * CellBytes));
      settle(env, 100);
      while (free_now(env) > 0) begin
        int length = (free_now(env) >= 8) ? 8 * CellBytes : MinLenBytes;
        void'(env.packet(VideoQueue + env.rng.range(0, 7), length));
        if (env.ingress.waiting.size() > 16) settle(env, 50);
      end
      settle(env, 100);
      if (free_now(env) != 0) fail($sformatf("the fill left %0d cells of shared space", free_now(env)));
      check_pause_step(env, "fill", cycle, cycle);

      // Lossless pools, eight cells a step
      for (int i = 0; i < 13; i++) pause_step_arrival(env, 8 * Lossless + i % 8, 8 * CellBytes);
      for (int i = 0; i < 9; i++) pause_step_arrival(env, 8 * Both + i % 8, 8 * CellBytes);
      env.check_registers(0);
      if (env.ctrl.irq !== 1'b1) fail("irq is low after a lossless drop with LOSSLESS_DROP enabled");
      for (int k = Lossless; k <= Both; k++) begin
        if (env.model.branches[0].occupancy[k] != cfg.klass[k].reserve + cfg.klass[k].headroom)
          fail($sformatf("class %0d holds %0d cells, not its reserve and headroom", k,
                         env.model.branches[0].occupancy[k]));
      end

      // Video evicts class 0 only
      no_room = env.model.covered("drop_reason_3");
      for (int i = 0; i < 80; i++) void'(env.packet(VideoQueue + i % 8, MinLenBytes));
      settle(env, 100);
      check_pause_step(env, "video", cycle, cycle);
      env.check_registers(0);
      if (env.model.covered("drop_reason_3") == no_room)
        fail("no video arrival found the buffer without room");
      for (int q = 8 * Lossless; q < 8 * Both + 8; q++) begin
        if (env.model.branches[0].pushed[q] != 0)
          fail($sformatf("the model evicts from lossless queue %0d", q));
      end
      if (env.model.branches[0].occupancy[Lower] != cfg.klass[Lower].reserve)
        fail($sformatf("class 0 holds %0d cells after the video, not its reserve",
                       env.model.branches[0].occupancy[Lower]));

      // Clear LOSSLESS_DROP
      env.write(RegError, 1 << ErrorLosslessDrop);
      env.model.clear_errors(1 << ErrorLosslessDrop);
      env.read(RegError, value);
      if (value & (1 << ErrorLosslessDrop)) fail("ERROR.LOSSLESS_DROP stays set after a write of one");
      env.cycles(2);
      if (env.ctrl.irq !== 1'b0) fail("irq stays high after LOSSLESS_DROP was cleared");

      // Hysteresis down and up
      for (int i = 0; i < 8; i++) pause_step_release(env, Lossless);
      for (int i = 0; i < 4; i++) pause_step_arrival(env, 8 * Lossless + i, 8 * CellBytes);
      env.check_registers(0);

      // XON over XOFF
      cfg = env.shadow.copy();
      cfg.klass[Lossless].xoff = 56;
      cfg.klass[Lossless].xon = 80;
      cfg.klass[Both].xoff = 64;
      cfg.klass[Both].xon = 64;
      begin
        longint t_write = cycle;
        env.configure(cfg);
        check_pause_step(env, "commit of XON over XOFF", t_write, cycle);
      end
      for (int i = 0; i < 2; i++) pause_step_release(env, Lossless);
      pause_step_arrival(env, 8 * Lossless, 8 * CellBytes);
      pause_step_release(env, Both);
      pause_step_arrival(env, 8 * Both, 8 * CellBytes);
      env.check_registers(0);

      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
      check_pause_step(env, "drain", env.model.epoch_start, cycle);
    endtask

    // Progress bound of a class that is not strict
    function int class_bound(utm_config cfg, int c);
      int others = 0;
      for (int j = 0; j < NumClasses; j++)
        if (j != c && !cfg.klass[j].strict) others += (cfg.klass[j].quantum + MinLenBytes - 1) / MinLenBytes;
      return ((MaxLenBytes + cfg.klass[c].quantum - 1) / cfg.klass[c].quantum + 1) * others + 1;
    endfunction

    // Progress bound of a queue in its class
    function int queue_bound_of(utm_config cfg, int q);
      int others = 0;
      for (int j = 0; j < NumQueues; j++)
        if (j != q && cfg.queue_class[j] == cfg.queue_class[q])
          others += (cfg.queue_quantum[j] + MinLenBytes - 1) / MinLenBytes;
      return ((MaxLenBytes + cfg.queue_quantum[q] - 1) / cfg.queue_quantum[q] + 1) * others + 1;
    endfunction

    // Longest run of decisions passing over a backlogged member, a class (level
    // 0) or a queue among the decisions of its class (level 1)
    function int longest_wait(utm_packet sent[$], int level, int member, int klass,
                                        utm_config cfg);
      int run = 0;
      int longest = 0;
      foreach (sent[i]) begin
        bit waiting = 0;
        int id = (level == 0) ? sent[i].out_class : sent[i].queue;
        if (cfg.klass[sent[i].out_class].strict) continue;
        if (level == 1 && sent[i].out_class != klass) continue;
        if (id == member) begin
          run = 0;
          continue;
        end
        foreach (sent[j]) begin
          int other = (level == 0) ? sent[j].out_class : sent[j].queue;
          if (other == member && sent[j].t_last + LinkMax < sent[i].choose_low &&
              sent[j].t_present > sent[i].t_present)
            waiting = 1;
        end
        run = waiting ? run + 1 : 0;
        if (run > longest) longest = run;
      end
      return longest;
    endfunction

    // Every class and queue against its bound
    function real check_bounds(utm_packet sent[$], utm_config cfg, string phase);
      bit seen_class[NumClasses];
      bit seen_queue[NumQueues];
      real closest = 0.0;
      utm_packet out[$];
      foreach (sent[i]) if (sent[i].seen) out.push_back(sent[i]);
      out.sort() with (item.t_present);
      foreach (out[i]) begin
        seen_class[out[i].out_class] = 1;
        seen_queue[out[i].queue] = 1;
      end
      for (int c = 0; c < NumClasses; c++) begin
        int bound;
        int wait_count;
        if (!seen_class[c] || cfg.klass[c].strict) continue;
        bound = class_bound(cfg, c);
        wait_count = longest_wait(out, 0, c, c, cfg);
        note($sformatf("%s: class %0d waited at most %0d decisions, bound %0d", phase, c, wait_count, bound));
        if (wait_count >= bound)
          fail($sformatf("%s: class %0d waited %0d decisions, its bound is %0d", phase, c, wait_count,
                         bound));
        if (real'(wait_count) / real'(bound - 1) > closest) closest = real'(wait_count) / real'(bound - 1);
      end
      for (int q = 0; q < NumQueues; q++) begin
        int bound;
        int wait_count;
        if (!seen_queue[q] || cfg.klass[cfg.queue_class[q]].strict) continue;
        bound = queue_bound_of(cfg, q);
        wait_count = longest_wait(out, 1, q, cfg.queue_class[q], cfg);
        if (wait_count >= bound)
          fail($sformatf("%s: queue %0d waited %0d decisions of class %0d, its bound is %0d", phase, q,
                         wait_count, cfg.queue_class[q], bound));
      end
      return closest;
    endfunction

    // Fill while paused, then drain
    task fill_and_drain(utm_env env, int queues[$], int lengths[$], int count,
                                  ref utm_packet sent[$]);
      pause_all(env);
      for (int i = 0; i < count; i++)
        foreach (queues[j])
          sent.push_back(env.packet(queues[j], (lengths[j] > 0) ? lengths[j] : mixed_length(env)));
      settle(env);
      resume_all(env);
      env.wait_drained(1000);
    endtask

    // Progress bounds, shaped audio and the port shaper
    task class_bound_test(utm_env env);
      localparam int AudioRate = 'h8000;
      localparam int AudioBurst = 1024;
      localparam int PortRate = 'h20000;
      localparam int PortBurst = 4096;
      utm_config cfg;
      utm_packet sent[$];
      int queues[$];
      int lengths[$];
      real closest;
      env.watchdog = 3_000_000;
      env.reset();

      // Class 0 bound of 21 decisions
      cfg = env.shadow.copy();
      cfg.klass[0].quantum = MaxLenBytes / 3;
      for (int k = 1; k < 6; k++) cfg.klass[k].quantum = MinLenBytes;
      env.configure(cfg);
      queues = '{0, 8, 16, 24, 32, 40};
      lengths = '{MaxLenBytes, MinLenBytes, MinLenBytes, MinLenBytes, MinLenBytes, MinLenBytes};
      for (int round = 0; round < 2; round++) fill_and_drain(env, queues, lengths, 4 + 36 * round, sent);
      check_delivery(env);
      env.check_registers();
      closest = check_bounds(sent, cfg, "tight quanta");
      if (closest * real'(class_bound(cfg, 0) - 1) < 10.0)
        fail("class 0 never waited two rounds of the other five classes, so the bound is not approached");

      // Random quanta
      for (int round = 0; round < 2; round++) begin
        sent.delete();
        cfg = env.shadow.copy();
        queues.delete();
        lengths.delete();
        for (int k = 0; k < 6; k++) begin
          cfg.klass[k].quantum = env.rng.chance(30) ? env.rng.range(MinLenBytes, 256) :
              env.rng.range(MinLenBytes, MaxLenBytes);
          for (int j = 0; j < 2; j++) begin
            int q = 8 * k + env.rng.range(0, 7);
            cfg.queue_quantum[q] = env.rng.chance(30) ? env.rng.range(MinLenBytes, 256) :
                env.rng.range(MinLenBytes, 16384);
            queues.push_back(q);
            lengths.push_back(0);
          end
        end
        env.configure(cfg);
        env.mac.ready_percent = 70;
        fill_and_drain(env, queues, lengths, 12, sent);
        env.mac.ready_percent = 100;
        void'(check_bounds(sent, cfg, $sformatf("random quanta %0d", round)));
        env.check_registers();
      end

      // Shaped audio beside class 0
      sent.delete();
      cfg = env.shadow.copy();
      cfg.klass[7].shaped = 1;
      cfg.klass[7].rate = AudioRate;
      cfg.klass[7].burst = AudioBurst;
      env.configure(cfg);
      begin
        utm_packet audio[$];
        utm_packet lower[$];
        longint t0;
        longint t1;
        real rate = real'(AudioRate) / 65536.0;
        real per_packet = real'(MinLenBytes + cfg.overhead);
        int worst_pairs = 0;
        pause_all(env);
        for (int i = 0; i < 200; i++) audio.push_back(env.packet(AudioQueue + i % 8, MinLenBytes));
        for (int i = 0; i < 60; i++) lower.push_back(env.packet(i % 8, 512));
        settle(env);
        resume_all(env);
        env.wait_drained();
        check_delivery(env);
        env.check_registers();
        audio.sort() with (item.t_present);
        lower.sort() with (item.t_present);

        // Audio choices against burst and rate
        foreach (audio[i]) begin
          for (int j = i; j < audio.size(); j++) begin
            real span = real'(audio[j].t_present - audio[i].choose_low + 1);
            real bound = (real'(AudioBurst) + rate * span) / per_packet + 1.0;
            if (real'(j - i + 1) > bound) begin
              worst_pairs++;
              if (worst_pairs <= 3)
                fail($sformatf("audio packets %0d to %0d: %0d chosen in %0.0f cycles, the shaper allows %.1f",
                               audio[i].id, audio[j].id, j - i + 1, span, bound));
            end
          end
        end

        // Audio at its rate, class 0 served
        t0 = audio[0].t_present;
        t1 = audio[audio.size()-1].t_present;
        note($sformatf("shaped audio: %0d packets in %0d cycles, the rate allows %.1f, class 0 sent %0d",
                       audio.size(), t1 - t0, (real'(AudioBurst) + rate * real'(t1 - t0)) / per_packet + 1.0,
                       count_between(lower, t0, t1)));
        if (real'(audio.size()) < rate * real'(t1 - t0) / per_packet - 2.0)
          fail("shaped audio left slower than its rate");
        if (count_between(lower, t0, t1) < 10) fail("class 0 was starved by shaped audio");
      end

      // Port shaper alone, MAC unpaced
      cfg = env.shadow.copy();
      cfg.klass[7].shaped = 0;
      cfg.port_shaped = 1;
      cfg.port_rate = PortRate;
      cfg.port_burst = PortBurst;
      env.configure(cfg);
      begin
        utm_packet lower[$];
        longint t_resume;
        longint t1;
        longint bytes = 0;
        real rate = real'(PortRate) / 65536.0;
        real allowed;
        real least;
        pause_all(env);
        for (int i = 0; i < 80; i++)
          lower.push_back(env.packet(8 * (i % 4) + i % 3, env.rng.range(MinLenBytes, 1518)));
        settle(env);
        t_resume = cycle;
        resume_all(env);
        env.wait_drained(2000);
        check_delivery(env);
        lower.sort() with (item.t_present);
        while (lower.size() > 0 && !lower[0].seen) void'(lower.pop_front());
        t1 = lower[lower.size()-1].t_present;
        foreach (lower[i]) bytes += lower[i].length + cfg.overhead;

        // No choice comes before the resume, and each comes within 16 cycles of its
        // bucket reaching zero
        allowed = real'(PortBurst) + rate * real'(t1 - t_resume) +
            real'(lower[lower.size()-1].length + cfg.overhead);
        least = rate * real'(t1 - lower[0].t_present - 16 * lower.size());
        note($sformatf("port shaper: %0d bytes with overhead chosen in %0d cycles, rate and burst allow %.0f",
                       bytes, t1 - t_resume, allowed));
        if (real'(bytes) > allowed)
          fail($sformatf("the port shaper let %0d bytes through, over %.0f", bytes, allowed));
        if (real'(bytes) < least)
          fail($sformatf("the port shaper let only %0d bytes through, under %.0f at its rate", bytes, least));
        cfg.port_shaped = 0;
        env.configure(cfg);
        env.check_registers();
      end
    endtask

    function int count_between(utm_packet list[$], longint t0, longint t1);
      int count = 0;
      foreach (list[i]) if (list[i].seen && list[i].t_present >= t0 && list[i].t_present <= t1) count++;
      return count;
    endfunction

    // Timing relations
    localparam int LinkBound = 24;
    localparam int ChoiceBound = 16;

    // ENQ_LO read with its access phase in a given cycle. The host drives the
    // setup phase right after an edge, so the access phase is two cycles later.
    task read_enqueue_at(utm_env env, int q, longint access, output longint value,
                                   output longint phase);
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
    endtask

    // Link within 24 cycles of the last beat, and an earlier read to measure it
    task check_link_time(utm_env env, utm_packet p, longint base, int early,
                                   ref int latest_missing, ref int earliest_counted);
      longint value;
      longint phase;
      while (!p.finished && error_count < error_limit) env.cycles(1);
      if (early > 0) begin
        read_enqueue_at(env, p.queue, p.t_last + early, value, phase);
        if (value == base + 1 && early < earliest_counted) earliest_counted = early;
        if (value == base && early > latest_missing) latest_missing = early;
      end
      read_enqueue_at(env, p.queue, p.t_last + LinkBound + 1, value, phase);
      if (phase != p.t_last + LinkBound + 1)
        fail($sformatf("the read for %s has its access phase in cycle %0d, not %0d", p.describe(), phase,
                       p.t_last + LinkBound + 1));
      else if (value != base + 1)
        fail($sformatf("%s is not linked %0d cycles after its last beat: ENQ of queue %0d reads %0d, not %0d",
                       p.describe(), LinkBound, p.queue, value, base + 1));
    endtask

    // First cycle with pause_rx[k] low
    function longint unpaused_from(utm_env env, int k, longint t);
      while (t < cycle && env.model.pause_rx_history[k][t%HistoryDepth]) t++;
      return t;
    endfunction

    // A packet chosen while another was linked comes within 16 cycles of the
    // request, unless it follows the packet ahead of it without a gap
    function int check_choice_times(utm_packet sent[$], int lookahead, ref int worst);
      utm_packet out[$];
      int late = 0;
      foreach (sent[i]) if (sent[i].seen) out.push_back(sent[i]);
      out.sort() with (item.t_present);
      for (int i = 1; i < out.size(); i++) begin
        utm_packet previous = out[i-1];
        int beats = beats_of_length(previous.length);
        longint request = (beats <= lookahead) ? previous.t_present :
            previous.t_present + beats - lookahead - 1;
        bit ready = 0;
        for (int j = i; j < out.size(); j++) if (out[j].t_last + LinkBound < request) ready = 1;
        if (!ready || out[i].t_present == previous.t_out_last + 1) continue;
        if (out[i].t_present - request > worst) worst = int'(out[i].t_present - request);
        if (out[i].t_present - request > ChoiceBound) begin
          late++;
          if (late <= 3)
            fail($sformatf("%s is presented %0d cycles after the request in cycle %0d, with packets linked",
                           out[i].describe(), out[i].t_present - request, request));
        end
      end
      return out.size();
    endfunction

    // Link, decision and first beat timing
    task port_timing(utm_env env);
      int latest_missing = 0;
      int earliest_counted = LinkBound + 1;
      int worst_choice = 0;
      int worst_idle = 0;
      int checked = 0;
      utm_packet sent[$];
      env.watchdog = 1_500_000;
      env.reset();
      pause_all(env);

      // Single packets
      for (int i = 0; i < 48; i++) begin
        int q = env.rng.range(0, NumQueues - 1);
        int lengths[7] = '{MinLenBytes, MinLenBytes + 1, CellBytes, CellBytes + 1, 1500, MaxLenBytes,
                           mixed_length(env)};
        longint base;
        utm_packet p;
        env.model.flush(cycle);
        base = env.model.branches[0].enqueued[q];
        p = env.packet(q, lengths[i % 7]);
        check_link_time(env, p, base, 2 + i % 20, latest_missing, earliest_counted);
        settle(env, 60);
        if (!p.admitted) fail($sformatf("the model does not admit %s", p.describe()));
      end
      env.check_registers(0);

      // Bursts on twelve queues
      for (int i = 0; i < 20; i++) begin
        int queues[$];
        utm_packet burst[$];
        utm_packet target;
        longint base;
        for (int q = 0; q < NumQueues; q++) queues.push_back(q);
        queues.shuffle();
        env.model.flush(cycle);
        for (int j = 0; j < 12; j++) burst.push_back(env.packet(queues[j], env.rng.range(MinLenBytes, 256)));
        target = burst[env.rng.range(0, 11)];
        base = env.model.branches[0].enqueued[target.queue];
        check_link_time(env, target, base, 0, latest_missing, earliest_counted);
        settle(env, 60);
        if (i % 5 == 4) begin
          resume_all(env);
          env.wait_drained();
          env.check_registers();
          pause_all(env);
        end
      end
      note($sformatf("links: a read %0d cycles after the last beat missed one, one %0d cycles after counted it",
                     latest_missing, earliest_counted));

      // Class unpaused over a linked packet
      for (int i = 0; i < 40; i++) begin
        int k = env.rng.range(0, NumClasses - 1);
        int q = queue_of_class(env, k);
        utm_packet p = env.packet(q, mixed_length(env));
        longint from;
        settle(env, 60);
        from = cycle;
        env.pause.value = ~(8'(1) << k);
        while (!p.seen && error_count < error_limit) env.cycles(1);
        from = unpaused_from(env, k, from);
        if (p.t_present - from > worst_idle) worst_idle = int'(p.t_present - from);
        if (p.t_present - from > ChoiceBound)
          fail($sformatf("%s is presented %0d cycles after pause_rx[%0d] fell", p.describe(),
                         p.t_present - from, k));
        while (!p.done && error_count < error_limit) env.cycles(1);
        pause_all(env);
      end

      // Idle block
      resume_all(env);
      for (int i = 0; i < 24; i++) begin
        utm_packet p = env.packet(env.rng.range(0, NumQueues - 1), mixed_length(env));
        while (!p.seen && error_count < error_limit) env.cycles(1);
        if (p.t_present - p.t_last > LinkBound + ChoiceBound)
          fail($sformatf("%s is presented %0d cycles after its last beat in an idle block", p.describe(),
                         p.t_present - p.t_last));
        env.wait_drained(60);
      end
      env.check_registers();
      note($sformatf("first beat at most %0d cycles after pause_rx fell", worst_idle));

      // Backlogged egress at full speed
      for (int lookahead = 0; lookahead <= 16; lookahead += (lookahead == 0) ? 4 : 12) begin
        utm_config cfg = env.shadow.copy();
        cfg.lookahead = lookahead;
        env.configure(cfg);
        sent.delete();
        pause_all(env);
        for (int j = 0; j < 150; j++)
          sent.push_back(env.packet(env.rng.range(0, 47), env.rng.range(MinLenBytes, 700)));
        settle(env);
        resume_all(env);
        env.wait_drained();
        checked += check_choice_times(sent, cfg.lookahead, worst_choice);
        env.check_registers();
      end
      note($sformatf("%0d backlogged packets, those after a gap presented at most %0d cycles after the request",
                     checked, worst_choice));
    endtask

    localparam int StatusPending = 1;
    localparam int StatusIngressPending = 2;
    localparam int StatusEgressPending = 4;

    // STATUS while the ingress side waits for a packet being written. That side
    // takes the shadow of the cycle it applies, so the merged second alpha wins.
    task commit_status(utm_env env);
      localparam int Watch = 300;
      utm_config cfg;
      utm_packet held;
      utm_packet probe[$];
      int status;
      int value;
      int threshold_drops;
      longint t_write;
      env.watchdog = 1_000_000;
      env.reset();
      pause_all(env);

      // Jumbo stalled mid-packet
      held = env.packet(9, MaxLenBytes);
      while (!held.started && error_count < error_limit) env.cycles(1);
      env.cycles(8);
      env.ingress.gap_percent = 100;
      env.cycles(40);
      if (held.finished) fail("the jumbo finished before the COMMIT");

      // First COMMIT. The egress side waits for admission's check of it,
      // which waits for the jumbo.
      cfg = env.shadow.copy();
      cfg.klass[0].alpha = 3;
      cfg.klass[1].quantum = 4096;
      env.write(env.class_address(0, RegClassMode), cfg.mode_word(0));
      env.write(env.class_address(1, RegClassQuantum), cfg.klass[1].quantum);
      env.shadow = cfg.copy();
      env.write(RegCommit, 1);
      t_write = cycle;
      env.model.commit_egress(cfg, t_write, Never);
      while (cycle < t_write + Watch && error_count < error_limit) begin
        env.read(RegStatus, status);
        if (status != (StatusPending | StatusIngressPending))
          fail($sformatf("STATUS reads %h %0d cycles after a COMMIT whose ingress side waits for a packet",
                         status, env.apb.access_phase - t_write));
      end

      // Shadow read-back
      env.read(env.class_address(0, RegClassMode), value);
      if (value != cfg.mode_word(0))
        fail($sformatf("class 0 MODE reads %h while pending, shadow %h", value, cfg.mode_word(0)));
      env.read(env.class_address(1, RegClassQuantum), value);
      if (value != cfg.klass[1].quantum) fail($sformatf("class 1 QUANTUM reads %0d while pending", value));

      // Second COMMIT, merged
      cfg.klass[0].alpha = 2;
      env.write(env.class_address(0, RegClassMode), cfg.mode_word(0));
      env.shadow = cfg.copy();
      env.write(RegCommit, 1);
      env.model.commit_ingress(cfg, t_write, Never);
      env.read(RegStatus, status);
      if ((status & (StatusPending | StatusIngressPending)) != (StatusPending | StatusIngressPending))
        fail($sformatf("STATUS reads %h after the second COMMIT", status));

      // Jumbo resumes
      env.ingress.gap_percent = 0;
      for (int i = 0; i < 2000; i++) begin
        env.read(RegStatus, status);
        if (status == 0) break;
        if ((status & StatusPending) == 0)
          fail($sformatf("STATUS reads %h, a side pending without PENDING", status));
      end
      if (status != 0) fail($sformatf("STATUS stays %h after the jumbo finished", status));
      env.model.commit_done(cycle);
      if (!held.finished) fail("STATUS cleared before the jumbo finished");
      env.cycles(8);

      // Class 0 threshold, 11 packets under alpha 2 and 17 under alpha 3
      threshold_drops = env.model.covered("drop_reason_4");
      for (int i = 0; i < 30; i++) probe.push_back(env.packet(i % 8, 8 * CellBytes));
      settle(env);
      env.check_registers(0);
      if (env.model.covered("drop_reason_4") == threshold_drops)
        fail("class 0 never reached its dynamic threshold, so alpha is not shown");
      foreach (probe[i])
        if (probe[i].outcomes != 1) fail($sformatf("%s has several outcomes", probe[i].describe()));
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // Writable registers and field masks
    typedef struct {
      int address;
      int mask;
    } field_t;

    function void writable_registers(ref field_t list[$]);
      int masks[7] = '{'h0F37, 'hFFF, 'hFFF, 'h0FFF_0FFF, 'hFFFF, 'h1F_FFFF, 'hF_FFFF};
      list.delete();
      list.push_back('{RegIrqEnable, 'h7});
      list.push_back('{RegPortCtrl, 'h001F_FF01});
      list.push_back('{RegPortRate, 'h1F_FFFF});
      list.push_back('{RegPortBurst, 'hF_FFFF});
      for (int k = 0; k < NumClasses; k++)
        for (int i = 0; i < 7; i++) list.push_back('{RegClassBase + RegClassStride * k + 4 * i, masks[i]});
      for (int q = 0; q < NumQueues; q++) list.push_back('{RegQueueBase + 4 * q, 'hFFFF_0007});
    endfunction

    function int config_word(utm_config cfg, int address);
      int k = (address - RegClassBase) / RegClassStride;
      case (address)
        RegIrqEnable: return cfg.irq_enable;
        RegPortCtrl: return cfg.port_ctrl_word();
        RegPortRate: return cfg.port_rate;
        RegPortBurst: return cfg.port_burst;
        default: ;
      endcase
      if (address >= RegQueueBase) return cfg.queue_word((address - RegQueueBase) / 4);
      case ((address - RegClassBase) % RegClassStride)
        RegClassMode: return cfg.mode_word(k);
        RegClassReserve: return cfg.klass[k].reserve;
        RegClassHeadroom: return cfg.klass[k].headroom;
        RegClassXoff: return cfg.xoff_word(k);
        RegClassQuantum: return cfg.klass[k].quantum;
        RegClassRate: return cfg.klass[k].rate;
        default: return cfg.klass[k].burst;
      endcase
    endfunction

    // Readback of every writable register
    task check_readback(utm_env env, utm_config cfg, string when);
      field_t list[$];
      int value;
      writable_registers(list);
      foreach (list[i]) begin
        env.read(list[i].address, value);
        if (value != config_word(cfg, list[i].address))
          fail($sformatf("%s: register %h reads %h, expected %h", when, list[i].address, value,
                         config_word(cfg, list[i].address)));
      end
    endtask

    // Unmapped and read-only words
    function void unmapped_words(ref int list[$]);
      list.delete();
      for (int a = 'h034; a < RegClassBase; a += 4) list.push_back(a);
      for (int a = RegQueueBase + 4 * NumQueues; a < RegCounterBase; a += 4) list.push_back(a);
      for (int q = 0; q < NumQueues; q++) begin
        list.push_back(RegCounterBase + RegCounterStride * q + 'h18);
        list.push_back(RegCounterBase + RegCounterStride * q + 'h1C);
      end
      for (int a = RegCounterBase + RegCounterStride * NumQueues; a < 'h1000; a += 4) list.push_back(a);
    endfunction

    function void read_only_words(ref int list[$]);
      list = '{RegId, RegStatus, RegPause, RegTotalOccupancy, RegLengthErrors, RegClassMismatch};
      for (int k = 0; k < NumClasses; k++)
        list.push_back(RegClassBase + RegClassStride * k + RegClassOccupancy);
      for (int q = 0; q < NumQueues; q++)
        for (int i = 0; i < 6; i++) list.push_back(RegCounterBase + RegCounterStride * q + 4 * i);
    endfunction

    // irq two cycles after a write
    task check_irq(utm_env env, int enable, int errors, string when);
      env.cycles(2);
      if (env.ctrl.irq !== ((enable & errors & 7) != 0))
        fail($sformatf("%s: irq is %b with ERROR %h and IRQ_ENABLE %h", when, env.ctrl.irq, errors, enable));
    endtask

    // Register map and reset
    task register_map(utm_env env);
      field_t writable[$];
      int words[$];
      int value;
      int errors;
      int marks[NumClasses+1];
      utm_config cfg;
      utm_config active;
      env.watchdog = 1_500_000;
      env.reset();
      writable_registers(writable);

      // Reserved bits and strobes
      foreach (writable[i]) begin
        int address = writable[i].address;
        int mask = writable[i].mask;
        int expect_value = 0;
        env.write(address, -1);
        env.read(address, value);
        if (value != mask)
          fail($sformatf("register %h reads %h after all ones, fields %h", address, value, mask));
        env.write(address, 0);
        env.read(address, value);
        if (value != 0) fail($sformatf("register %h reads %h after zero", address, value));
        for (int b = 0; b < 4; b++) begin
          int pattern = int'(env.rng.next());
          int lane = 'hFF << (8 * b);
          env.write(address, pattern, 0, 4'(1 << b));
          expect_value = (expect_value & ~lane) | (pattern & lane & mask);
          env.read(address, value);
          if (value != expect_value)
            fail($sformatf("register %h reads %h after a write of %h to byte %0d, expected %h", address, value,
                           pattern, b, expect_value));
        end
        env.write(address, config_word(env.shadow, address));
      end
      check_readback(env, env.shadow, "after the strobe sweep");

      // State a stray access would change
      cfg = env.shadow.copy();
      cfg.klass[7].reserve = 32;
      cfg.klass[7].headroom = 0;
      cfg.klass[7].xoff = 16;
      cfg.klass[7].xon = 8;
      env.configure(cfg);
      cfg = env.shadow.copy();
      cfg.klass[0].reserve = 2000;
      env.configure(cfg, 1);
      env.shadow.klass[0].reserve = 32;
      env.write(env.class_address(0, RegClassReserve), 32);
      pause_all(env);
      for (int i = 0; i < 5; i++) void'(env.packet(AudioQueue + i, 8 * CellBytes));
      for (int i = 0; i < 60; i++) void'(env.packet(env.rng.range(0, 47), mixed_length(env)));
      void'(env.packet(3, MinLenBytes - 1, LenShort));
      settle(env);
      env.pause.value = 8'h80;
      env.wait_blocked();
      env.model.flush(cycle);
      env.check_registers(0);
      if (env.ctrl.pause_tx[7] !== 1'b1) fail("pause_tx[7] is low with audio over its XOFF");
      for (int k = 0; k <= NumClasses; k++) begin
        env.read((k == NumClasses) ? RegTotalOccupancy : env.class_address(k, RegClassOccupancy), value);
        marks[k] = value;
      end
      env.read(RegError, errors);
      if (errors != 7)
        fail($sformatf("ERROR reads %h before the sweep, the test needs all three bits", errors));
      active = env.shadow.copy();
      env.shadow.klass[0].alpha = 0;
      env.write(env.class_address(0, RegClassMode), env.shadow.mode_word(0));

      // PSLVERR sweep
      unmapped_words(words);
      foreach (words[i]) begin
        env.read(words[i], value, 1);
        env.write(words[i], -1, 1);
      end
      read_only_words(words);
      foreach (words[i]) env.write(words[i], -1, 1);
      foreach (writable[i]) words.push_back(writable[i].address);
      words.push_back(RegCommit);
      words.push_back(RegError);
      words.push_back(RegHwmClear);
      foreach (words[i]) begin
        for (int offset = 1; offset < 4; offset++) begin
          env.read(words[i] + offset, value, 1);
          env.write(words[i] + offset, -1, 1);
        end
      end
      env.read(RegStatus, value);
      if (value != 0) fail($sformatf("STATUS reads %h after the PSLVERR sweep", value));
      env.read(RegError, value);
      if (value != errors) fail($sformatf("ERROR reads %h after the PSLVERR sweep, was %h", value, errors));
      check_readback(env, env.shadow, "after the PSLVERR sweep");
      for (int k = 0; k <= NumClasses; k++) begin
        env.read((k == NumClasses) ? RegTotalOccupancy : env.class_address(k, RegClassOccupancy), value);
        if (value != marks[k])
          fail($sformatf("occupancy register of %s reads %h after the PSLVERR sweep, was %h",
                         (k == NumClasses) ? "the total" : $sformatf("class %0d", k), value, marks[k]));
      end
      env.check_registers(0);

      // Class 0 still on the active alpha
      for (int i = 0; i < 30; i++) void'(env.packet(i % 8, 8 * CellBytes));
      settle(env);
      env.check_registers(0);
      env.shadow.klass[0].alpha = active.klass[0].alpha;
      env.write(env.class_address(0, RegClassMode), env.shadow.mode_word(0));

      // IRQ_ENABLE and W1C per bit
      for (int enable = 0; enable < 8; enable++) begin
        env.write(RegIrqEnable, enable);
        check_irq(env, enable, errors, $sformatf("IRQ_ENABLE %0d", enable));
      end
      env.shadow.irq_enable = 7;
      env.write(RegError, 0);
      env.read(RegError, value);
      if (value != errors) fail($sformatf("a write of zero to ERROR leaves %h", value));
      for (int b = 0; b < 3; b++) begin
        env.write(RegError, 1 << b);
        env.model.clear_errors(1 << b);
        errors &= ~(1 << b);
        env.read(RegError, value);
        if (value != errors)
          fail($sformatf("ERROR reads %h after clearing bit %0d, expected %h", value, b, errors));
        check_irq(env, 7, errors, $sformatf("ERROR bit %0d cleared", b));
      end

      // PAUSE in traffic
      env.pause.random_classes = 8'h7F;
      env.pause.toggle_percent = 20;
      for (int i = 0; i < 200; i++) begin
        bit found = 0;
        env.read(RegPause, value);
        for (longint t = env.apb.access_phase - 1; t <= env.apb.access_end; t++) begin
          logic [7:0] rx;
          for (int k = 0; k < NumClasses; k++) rx[k] = env.model.pause_rx_history[k][t%HistoryDepth];
          if (value[15:8] == rx) found = 1;
        end
        if (!found || value[7:0] != 8'h80 || value[31:16] != 0)
          fail($sformatf("PAUSE reads %h in cycles %0d to %0d", value, env.apb.access_phase,
                         env.apb.access_end));
      end
      env.pause.random_classes = 0;
      env.pause.value = 8'hFF;

      // Reset with every field changed
      cfg = env.shadow.copy();
      for (int k = 0; k < 7; k++) begin
        cfg.klass[k].quantum = env.rng.range(MinLenBytes, 8000);
        cfg.klass[k].rate = env.rng.range(1, 'h1F_FFFF);
        cfg.klass[k].burst = env.rng.range(0, 'hF_FFFF);
        cfg.klass[k].alpha = env.rng.range(0, 15);
        cfg.klass[k].shaped = env.rng.chance(50);
      end
      for (int q = 0; q < NumQueues; q++) begin
        cfg.queue_quantum[q] = env.rng.range(1, 'hFFFF);
        if (q < 56) cfg.queue_class[q] = env.rng.range(0, 6);
      end
      cfg.port_rate = env.rng.range(1, 'h1F_FFFF);
      cfg.port_burst = env.rng.range(0, 'hF_FFFF);
      cfg.lookahead = env.rng.range(0, 31);
      cfg.overhead = env.rng.range(0, 255);
      env.configure(cfg);
      void'(env.packet(5, MaxLenBytes + 1, LenLong));
      settle(env);
      if (env.ctrl.irq !== 1'b1 || env.ctrl.pause_tx[7] !== 1'b1)
        fail($sformatf("irq %b and pause_tx[7] %b before the reset, the test needs both high", env.ctrl.irq,
                       env.ctrl.pause_tx[7]));
      env.reset();
      resume_all(env);
      check_readback(env, env.shadow, "after the reset");
      env.read(RegStatus, value);
      if (value != 0) fail($sformatf("STATUS reads %h after the reset", value));
      env.read(RegPause, value);
      if (value != 0) fail($sformatf("PAUSE reads %h after the reset", value));
      env.check_registers();
      for (int i = 0; i < 40; i++) void'(env.packet(env.rng.range(0, NumQueues - 1), mixed_length(env)));
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // Fill one class until a drop
    task fill_until_drop(utm_env env, int k, int length, int limit = 400);
      bit dropped = 0;
      for (int i = 0; i < limit && !dropped && error_count < error_limit; i += 4) begin
        utm_packet batch[$];
        for (int j = 0; j < 4; j++) batch.push_back(env.packet(8 * k + (i + j) % 8, length));
        settle(env, 60);
        foreach (batch[j]) if (!batch[j].admitted) dropped = 1;
      end
      if (!dropped) fail($sformatf("class %0d took %0d packets of %0d bytes without a drop", k, limit, length));
    endtask

    // Dynamic threshold, negative F and refused arrivals
    task admission_rules(utm_env env);
      localparam int Free = 200;
      utm_config cfg;
      utm_packet sent[$];
      int value;
      longint mismatches = 0;
      longint length_errors = 0;
      length_error_e kinds[3] = '{LenLastEarly, LenLastLate, LenBadKeep};
      env.watchdog = 2_000_000;
      env.reset();

      // F starts at 200 cells
      cfg = env.shadow.copy();
      cfg.klass[4].reserve = NumCells - Free - cfg.reserved_total() + cfg.klass[4].reserve;
      env.configure(cfg);

      // Every alpha code
      for (int code = 0; code < 16; code++) begin
        int admitted[2];
        cfg = env.shadow.copy();
        cfg.klass[0].alpha = code;
        cfg.klass[1].alpha = 15 - code;
        env.configure(cfg);
        pause_all(env);
        for (int k = 0; k < 2; k++) begin
          fill_until_drop(env, k, 8 * CellBytes);
          fill_until_drop(env, k, MinLenBytes);
          admitted[k] = env.model.branches[0].occupancy[k];
        end
        env.check_registers(0);
        note($sformatf("alpha codes %0d and %0d: class 0 holds %0d cells and class 1 %0d", code, 15 - code,
                       admitted[0], admitted[1]));
        resume_all(env);
        env.wait_drained();
      end
      env.check_registers();

      // Example of the Admission section
      cfg = env.shadow.copy();
      cfg.klass[0].alpha = 9;
      cfg.klass[1].alpha = 6;
      env.configure(cfg);
      pause_all(env);
      for (int i = 0; i < 25; i++) void'(env.packet(i % 8, 4 * CellBytes));
      settle(env);
      if (env.model.branches[0].occupancy[0] != 100) fail("class 0 does not hold 100 cells for the example");
      cfg = env.shadow.copy();
      cfg.klass[0].alpha = 6;
      cfg.klass[4].reserve += Free - 40 - 68;
      env.configure(cfg);
      env.cycles(8);
      if (free_now(env) != 40) fail($sformatf("F is %0d for the example, not 40", free_now(env)));
      sent.delete();
      sent.push_back(env.packet(1, MaxLenBytes));
      sent.push_back(env.packet(2, 1500));
      settle(env);
      foreach (sent[i])
        if (sent[i].admitted) fail($sformatf("the model admits %s in the example", sent[i].describe()));
      env.check_registers(0);

      // F at -20
      cfg = env.shadow.copy();
      cfg.klass[4].reserve += 60;
      env.configure(cfg);
      env.cycles(8);
      if (free_now(env) != -20) fail($sformatf("F is %0d, not -20", free_now(env)));
      for (int i = 0; i < 4; i++) void'(env.packet(16 + i, MinLenBytes));
      void'(env.packet(24, 40 * CellBytes));
      void'(env.packet(3, MinLenBytes));
      settle(env);
      env.check_registers(0);

      // Refused and length-dropped arrivals
      env.write(RegError, 1 << ErrorLength);
      env.model.clear_errors(1 << ErrorLength);
      sent.delete();
      for (int i = 0; i < 10; i++) sent.push_back(env.packet(i % 8, 8 * CellBytes, LenOk, 3));
      for (int i = 0; i < 9; i++) sent.push_back(env.packet(i % 8, 8 * CellBytes, kinds[i % 3]));
      settle(env);
      foreach (sent[i])
        if (sent[i].admitted) fail($sformatf("the model admits %s over the threshold", sent[i].describe()));
      env.read(RegError, value);
      if (value & (1 << ErrorLength))
        fail("refused arrivals with a wrong TLAST or TKEEP set ERROR.LENGTH_ERROR");
      for (int i = 0; i < 10; i++)
        sent.push_back(env.packet(40 + i % 8, (i % 2) ? MinLenBytes - 1 - i : MaxLenBytes + 1 + i,
                                  (i % 2) ? LenShort : LenLong, 7));
      for (int i = 0; i < 6; i++) sent.push_back(env.packet(17 + i, 2 * CellBytes, LenOk, 6));
      settle(env);
      foreach (env.model.packets[i]) begin
        utm_packet p = env.model.packets[i];
        if (p.epoch != env.model.epoch || !p.decided) continue;
        if (!p.length_valid()) length_errors++;
        else begin
          if (p.tuser_class != env.shadow.queue_class[p.queue]) mismatches++;
          if (p.error != LenOk && p.admitted) length_errors++;
        end
      end
      env.read(RegClassMismatch, value);
      if (value != mismatches)
        fail($sformatf("CLASS_MISMATCH reads %0d, expected %0d: every arrival that reaches admission", value,
                       mismatches));
      env.read(RegLengthErrors, value);
      if (value != length_errors)
        fail($sformatf("LENGTH_ERRORS reads %0d, expected %0d: no refused arrival", value, length_errors));
      env.check_registers(0);
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask

    // Random waves on every queue but video's, each followed by a video storm
    task mix_waves(utm_env env, int waves, int per_wave, int storm);
      length_error_e kinds[5] = '{LenShort, LenLong, LenLastEarly, LenLastLate, LenBadKeep};
      for (int wave = 0; wave < waves && error_count < error_limit; wave++) begin
        for (int i = 0; i < per_wave; i++) begin
          int pick = env.rng.range(0, NumQueues - 9);
          int q = (pick < VideoQueue) ? pick : pick + 8;
          int k = env.shadow.queue_class[q];
          length_error_e kind = env.rng.chance(1) ? kinds[env.rng.range(0, 4)] : LenOk;
          int length = (kind == LenShort) ? env.rng.range(1, MinLenBytes - 1) :
              (kind == LenLong) ? env.rng.range(MaxLenBytes + 1, 16383) : mixed_length(env);
          if (env.rng.chance(2)) k = (k + 1) % NumClasses;
          void'(env.packet(q, length, kind, k));
        end
        while (env.ingress.waiting.size() > per_wave / 4 && error_count < error_limit) env.cycles(100);

        // Video comes only in storms. The link partner holds classes 0 to 6
        // from the end of the wave until the video fill is in, so that the
        // end of the wave stays in the buffer as victims, and lets them go
        // when the storm starts, so that the storm meets a running egress.
        begin
          utm_packet first;
          utm_packet last;
          int fill;
          env.pause.value = 8'h7F;
          while (env.ingress.waiting.size() > 0 && error_count < error_limit) env.cycles(100);
          env.cycles(1000);
          fill = free_now(env) / 32 + 4;
          for (int i = 0; i < fill; i++) void'(env.packet(VideoQueue + i % 8, 32 * CellBytes));
          for (int i = 0; i < storm; i++) begin
            last = env.packet(VideoQueue + i % 8, MinLenBytes);
            if (i == 0) first = last;
          end
          while (!first.started && error_count < error_limit) env.cycles(1);
          env.pause.value = 0;
          while (!last.finished && error_count < error_limit) env.cycles(100);
        end

        // The next wave starts once the egress has made room again
        for (int i = 0; i < 100 && free_now(env) < NumCells / 8; i++) env.cycles(100);
      end
    endtask

    // Every class at once, with commits and reads in traffic
    task random_mix(utm_env env);
      utm_config cfg;
      int moved[$];
      bit waves_done = 0;
      env.watchdog = 3_000_000;
      env.reset();
      cfg = env.shadow.copy();
      for (int k = 0; k < 6; k++) cfg.klass[k].quantum = env.rng.range(256, 4096);
      for (int q = 0; q < NumQueues; q++)
        if (env.rng.chance(25)) cfg.queue_quantum[q] = env.rng.range(MinLenBytes, MaxLenBytes);
      cfg.klass[2].shaped = 1;
      cfg.klass[2].rate = env.rng.range('h8000, 'h40000);
      cfg.klass[2].burst = env.rng.range(MaxLenBytes, 16384);
      cfg.klass[6].shaped = 1;
      cfg.klass[6].rate = env.rng.range('h10000, 'h80000);
      cfg.klass[6].burst = env.rng.range(2048, MaxLenBytes);
      env.configure(cfg);
      env.ingress.gap_percent = 10;
      env.ingress.xoff_delay = 900;
      env.mac.ready_percent = 70;
      env.pause.random_classes = 8'h80;
      env.pause.toggle_percent = 1;
      fork
        begin
          mix_waves(env, 6, 200, 40);
          waves_done = 1;
        end
        env.sweep_registers(Never, 1500);
        random_reads(env, cycle + 150_000);
        begin
          env.cycles(env.read_rng.range(10_000, 40_000));
          env.clear_marks();
        end
      join_none

      // Map COMMIT, then pool COMMIT
      env.cycles(env.rng.range(15_000, 25_000));
      cfg = env.shadow.copy();
      for (int i = 0; i < 6; i++) begin
        int q = env.rng.range(0, 39);
        cfg.queue_class[q] = (cfg.queue_class[q] + env.rng.range(1, 4)) % 5;
        moved.push_back(q);
      end
      env.configure(cfg);
      note($sformatf("map COMMIT in cycle %0d moved queues %p", cycle, moved));
      env.cycles(env.rng.range(15_000, 25_000));
      cfg = env.shadow.copy();
      for (int k = 0; k < 5; k++) begin
        cfg.klass[k].reserve = env.rng.range(0, 96);
        cfg.klass[k].alpha = env.rng.range(3, 9);
      end
      cfg.klass[5].reserve = env.rng.range(0, 64);
      cfg.klass[7].headroom = env.rng.range(256, 320);
      env.configure(cfg);
      note($sformatf("pool COMMIT in cycle %0d", cycle));

      while ((!waves_done || !env.ingress.idle()) && error_count < error_limit) env.cycles(1000);
      env.pause.random_classes = 0;
      env.pause.value = 0;

      // Shapers off, so the drain does not wait for a slow bucket
      cfg = env.shadow.copy();
      cfg.klass[2].shaped = 0;
      cfg.klass[6].shaped = 0;
      env.configure(cfg);
      env.wait_drained(300);
      env.stop_sweep();
      wait fork;
      check_delivery(env);
      env.check_registers();
      env.require_cover("pushout", 10);
    endtask
  endclass

  string names[$] = '{
      "smoke",
      "random_backpressure",
      "length_errors",
      "full_buffer",
      "one_packet_queues",
      "packet_sizes",
      "reset_traffic",
      "random_init",
      "map_rewrite",
      "pushout",
      "pushout_tail_arriving",
      "pushout_too_large",
      "audio_pause_full",
      "audio_no_drop_100m",
      "audio_no_drop_2g5",
      "audio_no_drop_10g",
      "audio_latency_100m",
      "audio_latency_2g5",
      "audio_latency_10g",
      "audio_latency_10g_unshaped",
      "audio_latency_sweep_10g",
      "video_storm",
      "utilization_10g",
      "dwrr_shares",
      "shaper_jumbo",
      "registers",
      "pop_at_pushout",
      "overclaim",
      "video_storm_share",
      "xoff_map_commit",
      "pushout_release_discard",
      "pool_overclaim",
      "negative_free_space",
      "audio_behind_control_100m",
      "audio_behind_jumbo_100m",
      "audio_behind_pushout",
      "map_walk_offsets",
      "map_commit_in_run",
      "queue_bound",
      "lossless_classes",
      "class_bound",
      "port_timing",
      "commit_status",
      "register_map",
      "admission_rules",
      "random_mix",
      "storm_egress",
      "storm_exhaust"
  };

  function automatic bit known_test(string name);
    foreach (names[i]) if (names[i] == name) return 1;
    return 0;
  endfunction

  // Fixed seed of each test, from its name
  function automatic longint unsigned test_seed(string name);
    longint unsigned hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash ^= longint'(name[i]);
      hash *= 64'h0000_0100_0000_01B3;
    end
    return hash;
  endfunction

  task automatic run_test(utm_env env, string name);
    utm_rule_tests rules = new();
    case (name)
      "smoke": utm_smoke_test::run(env);
      "random_backpressure": utm_random_backpressure_test::run(env);
      "length_errors": utm_length_errors_test::run(env);
      "full_buffer": utm_full_buffer_test::run(env);
      "one_packet_queues": utm_one_packet_queues_test::run(env);
      "packet_sizes": utm_packet_sizes_test::run(env);
      "reset_traffic": utm_reset_traffic_test::run(env);
      "random_init": utm_random_init_test::run(env);
      "map_rewrite": utm_map_rewrite_test::run(env);
      "pushout": utm_pushout_test::run(env);
      "pushout_tail_arriving": utm_pushout_tail_arriving_test::run(env);
      "pushout_too_large": utm_pushout_too_large_test::run(env);
      "audio_pause_full": utm_audio_pause_full_test::run(env);
      "audio_no_drop_100m": utm_audio_no_drop_test::run(env, Rate100M, 0);
      "audio_no_drop_2g5": utm_audio_no_drop_test::run(env, Rate2G5, 2);
      "audio_no_drop_10g": utm_audio_no_drop_test::run(env, Rate10G, 4);
      "audio_latency_100m": utm_audio_latency_test::run(env, Rate100M, 0, 2);
      "audio_latency_2g5": utm_audio_latency_test::run(env, Rate2G5, 2, 8);
      "audio_latency_10g": utm_audio_latency_test::run(env, Rate10G, 4, 16);
      "audio_latency_10g_unshaped": utm_audio_latency_test::run(env, Rate10G, 4, 16, 0);
      "audio_latency_sweep_10g": utm_audio_latency_sweep_test::run(env, Rate10G);
      "video_storm": utm_video_storm_test::run(env);
      "utilization_10g": utm_utilization_test::run(env);
      "dwrr_shares": utm_dwrr_shares_test::run(env);
      "shaper_jumbo": utm_shaper_jumbo_test::run(env);
      "registers": utm_registers_test::run(env);
      "pop_at_pushout": utm_pop_at_pushout_test::run(env);
      "overclaim": utm_overclaim_test::run(env);
      "video_storm_share": utm_video_storm_share_test::run(env);
      "xoff_map_commit": utm_xoff_map_commit_test::run(env);
      "pushout_release_discard": utm_pushout_release_discard_test::run(env);
      "pool_overclaim": utm_pool_overclaim_test::run(env);
      "negative_free_space": utm_negative_free_space_test::run(env);
      "audio_behind_control_100m": utm_audio_behind_jumbo_test::run(env, 48);
      "audio_behind_jumbo_100m": utm_audio_behind_jumbo_test::run(env, 0);
      "audio_behind_pushout": utm_audio_behind_pushout_test::run(env);
      "map_walk_offsets": utm_map_walk_offsets_test::run(env);
      "map_commit_in_run": utm_map_commit_in_run_test::run(env);
      "queue_bound": utm_queue_bound_test::run(env);
      "lossless_classes": rules.lossless_classes(env);
      "class_bound": rules.class_bound_test(env);
      "port_timing": rules.port_timing(env);
      "commit_status": rules.commit_status(env);
      "register_map": rules.register_map(env);
      "admission_rules": rules.admission_rules(env);
      "random_mix": rules.random_mix(env);
      "storm_egress": utm_storm_test_pkg::utm_storm_egress_test::run(env);
      "storm_exhaust": utm_storm_exhaust_pkg::utm_storm_exhaust_test::run(env);
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask

  // Offsets that the walk tests sweep
  localparam int SweepLow = -2;
  localparam int SweepHigh = 3;

  function automatic void clear_walk_offsets();
    foreach (walk_offsets[kind, i]) walk_offsets[kind][i] = 0;
  endfunction

  function automatic int walk_count(int kind, int offset);
    return walk_offsets[kind][offset-WalkOffsetLow];
  endfunction

  function automatic string walk_summary(int kind);
    string text = "";
    for (int offset = WalkOffsetLow; offset <= WalkOffsetHigh; offset++)
      if (walk_count(kind, offset) > 0)
        text = {text, $sformatf(" %0d (%0d times)", offset, walk_count(kind, offset))};
    return (text == "") ? " none" : text;
  endfunction

  // COMMIT of a map that moves queue q to another class. The APB host runs
  // without idle cycles here, so the COMMIT lands a fixed number of cycles
  // after the call.
  task automatic move_queue(utm_env env, int q, int klass);
    utm_config cfg = env.shadow.copy();
    longint last_read = walk_read_cycle[q];
    cfg.queue_class[q] = klass;
    env.configure(cfg);
    if (walk_read_cycle[q] == last_read)
      fail($sformatf("the walk never moved queue %0d to class %0d", q, klass));
  endtask

  // First beat of p lead cycles before the caller goes on, or -lead cycles after
  task automatic lead_by(utm_env env, utm_packet p, int lead);
    if (lead < 0) begin
      p.gap_before = -lead;
      return;
    end
    while (!p.started && error_count < error_limit) env.cycles(1);
    env.cycles(lead);
  endtask

  // A map COMMIT whose walk reads the remapped queue at each offset from -2
  // to +3 cycles of a pop of that queue, and near links and evictions of it.
  // Every round ends with every class occupancy, the total, the counters and
  // the egress against the model.
  //
  // A pop of the queue being read or of the queue after it waits, from the
  // cycle before the walk reads queue 0, so offsets 0 and +1 must not occur
  // and every other one must. The walk starts only when no packet is being
  // written or waits to link and no decision or run is open, and takes no
  // request until it ends, so a link or eviction cannot come at or after the
  // read of queue 0, the first one read, nor while the walk runs up to the
  // cycle after the read of queue 63, the last one. Those sweeps check that
  // none comes there and report the offsets that the design's start and end
  // of the walk leave.
  class utm_map_walk_offsets_test;
    // Walk reads swept across the pops of queue q. The MAC paces the pops, so
    // they follow the wire. A 1,024-byte packet of a paused class is being
    // written when the COMMIT comes, and the walk waits for its link.
    //
    // The egress fields apply when admission's check passes, the cycle before
    // the walk reads queue 0, and in this design the scheduler then makes no
    // pop for four cycles. A pop that falls in that hold is taken at its end
    // and the next one follows it by a whole packet time, so at a single pace
    // the rounds lock onto a few offsets whatever the start. We therefore step
    // the start of the packet cycle by cycle over every phase of four paces,
    // one 64-byte packet every 7 to 10 cycles, and the pop after the hold
    // lands on a different offset at each pace.
    //
    // Each round starts from reset, so a round that goes wrong leaves the
    // others intact.
    static task walk_near_pops(utm_env env, int q, int away);
      localparam int BlockQueue = 32;
      localparam int FastestPace = 7;
      localparam int SlowestPace = 10;
      int home = env.shadow.queue_class[q];
      clear_walk_offsets();
      for (int pace = FastestPace; pace <= SlowestPace; pace++) begin
        longint rate = (longint'(MinLenBytes + env.mac.overhead) << 16) / pace;
        for (int i = 0; i < pace && error_count < error_limit; i++) begin
          utm_packet block;
          env.reset();
          env.mac.set_rate(rate);
          pause_all(env);
          for (int j = 0; j < 32; j++) void'(env.packet(q, MinLenBytes));
          settle(env, 100);
          env.pause.value = ~8'((1 << home) | (1 << away));
          env.cycles(20 + i);
          block = env.packet(BlockQueue, 8 * CellBytes);
          lead_by(env, block, 11);
          move_queue(env, q, away);
          if (walk_read_cycle[q] <= block.t_last)
            fail($sformatf("the walk read queue %0d before %s was written", q, block.describe()));
          resume_all(env);
          env.wait_drained();
          check_delivery(env);
          env.check_registers();
        end
      end
      env.mac.set_rate(0);
    endtask

    // Walk reads swept across the link of a packet of queue q, its first beat
    // placed from eight cycles after the COMMIT is called to seven cycles before.
    // The egress stays paused and only the last round drains it.
    static task walk_near_links(utm_env env, int q, int away, int rounds);
      clear_walk_offsets();
      for (int i = 0; i < rounds && error_count < error_limit; i++) begin
        utm_packet p;
        env.reset();
        if (env.shadow.queue_class[q] > 4) begin
          utm_config cfg = env.shadow.copy();
          cfg.queue_class[q] = 0;
          env.configure(cfg);
        end
        pause_all(env);
        for (int j = 0; j < 4; j++) void'(env.packet(q, MinLenBytes));
        settle(env, 100);
        p = env.packet(q, MinLenBytes);
        lead_by(env, p, i - 8);
        move_queue(env, q, away);
        settle(env, 100);
        env.check_registers(0);
        if (last_operation[WalkNearLink][q] < p.t_last)
          fail($sformatf("the walk monitor saw no link of %s", p.describe()));
        if (i == rounds - 1) begin
          resume_all(env);
          env.wait_drained();
          check_delivery(env);
          env.check_registers();
        end
      end
    endtask

    // Walk reads swept across the eviction of a packet of queue q by a 64-byte
    // video arrival, placed as in the link sweep. Classes home and away have no
    // reserve, so every cell of queue q is evictable, and class 4 reserves most
    // of the buffer, so a short fill leaves no shared space.
    static task walk_near_unlinks(utm_env env, int q, int home, int away, int rounds);
      clear_walk_offsets();
      for (int i = 0; i < rounds && error_count < error_limit; i++) begin
        utm_config cfg;
        utm_packet video;
        env.reset();
        cfg = env.shadow.copy();
        cfg.klass[home].reserve = 0;
        cfg.klass[away].reserve = 0;
        cfg.klass[4].reserve = 0;
        cfg.klass[4].reserve = NumCells - 24 - cfg.reserved_total();
        cfg.queue_class[q] = home;
        env.configure(cfg);
        pause_all(env);
        for (int j = 0; j < 16; j++) void'(env.packet(q, MinLenBytes));
        settle(env, 100);

        // The first 32 video cells come from the video reserve
        do begin
          while (free_now(env) > 0) void'(env.packet(VideoQueue + env.rng.range(0, 7), MinLenBytes));
          settle(env, 50);
        end while (free_now(env) > 0 && error_count < error_limit);
        video = env.packet(VideoQueue + i % 8, MinLenBytes);
        lead_by(env, video, i - 8);
        move_queue(env, q, away);
        settle(env, 100);
        env.check_registers(0);
        if (last_operation[WalkNearUnlink][q] < video.t_first)
          fail($sformatf("the walk monitor saw no eviction from queue %0d by %s", q, video.describe()));
        if (!video.admitted || video.victim_count != 1)
          fail($sformatf("%s does not evict exactly one packet in the model", video.describe()));
        if (i == rounds - 1) begin
          resume_all(env);
          env.wait_drained();
          check_delivery(env);
          env.check_registers();
        end
      end
    endtask

    // Offsets of one sweep against the ones the specification rules out; every
    // other offset of the sweep's range must be reached when required is set
    static function void check_offsets(int kind, string what, int excluded[$], bit required);
      string missing = "";
      note($sformatf("%s: walk reads at offsets%s", what, walk_summary(kind)));
      for (int offset = SweepLow; offset <= SweepHigh; offset++) begin
        bit ruled_out = 0;
        foreach (excluded[i]) if (excluded[i] == offset) ruled_out = 1;
        if (ruled_out && walk_count(kind, offset) > 0)
          fail($sformatf("%s: the walk read the queue at offset %0d, which the specification rules out",
                         what, offset));
        if (!ruled_out && walk_count(kind, offset) == 0) missing = {missing, $sformatf(" %0d", offset)};
      end
      if (missing == "") return;
      if (required) fail($sformatf("%s: offsets%s never reached", what, missing));
      else note($sformatf("%s: offsets%s do not occur, the walk is further away in this design", what, missing));
    endfunction

    static task run(utm_env env);
      env.watchdog = 3_000_000;
      env.apb.idle_max = 0;
      walk_near_pops(env, 9, 3);
      check_offsets(WalkNearPop, "pops of queue 9", '{0, 1}, 1);
      walk_near_pops(env, 0, 2);
      check_offsets(WalkNearPop, "pops of queue 0", '{0, 1}, 1);
      walk_near_links(env, 0, 1, 16);
      check_offsets(WalkNearLink, "links of queue 0", '{-2, -1, 0}, 0);
      walk_near_links(env, 63, 1, 16);
      check_offsets(WalkNearLink, "links of queue 63", '{-1, 0, 1, 2, 3}, 0);
      walk_near_unlinks(env, 0, 0, 1, 16);
      check_offsets(WalkNearUnlink, "evictions from queue 0", '{-2, -1, 0}, 0);
      walk_near_unlinks(env, 63, 0, 1, 16);
      check_offsets(WalkNearUnlink, "evictions from queue 63", '{-1, 0, 1, 2, 3}, 0);
    endtask
  endclass

  // A map COMMIT while a pushout run evicts, with a packet of the remapped
  // queue waiting to link behind the run. The walk must wait for the run and
  // the link, so the run ends and no cell is charged to a class twice.
  class utm_map_commit_in_run_test;
    static task run(utm_env env);
      localparam int Rounds = 8;
      utm_config cfg;
      int reached = 0;
      env.watchdog = 1_500_000;
      env.reset();
      env.apb.idle_max = 0;

      // Class 0 takes all 700 cells of the fill, enough victims for every run
      cfg = env.shadow.copy();
      cfg.klass[0].alpha = AlphaMax;
      env.configure(cfg);
      pause_all(env);
      fill_for_pushout(env, MinLenBytes);
      env.check_registers(0);

      // Each COMMIT lands after the latest cycle at which the model may place
      // the video's decision, 64 cycles after its first beat, so the model
      // decides it under the old map alone, and well before its 72-victim run ends
      for (int i = 0; i < Rounds && error_count < error_limit; i++) begin
        int q = 8 + i;
        utm_packet lower = env.packet(q, 4 * CellBytes);
        utm_packet video = env.packet(VideoQueue + i % 8, MaxLenBytes);
        lead_by(env, video, 62 + 9 * i);
        move_queue(env, q, (i % 2) ? 6 : 0);
        if (commit_in_run && commit_link_queue == q) reached++;
        note($sformatf("COMMIT %0d cycles after the video's first beat: %s, %s", commit_cycle - video.t_first,
                       commit_in_run ? "in its run" : "outside a run",
                       (commit_link_queue == q) ? "link of the remapped queue waiting" : "no link waiting"));
        settle(env, 100);
        env.check_registers(0);
        if (!lower.admitted || !video.admitted || video.victim_count == 0)
          fail($sformatf("the model did not admit %s and %s with a run", lower.describe(), video.describe()));
      end
      if (reached == 0) fail("no COMMIT came while a run evicted and a link of the remapped queue waited");
      resume_all(env);
      env.wait_drained();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

endpackage
