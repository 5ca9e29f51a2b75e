// Bus-functional models and the environment of the top-level testbench
package utm_env_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;

  // Cycles that pause_rx keeps the pattern of the first cycle after a reset,
  // and by which the beat offered from that cycle must be taken
  localparam int PauseAfterReset = 64;
  localparam int FirstBeatLimit = 16;

  // Switch ingress: AXI4-Stream master with TUSER on the first beat
  class utm_ingress_bfm;
    virtual utm_axis_if #(.UserWidth(InUserWidth)) vif;
    virtual utm_ctrl_if ctrl;
    utm_model model;
    utm_random rng;
    utm_packet waiting[$];
    utm_packet current;
    int beat;
    bit presenting;
    int gap_percent;
    int xoff_delay = -1;
    bit drive_in_reset;
    longint sent;
    longint started;
    longint last_start;

    function new(virtual utm_axis_if #(.UserWidth(InUserWidth)) vif, virtual utm_ctrl_if ctrl,
                 utm_model model, utm_random rng);
      this.vif = vif;
      this.ctrl = ctrl;
      this.model = model;
      this.rng = rng;
    endfunction

    function bit idle();
      return waiting.size() == 0 && current == null;
    endfunction

    // The source reacts to pause_tx after a fixed delay
    function bit blocked(utm_packet p);
      longint t;
      if (xoff_delay < 0 || cycle < xoff_delay) return 0;
      t = cycle - xoff_delay;
      return model.pause_tx_history[p.tuser_class%NumClasses][t%HistoryDepth];
    endfunction

    function utm_packet pick();
      foreach (waiting[i]) begin
        if (!blocked(waiting[i])) begin
          utm_packet p = waiting[i];
          waiting.delete(i);
          return p;
        end
      end
      return null;
    endfunction

    function void drive_beat();
      logic [127:0] data;
      bit last = beat == current.beats - 1;
      for (int i = 0; i < BeatBytes; i++) data[8*i+:8] = current.data[beat*BeatBytes+i];
      vif.tdata <= data;
      vif.tkeep <= last ? current.last_keep : 16'(rng.next());
      vif.tlast <= last;
      if (beat == 0)
        vif.tuser <= {14'(current.length), 3'(current.tuser_class), 6'(current.queue)};
      else vif.tuser <= InUserWidth'(rng.next());
      vif.tvalid <= 1;
      presenting = 1;
    endfunction

    task run();
      vif.tvalid <= 0;
      vif.tlast <= 0;
      vif.tdata <= '0;
      vif.tkeep <= '0;
      vif.tuser <= '0;
      forever begin
        @(posedge vif.clk);

        // Beat accepted at this edge
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1 && ctrl.rst_n === 1'b1 && current != null) begin
          model.ingress_beat(cycle);
          if (beat == 0) begin
            model.ingress_first(current, cycle);
            started++;
            last_start = cycle;
          end
          presenting = 0;
          if (beat == current.beats - 1) begin
            model.ingress_last(current, cycle);
            sent++;
            current = null;
          end else beat++;
        end

        // A reset forgets the packet under way
        if (ctrl.rst_n !== 1'b1 && current != null && current.started) begin
          current.aborted = 1;
          current = null;
          presenting = 0;
        end
        if (presenting) continue;

        if (current == null && (ctrl.rst_n === 1'b1 || drive_in_reset)) begin
          current = pick();
          beat = 0;
          if (current != null && current.gap_before > 0) begin
            vif.tvalid <= 0;
            repeat (current.gap_before) @(posedge vif.clk);
            current.gap_before = 0;
          end
        end
        if (current == null || (ctrl.rst_n !== 1'b1 && !drive_in_reset) ||
            (gap_percent > 0 && rng.chance(gap_percent))) begin
          vif.tvalid <= 0;
          vif.tuser <= InUserWidth'(rng.next());
        end else drive_beat();
      end
    endtask
  endclass

  // MAC: AXI4-Stream slave paced at the port rate, with random TREADY
  class utm_mac_bfm;
    virtual utm_axis_if #(.UserWidth(OutUserWidth)) vif;
    virtual utm_ctrl_if ctrl;
    utm_model model;
    utm_random rng;
    longint rate;
    int ready_percent = 100;
    bit hold;
    int buffer_bytes = 32;
    int overhead = 20;

    // Wire model in bytes with 16 fraction bits
    longint segment_bytes[$];
    bit segment_gap[$];
    longint queued_data;

    // Packet assembly
    utm_packet current;
    bit in_packet;
    bit presented;
    byte unsigned bytes[$];
    logic [15:0] keeps[$];
    logic [127:0] held_data;
    logic [15:0] held_keep;
    logic held_last;
    logic [8:0] held_user;
    bit held;

    // Measurements
    bit measuring;
    longint drained;
    longint measured_cycles;
    longint packets_out;
    longint beats_out;

    function new(virtual utm_axis_if #(.UserWidth(OutUserWidth)) vif, virtual utm_ctrl_if ctrl,
                 utm_model model, utm_random rng);
      this.vif = vif;
      this.ctrl = ctrl;
      this.model = model;
      this.rng = rng;
    endfunction

    // Port rate in the PORT_RATE format; zero leaves the MAC unpaced
    function void set_rate(longint bytes_per_cycle_q16);
      rate = bytes_per_cycle_q16;
    endfunction

    function bit paced();
      return rate > 0 && rate < (longint'(BeatBytes) << 16);
    endfunction

    function void drain();
      longint budget = rate;
      if (!paced()) begin
        segment_bytes.delete();
        segment_gap.delete();
        queued_data = 0;
        return;
      end
      while (budget > 0 && segment_bytes.size() > 0) begin
        longint take = min2(budget, segment_bytes[0]);
        segment_bytes[0] -= take;
        budget -= take;
        if (!segment_gap[0]) queued_data -= take;
        if (measuring) drained += take;
        if (segment_bytes[0] == 0) begin
          void'(segment_bytes.pop_front());
          void'(segment_gap.pop_front());
        end
      end
    endfunction

    function void queue_wire(int count, bit gap);
      if (!paced()) begin
        if (measuring) drained += longint'(count) << 16;
        return;
      end
      segment_bytes.push_back(longint'(count) << 16);
      segment_gap.push_back(gap);
      if (!gap) queued_data += longint'(count) << 16;
    endfunction

    function real utilization();
      if (measured_cycles == 0 || rate == 0) return 0.0;
      return real'(drained) / (real'(rate) * real'(measured_cycles));
    endfunction

    function void restart();
      current = null;
      in_packet = 0;
      presented = 0;
      held = 0;
      bytes.delete();
      keeps.delete();
      segment_bytes.delete();
      segment_gap.delete();
      queued_data = 0;
    endfunction

    task run();
      vif.tready <= 0;
      forever begin
        bit valid;
        bit ready;
        @(posedge vif.clk);
        valid = vif.tvalid === 1'b1;
        ready = vif.tready === 1'b1;
        if (ctrl.rst_n !== 1'b1) begin
          restart();
          vif.tready <= 0;
          if (!hold) vif.tready <= (rng.chance(ready_percent));
          continue;
        end
        if (measuring) measured_cycles++;

        // Handshake rules
        if (held && (!valid || vif.tdata !== held_data || vif.tkeep !== held_keep ||
                     vif.tlast !== held_last || vif.tuser !== held_user))
          fail("m_axis changed or dropped TVALID before its beat was accepted");
        if (in_packet && !valid) fail("m_axis_tvalid fell inside a packet");
        if (valid && $isunknown({vif.tlast, vif.tuser, vif.tkeep}))
          fail("m_axis carries unknown control bits with TVALID high");

        // First beat presented
        if (valid && !in_packet && !presented) begin
          presented = 1;
          current = model.identify(vif.tdata, vif.tuser);
          if (current != null) model.egress_present(current, cycle, int'(vif.tuser[8:6]));
          bytes.delete();
          keeps.delete();
        end

        if (valid && ready) begin
          for (int i = 0; i < BeatBytes; i++) bytes.push_back(vif.tdata[8*i+:8]);
          keeps.push_back(vif.tkeep);
          model.egress_beat(cycle);
          beats_out++;
          queue_wire(vif.tlast ? $countones(vif.tkeep) : BeatBytes, 0);
          held = 0;
          if (vif.tlast) begin
            queue_wire(overhead, 1);
            packets_out++;
            if (current != null) begin
              model.egress_last(current, cycle);
              model.egress_compare(current, bytes, keeps, int'(vif.tuser[5:0]));
            end
            current = null;
            presented = 0;
            in_packet = 0;
          end else in_packet = 1;
        end else if (valid) begin
          if (!held)
            model.cov.backpressure_cg.sample(!in_packet ? HeldFirstBeat : vif.tlast ? HeldLastBeat :
                                             HeldInsideBeat);
          held = 1;
          held_data = vif.tdata;
          held_keep = vif.tkeep;
          held_last = vif.tlast;
          held_user = vif.tuser;
        end

        drain();
        if (hold) vif.tready <= 0;
        else if (paced() && queued_data + (longint'(BeatBytes) << 16) > (longint'(buffer_bytes) << 16))
          vif.tready <= 0;
        else vif.tready <= rng.chance(ready_percent);
      end
    endtask
  endclass

  // Link partner pause towards the scheduler
  class utm_pause_bfm;
    virtual utm_ctrl_if ctrl;
    utm_model model;
    utm_random rng;
    logic [7:0] value = 0;
    logic [7:0] random_classes = 0;
    int toggle_percent = 2;
    bit held;

    function new(virtual utm_ctrl_if ctrl, utm_model model, utm_random rng);
      this.ctrl = ctrl;
      this.model = model;
      this.rng = rng;
    endfunction

    task run();
      ctrl.pause_rx <= 0;
      forever begin
        logic [7:0] next;
        @(posedge ctrl.clk);
        model.record_pause(cycle, ctrl.pause_rx, ctrl.pause_tx);
        next = value;
        for (int k = 0; k < NumClasses; k++) begin
          if (random_classes[k]) begin
            next[k] = ctrl.pause_rx[k];
            if (rng.chance(toggle_percent)) next[k] = !next[k];
          end
        end
        if (!held) ctrl.pause_rx <= next;
      end
    endtask
  endclass

  // APB4 host with random idle cycles
  class utm_apb_bfm;
    virtual utm_apb_if vif;
    virtual utm_ctrl_if ctrl;
    utm_random rng;

    // Named through std:: because Verilator does not find the built-in class
    // by its bare name once the testbench declares a covergroup
    std::semaphore lock;
    int idle_max = 3;
    longint last_access;
    longint access_phase;
    longint access_end;

    function new(virtual utm_apb_if vif, virtual utm_ctrl_if ctrl, utm_random rng);
      this.vif = vif;
      this.ctrl = ctrl;
      this.rng = rng;
      lock = new(1);
    endfunction

    function void init();
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= 0;
      vif.pwdata <= 0;
      vif.pstrb <= 0;
      vif.pprot <= 0;
    endfunction

    task transfer(bit write, int address, int data, bit [3:0] strobe, output int read_data,
                  output bit error, input bit idle = 1);
      lock.get();
      access(write, address, data, strobe, read_data, error, idle);
      lock.put();
    endtask

    // One transfer by a caller that holds the lock. The setup phase is driven
    // right after the edge that the task starts on, so a caller can place it
    // in a chosen cycle.
    task access(bit write, int address, int data, bit [3:0] strobe, output int read_data,
                output bit error, input bit idle = 1);
      int waited = 0;
      if (idle) repeat (rng.range(0, idle_max)) @(posedge vif.clk);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= 12'(address);
      vif.pwdata <= write ? data : int'(rng.next());
      vif.pstrb <= write ? strobe : 4'b0;
      vif.pprot <= 3'(rng.next());
      @(posedge vif.clk);
      vif.penable <= 1;
      access_phase = cycle + 1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.pready !== 1'b1 && waited < 64);
      if (vif.pready !== 1'b1) fail($sformatf("APB access to %h never ends", address));
      else if (waited > 3)
        fail($sformatf("APB access to %h takes %0d cycles after its setup phase", address, waited));
      read_data = vif.prdata;
      error = vif.pslverr === 1'b1;
      if (!write && !error && $isunknown(vif.prdata))
        fail($sformatf("APB read of %h returns unknown bits", address));
      last_access = cycle;
      access_end = cycle;
      vif.psel <= 0;
      vif.penable <= 0;
    endtask
  endclass

  // Everything a test needs to drive the block and check it
  class utm_env;
    virtual utm_ctrl_if ctrl;
    utm_model model;
    utm_random rng;
    utm_ingress_bfm ingress;
    utm_mac_bfm mac;
    utm_pause_bfm pause;
    utm_apb_bfm apb;
    utm_config shadow;
    string name;
    longint watchdog;
    longint reset_cycle;
    bit stop_sources;
    bit saw_xoff[NumClasses];
    bit first_cycle_ok;
    int first_cycle_resets;
    bit probing = 1;
    bit sweeping;
    utm_random read_rng;
    std::semaphore counter_lock;

    function new(string name, longint unsigned seed, virtual utm_axis_if #(.UserWidth(InUserWidth)) in_vif,
                 virtual utm_axis_if #(.UserWidth(OutUserWidth)) out_vif, virtual utm_apb_if apb_vif,
                 virtual utm_ctrl_if ctrl);
      utm_random streams[4];
      this.name = name;
      this.ctrl = ctrl;
      rng = new(seed);
      model = new();
      foreach (streams[i]) streams[i] = new(rng.next());
      ingress = new(in_vif, ctrl, model, streams[0]);
      mac = new(out_vif, ctrl, model, streams[1]);
      pause = new(ctrl, model, streams[2]);
      apb = new(apb_vif, ctrl, streams[3]);
      shadow = new();
      counter_lock = new(1);
      read_rng = new(seed + 1);
      watchdog = 2_000_000;
    endfunction

    task start();
      apb.init();
      fork
        ingress.run();
        mac.run();
        pause.run();
        follow();
        probe();
      join_none
    endtask

    // The model follows the ports every cycle
    task follow();
      logic [7:0] last_pause_tx = 0;
      int unsigned last_refused = 0;
      int unsigned last_meets = 0;
      forever begin
        @(posedge ctrl.clk);
        if (refused_pops != last_refused) model.cov.queue_race_cg.sample(RaceRefusedPop);
        if (pop_eviction_meets != last_meets) model.cov.queue_race_cg.sample(RacePopEviction);
        last_refused = refused_pops;
        last_meets = pop_eviction_meets;
        for (int k = 0; k < NumClasses; k++) if (ctrl.pause_tx[k] === 1'b1) saw_xoff[k] = 1;
        if (ctrl.rst_n === 1'b1) begin
          for (int k = 0; k < NumClasses; k++) begin
            if (ctrl.pause_tx[k] === 1'b1 && last_pause_tx[k] !== 1'b1) model.cov.pause_tx_cg.sample(1);
            if (ctrl.pause_tx[k] === 1'b0 && last_pause_tx[k] === 1'b1) model.cov.pause_tx_cg.sample(0);
          end
        end
        last_pause_tx = ctrl.pause_tx;
        if (ctrl.rst_n === 1'b1) model.advance();
      end
    endtask

    // Counter reads that the model asks for to settle open outcomes
    task probe();
      forever begin
        probe_t request;
        @(posedge ctrl.clk);
        if (!probing || model.probe_requests.size() == 0 || ctrl.rst_n !== 1'b1) continue;
        request = model.probe_requests[0];
        foreach (model.probe_requests[i])
          if (model.probe_requests[i].after < request.after) request = model.probe_requests[i];
        while (cycle < request.after) @(posedge ctrl.clk);
        foreach (model.probe_requests[i]) begin
          if (model.probe_requests[i].kind == request.kind && model.probe_requests[i].index == request.index) begin
            request = model.probe_requests[i];
            model.probe_requests.delete(i);
            break;
          end
        end
        while (cycle < request.after) @(posedge ctrl.clk);
        read_in_traffic(request, 0);
      end
    endtask

    function int read_address(read_kind_e kind, int index);
      case (kind)
        ReadEnqueue: return RegCounterBase + RegCounterStride * index;
        ReadDrop: return RegCounterBase + RegCounterStride * index + 'h08;
        ReadPushout: return RegCounterBase + RegCounterStride * index + 'h10;
        ReadClass: return class_address(index, RegClassOccupancy);
        default: return RegTotalOccupancy;
      endcase
    endfunction

    // One read handed to the model, which settles it once the events around
    // it are known. A counter is read low word first, which latches its high
    // bits. A read that a reset overtakes is dropped with the state it read.
    task read_in_traffic(probe_t request, bit idle = 1);
      int low_word;
      int high_word = 0;
      bit error;
      bit high_error = 0;
      counter_lock.get();
      apb.transfer(0, read_address(request.kind, request.index), 0, 4'h0, low_word, error, idle);
      request.t = apb.access_phase;
      request.t_end = apb.access_end;
      if (request.kind == ReadEnqueue || request.kind == ReadDrop || request.kind == ReadPushout)
        apb.transfer(0, read_address(request.kind, request.index) + 4, 0, 4'h0, high_word, high_error, 0);
      counter_lock.put();
      if (error || high_error) begin
        fail($sformatf("read of %h in traffic ends with PSLVERR", read_address(request.kind, request.index)));
        return;
      end
      if (reset_cycle >= request.t) return;
      request.since = model.marks_from;
      request.since_end = model.marks_from_end;
      if (request.kind == ReadClass || request.kind == ReadTotal) begin
        request.value = low_word & 'hFFF;
        request.mark = (low_word >> 16) & 'hFFF;
      end else request.value = {8'(high_word), 32'(low_word)};
      model.probe_results.push_back(request);
    endtask

    // Every counter, occupancy and mark once a round, in a random order and
    // at random points, while traffic runs
    task sweep_registers(longint until_cycle, int gap = 2000);
      probe_t all[$];
      for (int q = 0; q < NumQueues; q++) begin
        probe_t request;
        request.index = q;
        request.kind = ReadEnqueue;
        all.push_back(request);
        request.kind = ReadDrop;
        all.push_back(request);
        request.kind = ReadPushout;
        all.push_back(request);
      end
      for (int k = 0; k <= NumClasses; k++) begin
        probe_t request;
        request.kind = (k == NumClasses) ? ReadTotal : ReadClass;
        request.index = (k == NumClasses) ? 0 : k;
        all.push_back(request);
      end
      sweeping = 1;
      while (sweeping && cycle < until_cycle && error_count < error_limit) begin
        all.shuffle();
        foreach (all[i]) begin
          if (read_rng.chance(5)) cycles(read_rng.range(1, 300));
          while (ctrl.rst_n !== 1'b1) @(posedge ctrl.clk);
          if (!sweeping || cycle >= until_cycle || error_count >= error_limit) break;
          read_in_traffic(all[i]);
        end
        if (sweeping) cycles(read_rng.range(gap / 2, gap));
      end
      sweeping = 0;
    endtask

    // Ends a sweep at its next read and waits until it has stopped
    task stop_sweep();
      sweeping = 0;
      counter_lock.get();
      counter_lock.put();
    endtask

    // HWM_CLEAR, with the cycles in which the marks restart
    task clear_marks();
      write(RegHwmClear, 1);
      model.marks_from = apb.access_phase;
      model.marks_from_end = apb.access_end;
      model.hit("marks_cleared_in_traffic");
    endtask

    task cycles(int count);
      repeat (count) @(posedge ctrl.clk);
    endtask

    // Reset of the whole block, ending right after a rising edge. With
    // first_cycle set, every port is used in the first cycle after it. A reset
    // of one edge lifts rst_n at the falling edge after it instead, because
    // the checkers' disable iff reads rst_n as it stands, and a release in the
    // time step of that edge would have them judge the reset cycle itself.
    task reset(int length = 8, bit first_cycle = 0);
      logic [7:0] pattern = 8'(read_rng.range(1, 255));
      int gaps = ingress.gap_percent;
      apb.lock.get();
      model.cov.reset_cg.sample(ingress.current != null && ingress.current.started, mac.in_packet);
      if (first_cycle) begin
        ingress.drive_in_reset = 1;
        ingress.gap_percent = 0;
        if (ingress.idle()) void'(packet(read_rng.range(0, NumQueues - 1), read_rng.range(MinLenBytes, 1518)));
        pause.held = 1;
        ctrl.pause_rx <= ~pattern;
      end
      ctrl.rst_n <= 0;
      @(posedge ctrl.clk);
      model.design_reset(cycle);
      mac.restart();
      shadow = new();
      repeat (length - 1) @(posedge ctrl.clk);
      if (length == 1) @(negedge ctrl.clk);
      ctrl.rst_n <= 1;
      reset_cycle = cycle;
      model.epoch_start = cycle;
      first_cycle_ok = 1;
      if (first_cycle) begin
        ctrl.pause_rx <= pattern;
        fork
          first_cycle_egress();
          begin
            repeat (PauseAfterReset) @(posedge ctrl.clk);
            pause.held = 0;
          end
        join_none
        fork
          first_cycle_apb(pattern);
          first_cycle_ingress();
        join
        ingress.gap_percent = gaps;
        first_cycle_resets++;
      end else repeat (2) @(posedge ctrl.clk);
      apb.lock.put();
    endtask

    // The APB access of the first cycle after a reset: a read of ID, a read
    // of PAUSE while pause_rx holds the pattern driven from that cycle, or a
    // write of IRQ_ENABLE that reads back
    task first_cycle_apb(logic [7:0] pattern);
      int data;
      bit error;
      case (first_cycle_resets % 3)
        0: begin
          apb.access(0, RegId, 0, 4'h0, data, error, 0);
          if (error || data != IdValue) begin
            fail($sformatf("ID read in the first cycle after reset returns %h, PSLVERR %0d", data, error));
            first_cycle_ok = 0;
          end
        end
        1: begin
          apb.access(0, RegPause, 0, 4'h0, data, error, 0);
          if (error || data[15:0] != {pattern, 8'h00}) begin
            fail($sformatf({"PAUSE read in the first cycle after reset returns %h, PSLVERR %0d, ",
                            "with pause_rx %h from that cycle"}, data, error, pattern));
            first_cycle_ok = 0;
          end
        end
        default: begin
          apb.access(1, RegIrqEnable, 5, 4'hF, data, error, 0);
          if (!error) apb.access(0, RegIrqEnable, 0, 4'h0, data, error, 0);
          if (error || data != 5) begin
            fail($sformatf("IRQ_ENABLE written in the first cycle after reset reads back %h, PSLVERR %0d",
                           data, error));
            first_cycle_ok = 0;
          end
          apb.access(1, RegIrqEnable, shadow.irq_enable, 4'hF, data, error, 0);
        end
      endcase
    endtask

    // The beat held through the reset is offered from the first cycle after
    // it. TREADY may be low in that cycle, but nothing else can hold the
    // ingress of an empty block, so the beat must be taken within a few cycles.
    task first_cycle_ingress();
      int waited = 0;
      do begin
        @(posedge ctrl.clk);
        waited++;
      end while (!(ingress.vif.tvalid === 1'b1 && ingress.vif.tready === 1'b1) && waited < FirstBeatLimit);
      if (waited == 1) model.hit("ingress_beat_in_first_cycle");
      else model.hit($sformatf("ingress_beat_in_cycle_%0d", waited));
      if (!(ingress.vif.tvalid === 1'b1 && ingress.vif.tready === 1'b1)) begin
        fail($sformatf("the first beat after reset is not taken in %0d cycles", FirstBeatLimit));
        first_cycle_ok = 0;
      end
    endtask

    // The egress offers nothing until a packet that arrived after the reset
    // can have been chosen, which is after its last beat
    task first_cycle_egress();
      longint sent = ingress.sent;
      longint epoch = model.epoch;
      repeat (100_000) begin
        @(posedge ctrl.clk);
        if (model.epoch != epoch || ingress.sent != sent) break;
        if (mac.vif.tvalid !== 1'b0) begin
          fail($sformatf("m_axis_tvalid is %b %0d cycles after reset, before any packet could be chosen",
                         mac.vif.tvalid, cycle - reset_cycle));
          first_cycle_ok = 0;
          break;
        end
      end
    endtask

    // Wait until the ingress holds only packets that the source may not start
    task wait_blocked(int quiet = 300);
      longint last_out = cycle;
      longint seen_packets = mac.packets_out;
      while (ingress.current != null || !all_blocked()) @(posedge ctrl.clk);
      forever begin
        @(posedge ctrl.clk);
        if (mac.packets_out != seen_packets || mac.in_packet || mac.presented) begin
          seen_packets = mac.packets_out;
          last_out = cycle;
        end
        if (cycle - last_out >= quiet) break;
      end
    endtask

    function bit all_blocked();
      foreach (ingress.waiting[i]) if (!ingress.blocked(ingress.waiting[i])) return 0;
      return 1;
    endfunction

    // Traffic
    function utm_packet packet(int queue, int length, length_error_e error = LenOk,
                               int tuser_class = -1);
      utm_packet p;
      if (tuser_class < 0) tuser_class = shadow.queue_class[queue];
      p = model.create(queue, tuser_class, length, error, rng);
      ingress.waiting.push_back(p);
      return p;
    endfunction

    function int random_length(int low = MinLenBytes, int high = MaxLenBytes);
      int pick = rng.range(0, 9);
      if (pick < 2) return low;
      if (pick < 3) return high;
      return rng.range(low, high);
    endfunction

    task wait_sent(longint limit = 1_000_000);
      longint start = cycle;
      while (!ingress.idle()) begin
        @(posedge ctrl.clk);
        if (cycle - start > limit) begin
          fail($sformatf("ingress still has %0d packets after %0d cycles", ingress.waiting.size(), limit));
          return;
        end
      end
    endtask

    // Wait until every admitted packet has left and the egress stays idle
    task wait_drained(int quiet = 200, longint limit = 2_000_000);
      longint start = cycle;
      longint last_out;
      longint seen_packets;
      wait_sent(limit);
      last_out = cycle;
      seen_packets = mac.packets_out;
      forever begin
        @(posedge ctrl.clk);
        if (mac.packets_out != seen_packets || mac.in_packet || mac.presented) begin
          seen_packets = mac.packets_out;
          last_out = cycle;
        end
        if (cycle - last_out >= quiet) break;
        if (cycle - start > limit) begin
          fail("egress did not drain");
          break;
        end
      end
      model.flush(cycle);
    endtask

    // Registers
    task write(int address, int data, bit expect_error = 0, bit [3:0] strobe = 4'hF);
      int read_data;
      bit error;
      apb.transfer(1, address, data, strobe, read_data, error);
      if (error != expect_error)
        fail($sformatf("APB write of %h to %h ends with PSLVERR %0d", data, address, error));
    endtask

    task read(int address, output int data, input bit expect_error = 0);
      bit error;
      apb.transfer(0, address, 0, 4'h0, data, error);
      if (error != expect_error)
        fail($sformatf("APB read of %h ends with PSLVERR %0d", address, error));
    endtask

    function int class_address(int k, int offset);
      return RegClassBase + RegClassStride * k + offset;
    endfunction

    // Shadow writes of every changed field, then COMMIT until PENDING clears
    task configure(utm_config next, bit expect_refusal = 0);
      int status;
      int version;
      bit sure;
      longint t_write;
      for (int k = 0; k < NumClasses; k++) begin
        if (next.mode_word(k) != shadow.mode_word(k))
          write(class_address(k, RegClassMode), next.mode_word(k));
        if (next.klass[k].reserve != shadow.klass[k].reserve)
          write(class_address(k, RegClassReserve), next.klass[k].reserve);
        if (next.klass[k].headroom != shadow.klass[k].headroom)
          write(class_address(k, RegClassHeadroom), next.klass[k].headroom);
        if (next.xoff_word(k) != shadow.xoff_word(k))
          write(class_address(k, RegClassXoff), next.xoff_word(k));
        if (next.klass[k].quantum != shadow.klass[k].quantum)
          write(class_address(k, RegClassQuantum), next.klass[k].quantum);
        if (next.klass[k].rate != shadow.klass[k].rate)
          write(class_address(k, RegClassRate), next.klass[k].rate);
        if (next.klass[k].burst != shadow.klass[k].burst)
          write(class_address(k, RegClassBurst), next.klass[k].burst);
      end
      for (int q = 0; q < NumQueues; q++)
        if (next.queue_word(q) != shadow.queue_word(q)) write(RegQueueBase + 4 * q, next.queue_word(q));
      if (next.port_ctrl_word() != shadow.port_ctrl_word()) write(RegPortCtrl, next.port_ctrl_word());
      if (next.port_rate != shadow.port_rate) write(RegPortRate, next.port_rate);
      if (next.port_burst != shadow.port_burst) write(RegPortBurst, next.port_burst);
      if (next.irq_enable != shadow.irq_enable) write(RegIrqEnable, next.irq_enable);
      shadow = next.copy();

      // The model opens the commit window at the write and closes it when
      // PENDING clears. A COMMIT that admission's buffer check may refuse is
      // followed by a read of ERROR, which tells the model the verdict when
      // COMMIT_REFUSED was clear before it.
      write(RegCommit, 1);
      t_write = cycle;
      if (next.fits() && next.queue_class != model.ingress_config().queue_class)
        model.cov.map_walk_cg.sample(moves_linked_cells(next), !ingress.idle() || mac.in_packet,
                                     ctrl.pause_tx != 0);
      if (next.fits()) begin
        model.commit_ingress(next, t_write, Never);
        version = model.commit_version;
        sure = version < 0 || model.version_sure[version];
        if (version < 0) model.cov.commit_cg.sample(CommitApplied);
        model.commit_egress(next, t_write, Never, sure ? -1 : version);
      end else begin
        if (!expect_refusal) fail("the test wrote a COMMIT that the block must refuse");
        model.cov.commit_cg.sample(CommitRefused);
        model.commit_refused();
      end
      for (int i = 0; i < 10000; i++) begin
        read(RegStatus, status);
        if ((status & 1) == 0) break;
      end
      if (status & 1) fail("STATUS.PENDING stays set after COMMIT");
      if (next.fits()) begin
        model.commit_done(cycle);
        if (!sure && model.verdict_readable(version)) begin
          int value;
          read(RegError, value);
          model.observe_verdict(version, value[ErrorCommitRefused]);
        end
      end else shadow = next.copy();
    endtask

    function bit moves_linked_cells(utm_config next);
      utm_config active = model.ingress_config();
      for (int q = 0; q < NumQueues; q++)
        if (next.queue_class[q] != active.queue_class[q] && model.branches[0].queue_list[q].size() > 0)
          return 1;
      return 0;
    endfunction

    // Counters, occupancies and error bits against the model
    task check_registers(bit drained = 1);
      int value;
      int high;
      longint count;
      int expect_error;
      model.flush(cycle);
      if (drained) model.check_drained();
      read(RegId, value);
      if (value != IdValue) fail($sformatf("ID reads %h", value));
      for (int q = 0; q < NumQueues; q++) begin
        counter_lock.get();
        read(RegCounterBase + RegCounterStride * q + 'h00, value);
        read(RegCounterBase + RegCounterStride * q + 'h04, high);
        counter_lock.put();
        count = {8'(high), 32'(value)};
        void'(model.prune("ENQ", q, count));
        counter_lock.get();
        read(RegCounterBase + RegCounterStride * q + 'h08, value);
        read(RegCounterBase + RegCounterStride * q + 'h0C, high);
        counter_lock.put();
        count = {8'(high), 32'(value)};
        void'(model.prune("DROP", q, count));
        counter_lock.get();
        read(RegCounterBase + RegCounterStride * q + 'h10, value);
        read(RegCounterBase + RegCounterStride * q + 'h14, high);
        counter_lock.put();
        count = {8'(high), 32'(value)};
        void'(model.prune("PUSH", q, count));
      end
      for (int k = 0; k < NumClasses; k++) begin
        read(class_address(k, RegClassOccupancy), value);
        void'(model.prune("OCCUPANCY", k, value & 'hFFF));
        settle_mark(ReadClass, k, value);
      end
      read(RegTotalOccupancy, value);
      void'(model.prune("TOTAL", 0, value & 'hFFF));
      settle_mark(ReadTotal, 0, value);
      read(RegLengthErrors, value);
      void'(model.prune("LENGTH_ERRORS", 0, longint'(unsigned'(value))));
      read(RegClassMismatch, value);
      void'(model.prune("CLASS_MISMATCH", 0, longint'(unsigned'(value))));
      read(RegError, value);
      model.prune_errors(value);
      expect_error = value;
      if (ctrl.irq !== ((expect_error & shadow.irq_enable & 7) != 0))
        fail($sformatf("irq is %b with ERROR %h and IRQ_ENABLE %h", ctrl.irq, expect_error,
                       shadow.irq_enable));
      check_pause_quiet();
      model.flush(cycle);
    endtask

    // A mark read at a quiet point goes through the same window as in traffic
    function void settle_mark(read_kind_e kind, int index, int value);
      probe_t result;
      result.kind = kind;
      result.index = index;
      result.t = apb.access_phase;
      result.t_end = apb.access_end;
      result.since = model.marks_from;
      result.since_end = model.marks_from_end;
      result.value = value & 'hFFF;
      result.mark = (value >> 16) & 'hFFF;
      model.probe_results.push_back(result);
    endfunction

    // XOFF state against the occupancy while nothing moves
    function void check_pause_quiet();
      utm_state st = model.branches[0];
      utm_config cfg = model.ingress_config();
      for (int k = 0; k < NumClasses; k++) begin
        bit state = ctrl.pause_tx[k];
        if (!cfg.klass[k].lossless) begin
          if (state) fail($sformatf("pause_tx[%0d] is high for a class that is not lossless", k));
        end else if (st.occupancy[k] >= cfg.klass[k].xoff && !state) begin
          fail($sformatf("pause_tx[%0d] is low with occupancy %0d at XOFF %0d", k, st.occupancy[k],
                         cfg.klass[k].xoff));
        end else if (st.occupancy[k] <= cfg.klass[k].xon && st.occupancy[k] < cfg.klass[k].xoff && state) begin
          fail($sformatf("pause_tx[%0d] is high with occupancy %0d at XON %0d", k, st.occupancy[k],
                         cfg.klass[k].xon));
        end
      end
    endfunction

    function void report();
      if (model.probe_results.size() > 0)
        fail($sformatf("%0d reads in traffic were never settled", model.probe_results.size()));
      note(model.summary());
      note($sformatf("queue monitor: %0d pops refused, %0d pops and evictions of one queue in a cycle, %0d lost",
                     refused_pops, queue_meets, pop_eviction_meets));
      foreach (model.covers[name]) note($sformatf("cover %s: %0d", name, model.covers[name]));
    endfunction

    function void require_cover(string point, int at_least = 1);
      if (model.covered(point) < at_least)
        fail($sformatf("cover point %s reached %0d times, the test needs %0d", point,
                       model.covered(point), at_least));
    endfunction
  endclass

endpackage
