// Unit testbench of admission and pushout, with behavioural queues, writer and dequeue around them
module tb;
  import utm_pkg::*;
  import admit_model_pkg::*;

  localparam int AudioClass = NumClasses - 1;
  localparam int VideoClass = (NumClasses > 2) ? 5 : 1;
  localparam int Watchdog = 5000;
  localparam int ErrorLimit = 20;
  localparam int StormArrivals = (NumCells > 64) ? 64 : NumCells - 2;

  // Cycles before a verdict strobe in which admission may have read the
  // counters for its check of a COMMIT
  localparam int CheckWindow = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  utm_adm_if adm ();
  utm_qstate_if qstate ();
  utm_credit_if release_credit ();
  utm_credit_if discard_credit ();
  utm_po_if po ();
  utm_cfg_if cfg ();
  utm_class_if cls ();
  utm_stat_if stat ();
  utm_unlink_if unlink ();
  utm_splice_if splice ();
  logic [PauseWidth-1:0] pause_tx;

  utm_admit u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm           (adm.admit),
      .qstate        (qstate.user),
      .release_credit(release_credit.admit),
      .discard_credit(discard_credit.admit),
      .po            (po.admit),
      .cfg           (cfg.admit),
      .cls           (cls.admit),
      .stat          (stat.admit),
      .pause_tx      (pause_tx)
  );

  utm_pushout u_pushout (
      .clk   (clk),
      .rst_n (rst_n),
      .po    (po.pushout),
      .unlink(unlink.pushout),
      .splice(splice.source),
      .qstate(qstate.user),
      .cls   (cls.user)
  );

  class packet;
    int id;
    int queue;
    int user_class;
    int klass;
    int cells;
    int length;
    int cell_ids[$];
    int due;
    bit discard;
    bit allocated;
  endclass

  admit_model model;
  int cycle;
  int errors;

  // Traffic knobs
  int arrivals_left;
  int gap_max;
  int pct_pop;
  int pct_unlink_ready;
  int pct_splice_ready;
  int release_max;
  int write_max;
  int pct_discard;
  int pct_mismatch;
  int class_weight[NumClasses];
  int length_mode;
  int fixed_length;
  int fixed_queue;

  // Directed timing
  int force_request_cycle;
  int force_pop_cycle;
  int force_pop_queue;
  bit force_pop_pending;
  int force_pop_granted;

  // A pop placed around the walk step on its queue
  bit walk_race_armed;
  int walk_race_queue;
  int walk_race_offset;
  int walk_race_read;
  int write_fixed;

  // Ingress
  typedef enum int {
    InIdle,
    InRequest,
    InWait
  } ingress_e;
  ingress_e in_state;
  int in_gap;
  packet in_packet;
  int next_id;
  int last_accept;
  int last_response;
  int accept_gaps;
  int accept_gap_sum;
  int latency_sum;
  int latency_max;
  bit measure;

  // Buffer, writer, queues, reader
  int free_cells[$];
  packet write_list[$];
  packet link_fifo[$];
  packet queues[NumQueues][$];
  // Cells of each queue, kept as packets are linked and leave, so that no
  // cycle walks every packet
  int queue_cells[NumQueues];
  packet reading[$];
  packet evicted[$];

  // Queue manager: the pop or unlink granted in the cycle before, in its stage
  typedef enum int {
    StageNone,
    StagePop,
    StageUnlink
  } stage_e;
  stage_e stage_op;
  int stage_queue;
  int stage_victim;
  bit walk_guard_last;

  // What we drive in the current cycle
  bit cur_link_done;
  packet cur_link_packet;
  bit cur_pop_done;
  packet cur_pop_packet;
  bit cur_unlink_done;
  bit cur_unlink_accepted;
  packet cur_victim;
  bit cur_release;
  packet cur_release_packet;
  bit cur_discard;
  bit credit_last;
  packet cur_discard_packet;
  bit cur_unlink_ready;
  bit cur_splice_ready;

  // Commit in progress, with the verdict of admission's check
  bit commit_open;
  bit commit_taken;
  bit commit_refused;
  bit last_commit_refused;
  bit commit_applied;
  pool_t commit_pool[NumClasses];
  int commit_map[NumQueues];
  pool_t previous_pool[NumClasses];
  int walk_last;
  bit apply_due;
  int seen_class[NumQueues];

  // Last cycle's class figures, for the pause rule
  int last_occupancy[NumClasses];
  logic [PauseWidth-1:0] last_pause;

  // Event counts
  int count_slack_refused;
  int count_link_held;
  int count_credit_in_run;
  int count_walk_pop;
  int count_walk_held;
  int count_walk_moves;
  int count_pause_rise;
  int count_pause_fall;
  int count_unlink_refused;
  int count_unconfirmed;
  int count_quiet_checks;
  int count_negative_free;
  int count_commit_taken;
  int count_commit_refused;
  // Limited pop the queue manager model accepted last cycle
  int spent_last = 0;
  int spent_before = 0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Past the error limit the counters are beyond repair and later phases could
  // wait for ever, so we stop.
  always @(posedge clk) begin
    if (model != null && errors + model.errors >= ErrorLimit) begin
      report();
      $display("TEST FAILED admit unit test with %0d errors, the limit, at cycle %0d",
               errors + model.errors, cycle);
      $fatal(1, "admit unit test stopped at the error limit");
    end
  end

  function automatic int random_range(int low, int high);
    return (high <= low) ? low : low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(0, 99)) < percent;
  endfunction

  function automatic int cells_of_length(int length);
    return (length + CellBytes - 1) / CellBytes;
  endfunction

  function automatic int free_of_dut();
    int f = NumCells;
    for (int k = 0; k < NumClasses; k++) begin
      f -= model.max2(int'(cls.occupancy[k]), model.claimed_reserve(k));
    end
    return f;
  endfunction

  // Pools and map at reset, from the register table
  function automatic void reset_config(output pool_t p[NumClasses], output int m[NumQueues]);
    for (int k = 0; k < NumClasses; k++) begin
      p[k] = '{
          lossless: 0,
          pushout: 0,
          alpha: AlphaUnity,
          reserve: 32,
          headroom: 0,
          xoff: 0,
          xon: 0
      };
    end
    p[AudioClass].lossless = 1;
    if (NumClasses > 2) begin
      p[AudioClass].reserve = 512;
      p[AudioClass].headroom = 320;
      p[AudioClass].xoff = 512;
      p[AudioClass].xon = 448;
      p[VideoClass].pushout = 1;
    end else begin
      p[AudioClass].reserve = 4;
      p[AudioClass].headroom = 4;
      p[AudioClass].xoff = 4;
      p[AudioClass].xon = 3;
      p[0].reserve = 1;
    end
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      m[q] = q / (NumQueues / NumClasses);
    end
  endfunction

  // The reset map, and every class lossy with no reserve and the largest alpha
  function automatic void open_config(output pool_t p[NumClasses], output int m[NumQueues]);
    reset_config(p, m);
    for (int k = 0; k < NumClasses; k++) begin
      p[k] = '{
          lossless: 0,
          pushout: 0,
          alpha: AlphaMax,
          reserve: 0,
          headroom: 0,
          xoff: 0,
          xon: 0
      };
    end
  endfunction

  // A legal configuration: reserves and lossless headrooms never sum past the buffer
  function automatic void random_config(output pool_t p[NumClasses], output int m[NumQueues],
                                        input bit full_budget, input bit new_map);
    int weight[NumClasses];
    int weight_sum;
    int budget;
    weight_sum = 0;
    for (int k = 0; k < NumClasses; k++) begin
      p[k].lossless = chance(k == AudioClass ? 60 : 10);
      p[k].pushout = chance(k >= NumClasses / 2 ? 60 : 25);
      p[k].alpha = random_range(0, 15);
      weight[k] = random_range(0, 8);
      weight_sum += weight[k];
    end
    budget = full_budget ? NumCells : random_range(0, NumCells);
    for (int k = 0; k < NumClasses; k++) begin
      int share = weight_sum == 0 ? 0 : budget * weight[k] / weight_sum;
      if (p[k].lossless) begin
        p[k].reserve = random_range(0, share);
        p[k].headroom = share - p[k].reserve;
        p[k].xoff = random_range(0, share + 2);
        p[k].xon = chance(20) ? random_range(p[k].xoff, share + 2) : random_range(0, p[k].xoff);
      end else begin
        p[k].reserve = share;
        p[k].headroom = random_range(0, 3);
        p[k].xoff = random_range(0, 8);
        p[k].xon = random_range(0, 8);
      end
    end
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      m[q] = new_map ? random_range(0, NumClasses - 1) : model.map[q];
    end
  endfunction

  function automatic void default_traffic();
    gap_max = 3;
    pct_pop = 30;
    pct_unlink_ready = 70;
    pct_splice_ready = 70;
    release_max = 20;
    write_max = 10;
    write_fixed = -1;
    pct_discard = 5;
    pct_mismatch = 10;
    length_mode = 0;
    fixed_queue = -1;
    for (int k = 0; k < NumClasses; k++) class_weight[k] = 1;
  endfunction

  function automatic int pick_class();
    int sum = 0;
    int r;
    for (int k = 0; k < NumClasses; k++) sum += class_weight[k];
    r = random_range(0, sum - 1);
    for (int k = 0; k < NumClasses; k++) begin
      if (r < class_weight[k]) return k;
      r -= class_weight[k];
    end
    return 0;
  endfunction

  function automatic packet new_packet();
    packet p = new();
    int k = pick_class();
    int choices[$];
    p.id = next_id++;
    if (fixed_queue >= 0) begin
      p.queue = fixed_queue;
    end else begin
      /* verilator unroll_disable */
      for (int q = 0; q < NumQueues; q++) begin
        if (model.map[q] == k) choices.push_back(q);
      end
      p.queue = choices.size() > 0 ? choices[random_range(0, choices.size()-1)] :
          random_range(0, NumQueues - 1);
    end
    p.user_class = chance(pct_mismatch) ? random_range(0, NumClasses - 1) : model.map[p.queue];
    case (length_mode)
      1: p.length = fixed_length;
      default: begin
        int r = random_range(0, 99);
        p.length = r < 40 ?
            MinLenBytes : (r < 80 ? random_range(MinLenBytes, MaxLenBytes) : MaxLenBytes);
      end
    endcase
    p.cells = cells_of_length(p.length);
    p.discard = chance(pct_discard);
    p.allocated = 0;
    return p;
  endfunction

  // Everything that happens at one clock edge: first we record what the cycle
  // that ends did, then we choose what the testbench drives in the next one.
  task automatic step();
    bit accept;
    bit next_link_done;
    packet next_link_packet;
    bit next_pop_done;
    packet next_pop_packet;
    bit next_unlink_done;
    bit next_unlink_accepted;
    packet next_victim;
    bit next_release;
    packet next_release_packet;
    bit next_discard;
    packet next_discard_packet;
    bit slot_used;
    int busy_queue;
    bit busy_unlink;
    bit walk_busy;

    accept = adm.req_valid && adm.req_ready;

    // Walk steps took effect at the last edge
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (int'(cls.queue_class[q]) != seen_class[q]) begin
        if (!commit_open) fail($sformatf("queue %0d changed class with no commit", q));
        if (q <= walk_last) fail($sformatf("walk visited queue %0d out of order", q));
        if (int'(cls.queue_class[q]) != commit_map[q]) begin
          fail($sformatf(
               "queue %0d moved to class %0d, not %0d", q, cls.queue_class[q], commit_map[q]));
        end
        walk_last = q;
        count_walk_moves++;
        model.walk_switch(q, int'(cls.queue_class[q]));
        seen_class[q] = int'(cls.queue_class[q]);
      end
    end
    if (commit_open && cur_pop_done) count_walk_pop++;

    // The last walk step moves its queue at the edge that ends the apply strobe
    if (apply_due) begin
      /* verilator unroll_disable */
      for (int q = 0; q < NumQueues; q++) begin
        if (model.map[q] != commit_map[q]) fail($sformatf("walk missed queue %0d", q));
      end
      previous_pool = model.pool;
      model.pool = commit_pool;
      commit_applied = 1;
      apply_due = 0;
    end

    // Queue operations completed in this cycle
    if (cur_link_done) model.link(cur_link_packet.queue, cur_link_packet.id, cur_link_packet.cells);
    if (cur_pop_done) begin
      model.pop(cur_pop_packet.queue, cur_pop_packet.id, cur_pop_packet.cells);
    end
    if (cur_unlink_done && cur_unlink_accepted) begin
      model.victim(cycle, cur_victim.queue, cur_victim.id, cur_victim.cells);
    end

    // Credits
    if (cur_release) begin
      if (model.busy && model.run_victims > 0) count_credit_in_run++;
      model.add_credit(cycle, cur_release_packet.klass, cur_release_packet.cells);
    end
    if (cur_discard) begin
      if (model.busy && model.run_victims > 0) count_credit_in_run++;
      model.discard(cycle, cur_discard_packet.klass, cur_discard_packet.cells);
    end

    // Answer and request
    if (adm.resp_valid) begin
      if (in_state != InWait) fail("answer with no request outstanding");
      model.response(cycle, adm.resp_admit, int'(adm.resp_class), stat.adm_drop,
                     int'(stat.adm_drop_queue), stat.lossless_drop, stat.mismatch);
      if (measure) begin
        int latency = cycle - last_accept;
        latency_sum += latency;
        if (latency > latency_max) latency_max = latency;
      end
      last_response = cycle;
    end else if (stat.adm_drop || stat.lossless_drop || stat.mismatch) begin
      fail("statistics strobe without an answer");
    end
    if (accept) begin
      if (model.free_space(model.occupancy) < 0) count_negative_free++;
      model.accept(cycle, int'(adm.req_queue), int'(adm.req_class), int'(adm.req_cells));
      if (measure && last_accept >= 0) begin
        accept_gaps++;
        accept_gap_sum += cycle - last_accept;
      end
      last_accept = cycle;
    end

    check_verdict();
    if (cfg.ing_applied) begin
      if (!commit_open) fail("commit applied with none pending");
      if (!commit_taken) fail("walk ended for a commit whose check never passed");
      apply_due = 1;
    end
    model.end_cycle(cycle);

    if (model.busy && cycle - model.accept_cycle > Watchdog) begin
      $fatal(1, "watchdog: no answer %0d cycles after the request taken in cycle %0d", Watchdog,
             model.accept_cycle);
    end

    check_pause();
    check_counters(accept);

    // Ingress for the next cycle
    if (in_state == InRequest && accept) in_state = InWait;
    if (in_state == InWait && adm.resp_valid) begin
      if (adm.resp_admit) begin
        in_packet.klass = int'(adm.resp_class);
        write_list.push_back(in_packet);
      end
      in_state = InIdle;
      in_gap   = random_range(0, gap_max);
    end
    if (in_state == InIdle) begin
      if (force_request_cycle >= 0) begin
        if (cycle + 1 == force_request_cycle) begin
          in_packet = new_packet();
          in_state = InRequest;
          force_request_cycle = -1;
        end
      end else if (in_gap > 0) begin
        in_gap--;
      end else if (arrivals_left > 0) begin
        arrivals_left--;
        in_packet = new_packet();
        in_state  = InRequest;
      end
    end

    // Writer: one packet at a time takes its cells, is written, then links or is discarded
    next_discard = 0;
    if (write_list.size() > 0) begin
      packet w = write_list[0];
      if (!w.allocated && free_cells.size() >= w.cells) begin
        for (int i = 0; i < w.cells; i++) w.cell_ids.push_back(free_cells.pop_front());
        w.allocated = 1;
        w.due = cycle + (write_fixed >= 0 ? write_fixed : random_range(0, write_max));
      end
      if (w.allocated && cycle >= w.due) begin
        void'(write_list.pop_front());
        if (w.discard) begin
          next_discard = 1;
          next_discard_packet = w;
          foreach (w.cell_ids[i]) free_cells.push_back(w.cell_ids[i]);
        end else begin
          link_fifo.push_back(w);
        end
      end
    end

    // A directed pop placed around the walk step on its queue. The guard rises in
    // the cycle before the walk reads queue 0, so queue q is read q + 1 cycles later.
    if (walk_race_armed && cls.walk_guard && !walk_guard_last) begin
      walk_race_read = cycle + 1 + walk_race_queue;
      force_pop_cycle = walk_race_read - walk_race_offset;
      force_pop_queue = walk_race_queue;
      force_pop_pending = 1;
      walk_race_armed = 0;
    end

    // Queue manager. The pop or unlink granted in the cycle before takes effect
    // in its stage, the cycle that ends now, and a link in its own grant cycle.
    // Each is strobed in the next cycle.
    next_link_done = 0;
    next_pop_done = 0;
    next_unlink_done = 0;
    next_unlink_accepted = 0;
    busy_queue = -1;
    busy_unlink = 0;
    spent_before = spent_last;
    spent_last = 0;
    if (stage_op == StagePop) begin
      int q = stage_queue;
      busy_queue = q;
      if (queues[q].size() > 0) begin
        bit limited;
        limited = cls.slack_active && cls.queue_class[q] < cls.slack_class;
        if (limited && queues[q][0].cells > int'(cls.slack_cells) - spent_before) begin
          count_slack_refused++;
        end else begin
          if (limited) spent_last = queues[q][0].cells;
          next_pop_done   = 1;
          next_pop_packet = queues[q].pop_front();
          queue_cells[q] -= next_pop_packet.cells;
          // Charged to the class its queue has in the stage cycle, as the queue manager does
          next_pop_packet.klass = int'(cls.queue_class[q]);
          next_pop_packet.due   = cycle + 1 + random_range(1, release_max);
          reading.push_back(next_pop_packet);
        end
      end
    end else if (stage_op == StageUnlink && !unlink.confirm) begin
      // A speculative unlink whose run did not start has no effect and holds nothing
      next_unlink_done = 1;
      count_unconfirmed++;
    end else if (stage_op == StageUnlink) begin
      int q = stage_queue;
      busy_queue = q;
      busy_unlink = 1;
      next_unlink_done = 1;
      if (queues[q].size() > 0 && queues[q][$].cell_ids[0] == stage_victim) begin
        next_unlink_accepted = 1;
        next_victim = queues[q].pop_back();
        queue_cells[q] -= next_victim.cells;
        evicted.push_back(next_victim);
      end else begin
        count_unlink_refused++;
      end
    end
    stage_op  = StageNone;

    // Grant of this cycle: an unlink first, else a link or a pop. A pop waits
    // while the walk guard covers its queue, and nothing else may meet the walk.
    walk_busy = cls.walk_guard || walk_guard_last;
    slot_used = 0;
    if (unlink.valid && cur_unlink_ready) begin
      if (busy_unlink && int'(unlink.queue) == busy_queue) begin
        fail("unlink granted on a queue whose unlink is in its stage");
      end
      if (walk_busy) fail("unlink granted during the map walk");
      slot_used = 1;
      stage_op = StageUnlink;
      stage_queue = int'(unlink.queue);
      stage_victim = int'(unlink.victim);
    end
    if (!slot_used) begin
      bit can_link = 0;
      bit can_pop = 0;
      int pop_queue = -1;
      bit forced = 0;
      if (link_fifo.size() > 0 && link_fifo[0].queue != busy_queue) begin
        if (cls.link_hold[cls.queue_class[link_fifo[0].queue]]) count_link_held++;
        else can_link = 1;
      end
      if (force_pop_pending && cycle >= force_pop_cycle) begin
        pop_queue = force_pop_queue;
        forced = 1;
      end else if (pct_pop > 0 && chance(pct_pop)) begin
        int choices[$];
        for (int q = 0; q < NumQueues; q++) begin
          if (queues[q].size() > 0) choices.push_back(q);
        end
        if (choices.size() > 0) pop_queue = choices[random_range(0, choices.size()-1)];
      end
      if (pop_queue >= 0 && queues[pop_queue].size() > 0 && pop_queue != busy_queue) begin
        if (cls.walk_guard && (pop_queue == int'(cls.walk_queue) ||
                               pop_queue == (int'(cls.walk_queue) + 1) % NumQueues)) begin
          count_walk_held++;
        end else begin
          can_pop = 1;
        end
      end
      if (can_link && (!can_pop || (!forced && chance(50)))) begin
        if (walk_busy) fail("link granted during the map walk");
        next_link_done   = 1;
        next_link_packet = link_fifo.pop_front();
        queues[next_link_packet.queue].push_back(next_link_packet);
        queue_cells[next_link_packet.queue] += next_link_packet.cells;
      end else if (can_pop) begin
        stage_op = StagePop;
        stage_queue = pop_queue;
        if (forced) begin
          force_pop_pending = 0;
          force_pop_granted = cycle;
        end
      end
    end
    walk_guard_last = cls.walk_guard;

    // Dequeue: releases, one a cycle
    next_release = 0;
    foreach (reading[i]) begin
      if (reading[i].due <= cycle + 1) begin
        next_release = 1;
        next_release_packet = reading[i];
        reading.delete(i);
        foreach (next_release_packet.cell_ids[j])
        free_cells.push_back(next_release_packet.cell_ids[j]);
        break;
      end
    end

    // Free list: splices of victims
    if (splice.valid && cur_splice_ready) begin
      int found = -1;
      foreach (evicted[i]) begin
        if (evicted[i].cell_ids[0] == int'(splice.first)) found = i;
      end
      if (found < 0) begin
        fail($sformatf("splice of cell %0d, which starts no evicted packet", splice.first));
      end else begin
        packet v = evicted[found];
        if (v.cell_ids[$] != int'(splice.last)) fail("splice ends on the wrong cell");
        foreach (v.cell_ids[j]) free_cells.push_back(v.cell_ids[j]);
        evicted.delete(found);
      end
    end

    // Drive the next cycle
    cur_link_done = next_link_done;
    cur_link_packet = next_link_packet;
    cur_pop_done = next_pop_done;
    cur_pop_packet = next_pop_packet;
    cur_unlink_done = next_unlink_done;
    cur_unlink_accepted = next_unlink_accepted;
    cur_victim = next_victim;
    credit_last = cur_release || cur_discard;
    cur_release = next_release;
    cur_release_packet = next_release_packet;
    cur_discard = next_discard;
    cur_discard_packet = next_discard_packet;
    cur_unlink_ready = chance(pct_unlink_ready);
    cur_splice_ready = chance(pct_splice_ready);
  endtask

  task automatic drive();
    adm.req_valid <= in_state == InRequest;
    if (in_state == InRequest) begin
      adm.req_queue  <= queue_t'(in_packet.queue);
      adm.req_class  <= class_t'(in_packet.user_class);
      adm.req_length <= len_t'(in_packet.length);
      adm.req_cells  <= pkt_cells_t'(in_packet.cells);
    end

    qstate.link_done <= cur_link_done;
    qstate.pop_done <= cur_pop_done;
    qstate.unlink_done <= cur_unlink_done && cur_unlink_accepted;
    if (cur_link_done) begin
      qstate.link_queue <= queue_t'(cur_link_packet.queue);
      qstate.link_cells <= pkt_cells_t'(cur_link_packet.cells);
    end
    if (cur_pop_done) begin
      qstate.pop_queue <= queue_t'(cur_pop_packet.queue);
      qstate.pop_cells <= pkt_cells_t'(cur_pop_packet.cells);
    end
    unlink.done <= cur_unlink_done;
    unlink.accepted <= cur_unlink_accepted;
    if (cur_unlink_done && cur_unlink_accepted) begin
      qstate.unlink_queue  <= queue_t'(cur_victim.queue);
      qstate.unlink_cells  <= pkt_cells_t'(cur_victim.cells);
      unlink.victim_first  <= cell_t'(cur_victim.cell_ids[0]);
      unlink.victim_last   <= cell_t'(cur_victim.cell_ids[$]);
      unlink.victim_length <= len_t'(cur_victim.length);
    end
    unlink.ready <= cur_unlink_ready;
    splice.ready <= cur_splice_ready;

    release_credit.valid <= cur_release;
    if (cur_release) begin
      release_credit.klass <= class_t'(cur_release_packet.klass);
      release_credit.cells <= pkt_cells_t'(cur_release_packet.cells);
    end
    discard_credit.valid <= cur_discard;
    if (cur_discard) begin
      discard_credit.klass <= class_t'(cur_discard_packet.klass);
      discard_credit.cells <= pkt_cells_t'(cur_discard_packet.cells);
    end

    for (int q = 0; q < NumQueues; q++) begin
      qstate.nonempty[q]   <= queues[q].size() > 0;
      qstate.cell_count[q] <= count_t'(queue_cells[q]);
      qstate.pkt_count[q]  <= count_t'(queues[q].size());
      if (queues[q].size() > 0) begin
        qstate.head[q] <= cell_t'(queues[q][0].cell_ids[0]);
        qstate.head_length[q] <= len_t'(queues[q][0].length);
        qstate.tail[q] <= cell_t'(queues[q][$].cell_ids[0]);
        qstate.tail_length[q] <= len_t'(queues[q][$].length);
      end
    end
  endtask

  // Cells that the check of the open commit needs, over the cycles in which
  // admission may have read its counters, with the credits of those cycles
  // counted and not. Pops and credits only lower the need.
  function automatic void commit_need_range(output int least, output int most);
    int settled[NumClasses];
    int stale  [NumClasses];
    model.settled_occupancies(settled);
    stale = model.occupancy;
    foreach (model.pending[i]) begin
      if (model.pending[i].cycle <= cycle - CheckWindow - 2) begin
        stale[model.pending[i].klass] -= model.pending[i].cells;
      end
    end
    least = model.commit_need(settled, model.linked, commit_pool, commit_map);
    most  = model.commit_need(stale, model.linked, commit_pool, commit_map);
    for (int x = cycle - CheckWindow; x < cycle; x++) begin
      int lq[NumQueues];
      int low;
      int high;
      if (x < 0 || model.history_cycle[x%HistoryDepth] != x) continue;
      lq   = model.history[x%HistoryDepth];
      low  = model.commit_need(settled, lq, commit_pool, commit_map);
      high = model.commit_need(stale, lq, commit_pool, commit_map);
      if (low < least) least = low;
      if (high > most) most = high;
    end
  endfunction

  // Verdict strobes of admission's check against the model
  function automatic void check_verdict();
    int least;
    int most;
    if (!u_admit.rebase && !cfg.ing_refused) return;
    if (u_admit.rebase && cfg.ing_refused) fail("commit taken and refused in one cycle");
    if (!commit_open || commit_taken || commit_refused) begin
      fail("verdict strobe with no commit waiting for its check");
      return;
    end
    if (model.busy || model.writing != 0) begin
      fail($sformatf(
           "commit checked with a decision open or %0d packets being written", model.writing));
    end
    commit_need_range(least, most);
    if (cfg.ing_refused) begin
      count_commit_refused++;
      commit_refused = 1;
      if (most <= int'(NumCells))
        fail($sformatf("commit refused with a need of %0d cells at most", most));
    end else begin
      count_commit_taken++;
      commit_taken = 1;
      if (least > int'(NumCells))
        fail($sformatf("commit taken with a need of %0d cells at least", least));
    end
  endfunction

  // Pause follows the occupancy of the cycle before, raise winning over release
  function automatic void check_pause();
    for (int k = 0; k < PauseWidth; k++) begin
      bit expect_new;
      bit expect_old;
      pool_t other;
      if (k >= NumClasses) begin
        if (pause_tx[k]) fail($sformatf("pause bit %0d of no class is high", k));
        continue;
      end
      expect_new = model.pool[k].lossless && (last_occupancy[k] >= model.pool[k].xoff ||
                                              (last_pause[k] && last_occupancy[k] > model.pool[k].xon));
      other = commit_applied ? previous_pool[k] : commit_pool[k];
      expect_old = other.lossless && (last_occupancy[k] >= other.xoff ||
                                      (last_pause[k] && last_occupancy[k] > other.xon));
      if (pause_tx[k] != expect_new && !(commit_open && pause_tx[k] == expect_old)) begin
        fail($sformatf(
             "pause of class %0d is %0d with O %0d, XOFF %0d, XON %0d",
             k,
             pause_tx[k],
             last_occupancy[k],
             model.pool[k].xoff,
             model.pool[k].xon
             ));
      end
      if (pause_tx[k] && !last_pause[k]) count_pause_rise++;
      if (!pause_tx[k] && last_pause[k]) count_pause_fall++;
    end
    last_pause = pause_tx;
    for (int k = 0; k < NumClasses; k++) last_occupancy[k] = int'(cls.occupancy[k]);
  endfunction

  // Between decisions, with no credit strobed in this cycle or the one before, O and I
  // equal the model's
  function automatic void check_counters(bit accept);
    int lq[NumQueues];
    int settled[NumClasses];
    int total;
    if (model.busy || accept || cur_release || cur_discard || credit_last || adm.resp_valid) return;
    if (model.history_cycle[(cycle-1)%HistoryDepth] != cycle - 1) return;
    lq = model.history[(cycle-1)%HistoryDepth];
    model.settled_occupancies(settled);
    total = 0;
    for (int k = 0; k < NumClasses; k++) begin
      int o = settled[k];
      int i = o - model.class_linked(lq, k);
      total += o;
      if (int'(cls.occupancy[k]) != o || int'(cls.in_flight[k]) != i) begin
        fail($sformatf(
             "class %0d holds O %0d I %0d, model %0d %0d",
             k,
             cls.occupancy[k],
             cls.in_flight[k],
             o,
             i
             ));
      end
    end
    if (int'(cls.total) != total) fail($sformatf("T is %0d, model %0d", cls.total, total));
    count_quiet_checks++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) step();
    drive();
    cycle++;
  end

  // Phase control, on the falling edge so that it never races the step above

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic commit(pool_t p[NumClasses], int m[NumQueues]);
    @(negedge clk);
    for (int k = 0; k < NumClasses; k++) begin
      cfg.shadow_pool[k].lossless = p[k].lossless;
      cfg.shadow_pool[k].pushout = p[k].pushout;
      cfg.shadow_pool[k].alpha = AlphaWidth'(p[k].alpha);
      cfg.shadow_pool[k].reserve = count_t'(p[k].reserve);
      cfg.shadow_pool[k].headroom = count_t'(p[k].headroom);
      cfg.shadow_pool[k].xoff = count_t'(p[k].xoff);
      cfg.shadow_pool[k].xon = count_t'(p[k].xon);
    end
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) cfg.shadow_map[q] = class_t'(m[q]);
    commit_pool = p;
    commit_map = m;
    walk_last = -1;
    commit_applied = 0;
    commit_taken = 0;
    commit_refused = 0;
    commit_open = 1;
    cfg.ing_pending = 1'b1;
    while (!commit_applied && !commit_refused) @(negedge clk);
    cfg.ing_pending = 1'b0;
    commit_open = 0;
    last_commit_refused = commit_refused;
  endtask

  task automatic wait_arrivals();
    while (arrivals_left > 0 || in_state != InIdle || force_request_cycle >= 0) @(negedge clk);
  endtask

  // Empty every queue and wait for every credit, then every counter must be zero
  task automatic drain(string phase);
    int saved_pop = pct_pop;
    wait_arrivals();
    pct_pop = 100;
    while (write_list.size() > 0 || link_fifo.size() > 0 || reading.size() > 0 ||
           evicted.size() > 0 || cur_release || cur_discard || model.busy) begin
      @(negedge clk);
    end
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      while (queues[q].size() > 0 || reading.size() > 0) @(negedge clk);
    end
    wait_cycles(4);
    for (int k = 0; k < NumClasses; k++) begin
      if (cls.occupancy[k] != 0 || cls.in_flight[k] != 0 || model.settled_occupancy(k) != 0) begin
        fail($sformatf(
             "%s: class %0d ends with O %0d I %0d, model O %0d",
             phase,
             k,
             cls.occupancy[k],
             cls.in_flight[k],
             model.settled_occupancy(
                 k
             )
             ));
      end
    end
    if (cls.total != 0) fail($sformatf("%s: T ends at %0d", phase, cls.total));
    if (free_cells.size() != NumCells) begin
      fail($sformatf("%s: %0d cells back in the free list", phase, free_cells.size()));
    end
    pct_pop = saved_pop;
    $display("%s: done at cycle %0d, %0d errors so far", phase, cycle, errors + model.errors);
  endtask

  task automatic run_arrivals(int n);
    arrivals_left = n;
    wait_arrivals();
  endtask

  // Random traffic over random legal configurations, with commits under traffic
  task automatic phase_random(int segments, int arrivals);
    pool_t p[NumClasses];
    int m[NumQueues];
    for (int i = 0; i < segments; i++) begin
      default_traffic();
      random_config(p, m, chance(50), chance(50));
      for (int k = 0; k < NumClasses; k++)
      class_weight[k] = random_range(0, 8) + (p[k].pushout ? 4 : 0);
      gap_max = random_range(0, 4);
      pct_pop = random_range(5, 100);
      pct_unlink_ready = random_range(20, 100);
      pct_splice_ready = random_range(20, 100);
      release_max = random_range(1, 40);
      write_max = random_range(0, 12);
      pct_discard = random_range(0, 20);
      arrivals_left = arrivals;
      wait_cycles(random_range(10, 200));
      commit(p, m);
      wait_arrivals();
      if (i % 4 == 3) drain($sformatf("random segment %0d", i));
    end
    drain("random traffic");
  endtask

  // Fill one queue up to a class occupancy, and leave pops off for what follows
  task automatic fill_class(int queue, int length, int cells_wanted);
    pct_pop = 0;
    length_mode = 1;
    fixed_length = length;
    fixed_queue = queue;
    pct_mismatch = 0;
    pct_discard = 0;
    gap_max = 0;
    while (model.settled_occupancy(
        model.map[queue]
    ) + cells_of_length(
        length
    ) <= cells_wanted) begin
      run_arrivals(1);
    end
    while (write_list.size() > 0 || link_fifo.size() > 0) @(negedge clk);
  endtask

  // Pools with no reserve, the queues of class 0 filled with 64-byte packets up
  // to the whole buffer in pushout mode, so that no threshold stops them, then
  // pushout moved to the video class
  task automatic fill_for_video();
    pool_t p[NumClasses];
    int m[NumQueues];
    open_config(p, m);
    p[0].pushout = 1;
    default_traffic();
    pct_unlink_ready = 100;
    pct_splice_ready = 100;
    release_max = 4;
    pct_pop = 0;
    commit(p, m);
    /* verilator unroll_disable */
    for (int q = 0; q < NumQueues; q++) begin
      if (m[q] == 0) fill_class(q, MinLenBytes, NumCells * (q + 1) / (NumQueues / NumClasses));
    end
    fill_class(0, MinLenBytes, NumCells);
    p[0].pushout = 0;
    p[VideoClass].pushout = 1;
    commit(p, m);
  endtask

  // Video storm: 64-byte arrivals back to back, each evicting one 64-byte packet
  task automatic phase_storm();
    fill_for_video();

    length_mode = 1;
    fixed_length = MinLenBytes;
    fixed_queue = VideoClass * (NumQueues / NumClasses);
    gap_max = 0;
    pct_pop = 0;
    accept_gaps = 0;
    accept_gap_sum = 0;
    latency_sum = 0;
    latency_max = 0;
    last_accept = -1;
    measure = 1;
    begin
      int victims_before = model.victims_total;
      run_arrivals(StormArrivals);
      while (model.busy) @(negedge clk);
      measure = 0;
      if (model.victims_total - victims_before != StormArrivals) begin
        fail($sformatf(
             "storm evicted %0d packets for %0d arrivals",
             model.victims_total - victims_before,
             StormArrivals
             ));
      end
    end
    $display(
        "storm: cycles per 64-byte pushout arrival %0d.%02d, answer latency mean %0d.%02d max %0d",
        accept_gap_sum / accept_gaps, (accept_gap_sum * 100 / accept_gaps) % 100,
        latency_sum / StormArrivals, (latency_sum * 100 / StormArrivals) % 100, latency_max);
    if (accept_gap_sum > 4 * accept_gaps) begin
      fail("64-byte pushout arrivals take more than four cycles each");
    end
    default_traffic();
    drain("storm");
  endtask

  // Pushout runs of several victims: with qmgr always ready and no pops, each
  // victim after the first follows the one before it by two cycles
  int run_credit_last;
  int run_credit_gap_max;
  int run_credits;
  bit run_watch;

  always @(posedge clk) begin
    if (rst_n && run_watch && po.credit_valid) begin
      if (run_credits > 0 && cycle - run_credit_last > run_credit_gap_max)
        run_credit_gap_max = cycle - run_credit_last;
      run_credit_last = cycle;
      run_credits++;
    end
    if (rst_n && run_watch && po.done) run_credits = 0;
  end

  task automatic phase_victim_runs();
    int victims_wanted[2] = '{2, 4};
    fill_for_video();

    foreach (victims_wanted[i]) begin
      int victims_before;
      int latency;
      length_mode = 1;
      fixed_length = victims_wanted[i] * CellBytes;
      fixed_queue = VideoClass * (NumQueues / NumClasses);
      gap_max = 0;
      pct_pop = 0;
      run_credit_gap_max = 0;
      run_credits = 0;
      run_watch = 1;
      victims_before = model.victims_total;
      run_arrivals(1);
      latency   = last_response - last_accept;
      run_watch = 0;
      if (model.victims_total - victims_before != victims_wanted[i]) begin
        fail($sformatf(
             "run for %0d cells evicted %0d packets",
             victims_wanted[i],
             model.victims_total - victims_before
             ));
      end
      if (run_credit_gap_max > 2) begin
        fail($sformatf(
             "run of %0d victims has %0d cycles between victims",
             victims_wanted[i],
             run_credit_gap_max
             ));
      end
      $display(
          "pushout run of %0d victims: answered %0d cycles after the request, %0d cycles between victims",
          victims_wanted[i], latency, run_credit_gap_max);
    end
    default_traffic();
    drain("victim runs");
  endtask

  // The second victim of a class is judged by the class excess after the first:
  // class 0 holds 3 cells over its reserve in 2-cell packets, so a 4-cell
  // shortfall takes 2 cells from one packet of class 0, 1 from the next and 1
  // from class 1
  task automatic phase_second_victim();
    pool_t p[NumClasses];
    int m[NumQueues];
    int per_class = NumQueues / NumClasses;
    int victims_before;
    if (NumClasses <= 2) return;
    open_config(p, m);
    p[0].reserve = 9;
    p[0].pushout = 1;
    p[1].pushout = 1;
    default_traffic();
    pct_unlink_ready = 100;
    pct_splice_ready = 100;
    pct_pop = 0;
    commit(p, m);
    fill_class(0, 2 * CellBytes, 12);
    fill_class(per_class, MinLenBytes, NumCells - 12);
    p[0].pushout = 0;
    p[1].pushout = 0;
    p[VideoClass].pushout = 1;
    commit(p, m);

    length_mode = 1;
    fixed_length = 4 * CellBytes;
    fixed_queue = VideoClass * per_class;
    gap_max = 0;
    victims_before = model.victims_total;
    run_arrivals(1);
    while (model.busy) @(negedge clk);
    if (model.victims_total - victims_before != 3) begin
      fail($sformatf(
           "a 4-cell shortfall over 3 cells of class 0 took %0d victims, not 3",
           model.victims_total - victims_before
           ));
    end
    default_traffic();
    drain("second victim of a class");
  endtask

  // F below zero: the arrival that cannot fit is dropped and nothing is evicted
  task automatic phase_negative_free();
    pool_t p[NumClasses];
    int m[NumQueues];
    int low_cells;
    int video_cells;
    int raise;
    reset_config(p, m);
    for (int k = 0; k < NumClasses; k++) begin
      if (!p[k].lossless) p[k].reserve = 0;
    end
    if (NumClasses > 2) begin
      low_cells = 350;
      video_cells = 866;
      raise = 300;
    end else begin
      p[AudioClass].lossless = 0;
      p[AudioClass].headroom = 0;
      low_cells = 6;
      video_cells = 6;
      raise = 0;
    end
    p[VideoClass].pushout = 1;
    default_traffic();
    pct_pop = 0;
    commit(p, m);
    fill_class(0, CellBytes, low_cells);
    fill_class(VideoClass * (NumQueues / NumClasses), CellBytes, video_cells);

    // Reserve over what is in use, so F goes negative. A lossy reserve, since
    // a raise of the audio pool over cells in use would be refused.
    if (NumClasses > 2) begin
      p[NumClasses-2].reserve += raise;
    end else begin
      p[0].reserve = 4;
      p[1].reserve = 12;
    end
    commit(p, m);
    if (last_commit_refused) fail("negative F: the commit was refused");
    $display("negative F: F is %0d before the arrivals", free_of_dut());
    if (free_of_dut() >= 0) fail("set-up did not make F negative");
    length_mode = 1;
    pct_pop = 0;
    fixed_queue = VideoClass * (NumQueues / NumClasses);
    fixed_length = MaxLenBytes;
    begin
      int victims_before = model.victims_total;
      run_arrivals(3);
      if (NumClasses > 2 && model.victims_total != victims_before) begin
        fail("an arrival that could not fit evicted");
      end
    end
    fixed_length = MinLenBytes;
    run_arrivals(3);
    fixed_queue = 0;
    run_arrivals(3);
    fixed_queue = AudioClass * (NumQueues / NumClasses);
    run_arrivals(3);
    default_traffic();
    length_mode = 0;
    run_arrivals(60);
    drain("negative F");
  endtask

  // A lone lower-class packet popped at every cycle around a pushout decision
  task automatic phase_pop_sweep();
    pool_t p[NumClasses];
    int m[NumQueues];
    int low_length;
    low_length = 2 * CellBytes;
    open_config(p, m);
    p[VideoClass].pushout = 1;
    for (int offset = -3; offset <= 4; offset++) begin
      for (int wanted = 1; wanted <= 2; wanted++) begin
        default_traffic();
        pct_unlink_ready = 100;
        pct_pop = 0;
        commit(p, m);
        fill_class(0, low_length, 2);
        fill_class(VideoClass * (NumQueues / NumClasses), CellBytes, NumCells - 2);
        pct_pop = 0;
        length_mode = 1;
        fixed_length = wanted * CellBytes;
        fixed_queue = VideoClass * (NumQueues / NumClasses);
        @(negedge clk);
        force_request_cycle = cycle + 3;
        // Granted a cycle before its check against the slack
        force_pop_cycle = force_request_cycle + offset - 1;
        force_pop_queue = 0;
        force_pop_pending = 1;
        wait_arrivals();
        wait_cycles(8);
        force_pop_pending = 0;
        default_traffic();
        drain($sformatf("pop at %0d cycles from a decision wanting %0d cells", offset, wanted));
      end
    end
  endtask

  // One packet in each lower-class queue, taken by pops while the unlink waits for qmgr
  task automatic phase_refused(int rounds);
    pool_t p[NumClasses];
    int m[NumQueues];
    int per_class = NumQueues / NumClasses;
    open_config(p, m);
    p[VideoClass].pushout = 1;
    for (int round = 0; round < rounds; round++) begin
      default_traffic();
      pct_pop = 0;
      commit(p, m);
      for (int q = 0; q < per_class; q++) fill_class(q, CellBytes, q + 1);
      fill_class(VideoClass * per_class, CellBytes, NumCells - per_class);
      length_mode = 1;
      fixed_length = MinLenBytes;
      fixed_queue = VideoClass * per_class;
      pct_pop = 100;
      pct_unlink_ready = 15;
      release_max = 3;
      pct_discard = 30;
      run_arrivals(per_class);
      default_traffic();
      drain($sformatf("refused unlinks, round %0d", round));
    end
  endtask

  // Reserves moved under a full buffer. A lossy arrival inside its new reserve
  // finds no room beside the promises and is dropped. The same reserve made
  // lossless would promise cells in use, so that commit is refused and the
  // arrivals are decided with the old values.
  task automatic phase_backstop();
    pool_t p[NumClasses];
    int m[NumQueues];
    int per_class = NumQueues / NumClasses;
    for (int lossless = 0; lossless <= 1; lossless++) begin
      reset_config(p, m);
      for (int k = 0; k < NumClasses; k++) begin
        p[k] = '{
            lossless: 0,
            pushout: 0,
            alpha: AlphaUnity,
            reserve: 0,
            headroom: 0,
            xoff: 0,
            xon: 0
        };
      end
      p[VideoClass].pushout = 1;
      default_traffic();
      pct_pop = 0;
      commit(p, m);
      fill_class(0, CellBytes, 4);
      fill_class(VideoClass * per_class, MaxLenBytes, NumCells - 4);
      fill_class(VideoClass * per_class, CellBytes, NumCells - 4);
      p[0].reserve = NumCells / 2;
      p[0].lossless = lossless;
      p[VideoClass].reserve = NumCells / 2;
      commit(p, m);
      if (last_commit_refused != lossless) begin
        fail($sformatf(
             "backstop, lossless %0d: the commit was %s",
             lossless,
             last_commit_refused ? "refused" : "taken"
             ));
      end
      length_mode  = 1;
      fixed_length = 2 * CellBytes;
      fixed_queue  = 0;
      run_arrivals(2);
      default_traffic();
      drain($sformatf("backstop, lossless %0d", lossless));
    end
  endtask

  // Admission's check of a commit at both sides of the buffer: a reserve one
  // cell over the free cells and one that fills them exactly, then a map that
  // moves a queue with linked cells out of the lossless class, which counts
  // that class at its in-flight cells, and one that moves an empty queue
  task automatic phase_promise_check();
    pool_t p[NumClasses];
    int m[NumQueues];
    int m_next[NumQueues];
    int per_class = NumQueues / NumClasses;
    int audio_queue = AudioClass * per_class;
    int slack;
    open_config(p, m);
    p[0].pushout = 1;
    p[AudioClass].lossless = 1;
    p[AudioClass].reserve = 1;
    p[AudioClass].xoff = NumCells + 1;
    p[AudioClass].xon = NumCells;
    default_traffic();
    pct_pop = 0;
    pct_discard = 0;
    commit(p, m);
    fill_class(0, CellBytes, NumCells - 5);
    slack = NumCells - model.total_of(model.occupancy) - 1;
    p[AudioClass].reserve = 1 + slack + 1;
    commit(p, m);
    if (!last_commit_refused)
      fail("promise check: a reserve one cell over the free cells was taken");
    p[AudioClass].reserve = 1 + slack;
    commit(p, m);
    if (last_commit_refused)
      fail("promise check: a reserve that fills the buffer exactly was refused");

    fill_class(audio_queue, CellBytes, p[AudioClass].reserve);
    fill_class(0, CellBytes, NumCells - p[AudioClass].reserve);
    m_next = m;
    m_next[audio_queue] = 0;
    commit(p, m_next);
    if (!last_commit_refused)
      fail("promise check: a map out of audio with the buffer full was taken");
    m_next = m;
    m_next[audio_queue+1] = 0;
    commit(p, m_next);
    if (last_commit_refused)
      fail("promise check: a map that moves an empty audio queue was refused");
    m = m_next;
    default_traffic();
    drain("promise check");
  endtask

  // A lossy arrival inside its reserve while the room beside the audio pool
  // is used up is dropped, and audio still takes its cell. With two classes
  // the reserves cannot leave a lossy reserve without room, so the formal
  // size skips it.
  task automatic phase_room_rule();
    pool_t p[NumClasses];
    int m[NumQueues];
    int per_class = NumQueues / NumClasses;
    int room_class = NumClasses - 2;
    if (NumClasses <= 2) return;
    open_config(p, m);
    p[0].pushout = 1;
    p[AudioClass].lossless = 1;
    p[AudioClass].reserve = 1;
    p[AudioClass].xoff = NumCells + 1;
    p[AudioClass].xon = NumCells;
    default_traffic();
    pct_pop = 0;
    pct_discard = 0;
    pct_mismatch = 0;
    commit(p, m);
    fill_class(0, CellBytes, NumCells - 1);
    p[room_class].reserve = 10;
    commit(p, m);
    if (last_commit_refused) fail("room rule: a lossy reserve was refused");
    length_mode  = 1;
    fixed_length = MinLenBytes;
    fixed_queue  = room_class * per_class;
    run_arrivals(1);
    while (model.busy) @(negedge clk);
    if (model.last_outcome != OutcomeDrop)
      fail("room rule: the lossy arrival inside its reserve was admitted");
    fixed_queue = AudioClass * per_class;
    run_arrivals(1);
    while (model.busy) @(negedge clk);
    if (model.last_outcome != OutcomeAdmit)
      fail("room rule: the audio arrival inside its reserve was dropped");
    default_traffic();
    drain("room rule");
  endtask

  // Walk steps at every cycle from two after to three before a pop request on
  // the walked queue, then commits that meet a link still to come and a pushout
  // run. The walk guard holds the pop back where its stage would meet the step,
  // no link or unlink may meet the walk, and the class counters end as the
  // model's.
  task automatic phase_walk_race();
    pool_t p[NumClasses];
    int m[NumQueues];
    int m_next[NumQueues];
    int race_queues[$];
    int per_class = NumQueues / NumClasses;
    open_config(p, m);
    race_queues.push_back(NumQueues - 1);
    race_queues.push_back(NumQueues / 2);
    default_traffic();
    pct_pop = 0;
    commit(p, m);

    // Pops
    foreach (race_queues[i]) begin
      int q = race_queues[i];
      for (int offset = -2; offset <= 3; offset++) begin
        default_traffic();
        fill_class(q, CellBytes, model.settled_occupancy(model.map[q]) + 3);
        m_next = m;
        m_next[q] = (m[q] == 0) ? 1 : 0;
        walk_race_queue = q;
        walk_race_offset = offset;
        walk_race_armed = 1;
        commit(p, m_next);
        if (walk_race_armed) begin
          fail("the walk guard never rose, so no pop was placed around the walk");
          walk_race_armed = 0;
        end
        while (force_pop_pending) @(negedge clk);
        $display("walk race: queue %0d read %0d cycles after the pop request, granted %0d after",
                 q, offset, force_pop_granted - force_pop_cycle);
        m = m_next;
        drain($sformatf("walk step on queue %0d at %0d cycles from a pop", q, offset));
      end
    end

    // Links: the commit comes while an admitted packet waits to be written and linked
    for (int delay = 0; delay <= 6; delay++) begin
      int q = race_queues[1];
      default_traffic();
      pct_pop = 0;
      pct_discard = 0;
      write_fixed = 6;
      length_mode = 1;
      fixed_length = CellBytes;
      fixed_queue = q;
      arrivals_left = 1;
      while (!model.busy) @(negedge clk);
      wait_cycles(delay);
      m_next = m;
      m_next[q] = (m[q] == 0) ? 1 : 0;
      commit(p, m_next);
      m = m_next;
      default_traffic();
      drain($sformatf("commit %0d cycles after a request that links later", delay));
    end

    // Unlinks: the commit comes while a video arrival is decided and evicts
    if (NumClasses > 2) begin
      p[VideoClass].pushout = 1;
      default_traffic();
      pct_pop = 0;
      commit(p, m);
      for (int delay = 0; delay <= 4; delay++) begin
        int victims_before;
        default_traffic();
        pct_unlink_ready = 100;
        pct_pop = 0;
        fill_class(0, CellBytes, model.settled_occupancy(model.map[0]) + 2);
        fill_class(VideoClass * per_class, CellBytes, NumCells - model.settled_occupancy(
                   model.map[0]));
        victims_before = model.victims_total;
        length_mode = 1;
        fixed_length = CellBytes;
        fixed_queue = VideoClass * per_class;
        arrivals_left = 1;
        while (!model.busy) @(negedge clk);
        wait_cycles(delay);
        m_next = m;
        m_next[0] = (m[0] == 0) ? 1 : 0;
        commit(p, m_next);
        m = m_next;
        if (model.victims_total == victims_before) begin
          fail($sformatf("commit %0d cycles into a run: the arrival evicted nothing", delay));
        end
        default_traffic();
        drain($sformatf("commit %0d cycles into a pushout run", delay));
      end
    end
  endtask

  // Audio with small thresholds, so pause rises and falls many times
  task automatic phase_pause();
    pool_t p[NumClasses];
    int m[NumQueues];
    reset_config(p, m);
    for (int k = 0; k < NumClasses; k++) p[k].reserve = 0;
    p[AudioClass] = '{
        lossless: 1,
        pushout: 0,
        alpha: AlphaUnity,
        reserve: NumCells / 4,
        headroom: NumCells / 4,
        xoff: NumCells / 8,
        xon: NumCells / 16
    };
    default_traffic();
    class_weight[AudioClass] = 8;
    pct_pop = 40;
    commit(p, m);
    run_arrivals(400);
    p[AudioClass].xon = p[AudioClass].xoff + 2;
    commit(p, m);
    run_arrivals(200);
    drain("pause");
  endtask

  initial begin
    int seed;
    int arrivals;
    pool_t p[NumClasses];
    int m[NumQueues];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    arrivals = (NumCells > 64) ? 600 : 150;

    model = new();
    reset_config(p, m);
    model.pool = p;
    previous_pool = p;
    model.map = m;
    for (int q = 0; q < NumQueues; q++) seen_class[q] = m[q];
    queue_cells = '{default: 0};
    for (int c = 0; c < NumCells; c++) free_cells.push_back(c);
    cycle = 0;
    errors = 0;
    next_id = 1;
    in_state = InIdle;
    in_gap = 0;
    last_accept = -1;
    last_response = -1;
    measure = 0;
    arrivals_left = 0;
    force_request_cycle = -1;
    force_pop_cycle = -1;
    force_pop_pending = 0;
    walk_race_armed = 0;
    stage_op = StageNone;
    walk_guard_last = 0;
    apply_due = 0;
    commit_open = 0;
    commit_taken = 0;
    commit_refused = 0;
    count_commit_taken = 0;
    count_commit_refused = 0;
    default_traffic();
    cfg.ing_pending = 1'b0;
    cfg.shadow_map = '{default: '0};
    cfg.shadow_pool = '{default: '0};

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset values first, then the directed cases, then random configurations
    run_arrivals(arrivals);
    drain("reset configuration");
    phase_storm();
    phase_victim_runs();
    phase_second_victim();
    phase_negative_free();
    phase_pop_sweep();
    phase_refused(8);
    phase_backstop();
    phase_promise_check();
    phase_room_rule();
    phase_pause();
    phase_walk_race();
    phase_random(24, arrivals);

    report();
    errors += model.errors;
    if (errors != 0) begin
      $display("TEST FAILED admit unit test with %0d errors", errors);
      $fatal(1, "admit unit test: %0d errors", errors);
    end
    $display("TEST PASSED admit unit test");
    $finish;
  end

  function automatic void report();
    $display("decisions: %0d admitted, %0d by pushout, %0d dropped, %0d victims",
             model.decisions[OutcomeAdmit], model.decisions[OutcomeRun],
             model.decisions[OutcomeDrop], model.victims_total);
    $display("events: %0d pops refused by slack, %0d link waits, %0d credits during runs",
             count_slack_refused, count_link_held, count_credit_in_run);
    $display(
        "events: %0d unlinks refused, %0d walk moves, %0d pops during walks, %0d held by the guard",
        count_unlink_refused, count_walk_moves, count_walk_pop, count_walk_held);
    $display("events: %0d speculative unlinks not confirmed", count_unconfirmed);
    $display("events: %0d pause rises, %0d falls, %0d counter checks, %0d decisions with F < 0",
             count_pause_rise, count_pause_fall, count_quiet_checks, count_negative_free);
    $display("events: %0d commits taken by admission's check, %0d refused", count_commit_taken,
             count_commit_refused);
  endfunction

endmodule
