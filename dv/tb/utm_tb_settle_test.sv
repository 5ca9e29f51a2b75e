// Pop of a queue moved by a map COMMIT, swept across the end of the walk that holds a pushout arrival
package utm_settle_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;
  import utm_test_pkg::*;

  // Queue NumQueues-1, the last one the walk reads, holds a one-cell packet
  // and is moved by a map COMMIT between a class below video and another
  // class. Queue 0 of class 0 holds one or more one-cell victims. Class 4
  // reserves all but a few shared cells, which the fill uses up, so the
  // 64-byte video arrival held by the COMMIT needs evictions. The egress is
  // paused but for the two classes of the moved queue, which are let out one
  // cycle later in each round, so the pop of the moved queue crosses the end
  // of the walk cycle by cycle. Every round starts from reset.
  class utm_commit_settle_pop_test;
    localparam int MovedQueue = NumQueues - 1;
    localparam int VictimQueue = 0;
    localparam int Shared = 32;
    localparam int ArrivalDelay = 2;

    // Pops of the moved queue counted against the walk's read of it
    localparam int NearLow = -6;
    localparam int NearHigh = 6;

    utm_env env;
    int home;
    int away;
    int victims;
    string sweep;
    int near[NearHigh-NearLow+1];
    int early_pops;
    int late_pops;
    int unpopped;
    int runs;
    int drops;
    int rounds;

    task fill();
      int free;
      pause_all(env);
      void'(env.packet(MovedQueue, MinLenBytes));
      for (int i = 0; i < victims; i++) void'(env.packet(VictimQueue, MinLenBytes));
      settle(env, 50);
      free = free_now(env);
      if (free > 0) void'(env.packet(VideoQueue + 1, free * CellBytes));
      settle(env, 50);
      if (free_now(env) != 0)
        fail($sformatf("the fill left %0d cells of shared space", free_now(env)));
    endtask

    // COMMIT of the moved queue, the video arrival right behind its write
    // and the release of the egress, then PENDING polled without idle cycles
    task commit_round(utm_config cfg, int offset, output utm_packet arrival, output longint t_write,
                      output longint t_done);
      utm_config next = cfg.copy();
      int status;
      utm_packet held;
      int launched = 0;
      next.queue_class[MovedQueue] = away;
      env.write(RegQueueBase + 4 * MovedQueue, next.queue_word(MovedQueue));
      env.shadow = next.copy();
      env.write(RegCommit, 1);
      t_write = cycle;
      env.model.cov.commit_cg.sample(0);
      env.model.commit_ingress(next, t_write, Never);
      env.model.commit_egress(next, t_write, Never);
      fork
        begin
          env.cycles(ArrivalDelay);
          held = env.packet(VideoQueue, MinLenBytes);
          launched++;
        end
        begin
          env.cycles(offset);
          env.pause.value = ~8'((1 << home) | (1 << away));
          launched++;
        end
      join_none
      for (int i = 0; i < 1000; i++) begin
        env.read(RegStatus, status);
        if ((status & 1) == 0) break;
      end
      if (status & 1) fail("STATUS.PENDING stays set after COMMIT");
      t_done = cycle;
      env.model.commit_done(t_done);
      while (launched < 2) env.cycles(1);
      arrival = held;
    endtask

    // The arrival must link by the model's latest cycle for a decision held
    // by one COMMIT, moved by the answer of its run
    task check_link(utm_packet arrival, longint enqueued, int offset);
      int value;
      longint deadline;
      for (int i = 0; i < 2000 && !arrival.decided && error_count < error_limit; i++) env.cycles(1);
      if (!arrival.decided) begin
        fail($sformatf("offset %0d: the model never decided %s", offset, arrival.describe()));
        return;
      end
      if (!arrival.admitted) begin
        drops++;
        return;
      end
      if (arrival.victim_count > 0) runs++;
      deadline = max2(env.model.link_deadline(arrival), arrival.decide_high + 4) +
          2 * arrival.victim_count + 1;
      while (cycle < deadline) env.cycles(1);
      env.read(RegCounterBase + RegCounterStride * VideoQueue, value);
      if (longint'(unsigned'(value)) != enqueued + 1)
        fail($sformatf(
             "offset %0d: %s is not linked by cycle %0d, %0d after its last beat: ENQ_LO of queue %0d reads %0d, not %0d",
             offset,
             arrival.describe(),
             deadline,
             deadline - arrival.t_last,
             VideoQueue,
             value,
             enqueued + 1
             ));
    endtask

    // Where the pop of the moved queue fell against the walk's read of it
    function void record_pop(int offset, longint t_write, utm_packet arrival);
      longint read = walk_read_cycle[MovedQueue];
      longint pop = last_operation[WalkNearPop][MovedQueue];
      if (read <= t_write)
        fail($sformatf("offset %0d: the walk never moved queue %0d", offset, MovedQueue));
      if (pop <= t_write) begin
        unpopped++;
        return;
      end
      if (pop - read < NearLow) early_pops++;
      else if (pop - read > NearHigh) late_pops++;
      else near[pop-read-NearLow]++;
      if (debug || (pop - read >= -2 && pop - read <= 2))
        note($sformatf(
             "%s, offset %0d: walk read queue %0d at +%0d, pop at +%0d, arrival first beat at +%0d",
             sweep,
             offset,
             MovedQueue,
             read - t_write,
             pop - t_write,
             arrival.t_first - t_write
             ));
    endfunction

    // A pop may not come while the walk reads its queue or the one before,
    // and the sweep must put one in the walk's last cycles and reach both
    // sides of them. Pops right after the walk may be refused by the pop slack
    // of the held arrival, so those cycles are reported only.
    function void check_near();
      string text = "";
      for (int offset = NearLow; offset <= NearHigh; offset++) begin
        int count = near[offset-NearLow];
        text = {text, $sformatf(" %0d:%0d", offset, count)};
        if ((offset == 0 || offset == -1) && count > 0)
          fail($sformatf(
               "%s: queue %0d was popped %0d cycles after the walk read it, which the specification rules out",
               sweep,
               MovedQueue,
               offset
               ));
      end
      note($sformatf(
           "%s: %0d rounds, %0d arrivals with a run, %0d dropped, pops of queue %0d against the walk's read of it (offset:rounds):%s, %0d earlier, %0d later, %0d with no pop",
           sweep,
           rounds,
           runs,
           drops,
           MovedQueue,
           text,
           early_pops,
           late_pops,
           unpopped
           ));
      if (near[-2-NearLow] + near[1-NearLow] == 0)
        fail($sformatf("%s: no pop came in the walk's last cycle or the one after it", sweep));
      if (early_pops == 0 || late_pops + unpopped == 0)
        fail($sformatf("%s: the sweep does not reach both sides of the walk's end", sweep));
      if (runs == 0) fail($sformatf("%s: no arrival started a pushout run", sweep));
    endfunction

    // Counters of the queues in play, every class occupancy and the total,
    // exactly against the model. The other counters stay zero from the reset
    // and are read in full in the last round.
    task check_round(bit drained);
      int queues[$] = '{VictimQueue, VideoQueue, VideoQueue + 1, MovedQueue};
      int value;
      int high;
      env.model.flush(cycle);
      if (drained) env.model.check_drained();
      foreach (queues[i]) begin
        for (int word = 0; word < 3; word++) begin
          int address = RegCounterBase + RegCounterStride * queues[i] + 8 * word;
          env.counter_lock.get();
          env.read(address, value);
          env.read(address + 4, high);
          env.counter_lock.put();
          void'(env.model.prune(
              (word == 0) ? "ENQ" : (word == 1) ? "DROP" : "PUSH", queues[i], {8'(high), 32'(value)}
          ));
        end
      end
      for (int k = 0; k < NumClasses; k++) begin
        env.read(env.class_address(k, RegClassOccupancy), value);
        void'(env.model.prune("OCCUPANCY", k, value & 'hFFF));
        env.settle_mark(ReadClass, k, value);
      end
      env.read(RegTotalOccupancy, value);
      void'(env.model.prune("TOTAL", 0, value & 'hFFF));
      env.settle_mark(ReadTotal, 0, value);
      env.model.flush(cycle);
    endtask

    task round(int offset, bit last);
      utm_config cfg;
      utm_packet arrival;
      longint t_write;
      longint t_done;
      longint enqueued;
      probe_t request;
      env.reset();
      cfg = env.shadow.copy();
      cfg.queue_class[MovedQueue] = home;
      for (int k = 0; k < 3; k++) begin
        cfg.klass[k].reserve = 0;
        cfg.klass[k].alpha   = AlphaMax;
      end
      cfg.klass[5].reserve  = 0;
      cfg.klass[5].headroom = 0;
      cfg.klass[4].reserve  = 0;
      cfg.klass[4].reserve  = NumCells - Shared - cfg.reserved_total();
      env.configure(cfg);
      fill();
      enqueued = env.model.branches[0].enqueued[VideoQueue];

      rounds++;
      commit_round(cfg, offset, arrival, t_write, t_done);
      if (arrival.t_first <= commit_cycle)
        fail(
            $sformatf(
            "offset %0d: %s started before the COMMIT reached admission", offset, arrival.describe()
            ));
      check_link(arrival, enqueued, offset);
      request.kind  = ReadPushout;
      request.index = VictimQueue;
      request.after = cycle;
      env.read_in_traffic(request, 0);
      settle(env, 40);
      check_round(0);
      record_pop(offset, t_write, arrival);

      resume_all(env);
      env.wait_drained(40);
      check_delivery(env);
      if (last) env.check_registers();
      else check_round(1);
    endtask

    // One sweep of the pop over count offsets from the COMMIT
    static task sweep_offsets(utm_env env, string name, int home, int away, int victims, int first,
                              int count, bit last);
      utm_commit_settle_pop_test test = new();
      test.env = env;
      test.sweep = name;
      test.home = home;
      test.away = away;
      test.victims = victims;
      for (int i = 0; i < count && error_count < error_limit; i++)
        test.round(first + i, last && i == count - 1);
      test.check_near();
    endtask

    // The walk reads the last queue 66 cycles after the COMMIT's access ends
    // and the pop comes 5 cycles after the release, so the first sweep starts
    // at the walk's start and ends well after its arrival's run. Its queue
    // moves from control into class 1, and class 0 holds a single victim, so
    // that a cell counted twice leaves the run short. The arrival is dropped
    // where the pop's release comes before its decision. The second sweep
    // moves the queue from class 1 into class 2 beside 16 victims, over the
    // walk's last cycles only.
    static task run(utm_env env);
      env.watchdog = 400_000;
      env.apb.idle_max = 0;
      env.mac.set_rate(0);
      sweep_offsets(env, "into class 1", 6, 1, 1, 4, NumQueues + 16, 0);
      sweep_offsets(env, "class 1 into class 2", 1, 2, 16, 54, 16, 1);
    endtask
  endclass
endpackage
