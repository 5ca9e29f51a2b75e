// Fit decision harness: admission alone, with free stand-ins for the units it talks to
module utm_fit_admit_top
  import utm_pkg::*;
  import utm_ghost_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress requests
    input logic       req_valid,
    input queue_t     req_queue,
    input class_t     req_class,
    input pkt_cells_t req_cells,

    // Queue manager strobes and queue registers
    input logic       link_done,
    input queue_t     link_queue,
    input pkt_cells_t link_cells,
    input logic       pop_done,
    input queue_t     pop_queue,
    input pkt_cells_t pop_cells,
    input count_t     cell_count[NumQueues],

    // Credits of released and discarded packets
    input logic       release_valid,
    input class_t     release_class,
    input pkt_cells_t release_cells,
    input logic       discard_valid,
    input class_t     discard_class,
    input pkt_cells_t discard_cells,

    // Pushout's victims
    input logic       credit_valid,
    input class_t     credit_class,
    input pkt_cells_t credit_cells,
    input logic       run_done,

    // COMMIT of the free configuration
    input logic commit
);

  utm_adm_if adm ();
  utm_qstate_if qstate ();
  utm_credit_if release_credit ();
  utm_credit_if discard_credit ();
  utm_po_if po ();
  utm_cfg_if cfg ();
  utm_class_if cls ();
  utm_stat_if stat ();

  logic [PauseWidth-1:0] pause_tx;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Free configuration that COMMIT would accept, steady for the run
  class_t [NumQueues-1:0] any_map;
  class_pool_cfg_t [NumClasses-1:0] any_pool;
  logic committed;
  logic ing_pending;
  int unsigned reserved;

  always_ff @(posedge clk) begin
    any_map  <= any_map;
    any_pool <= any_pool;
  end

  always_comb begin
    reserved = '0;
    for (int k = 0; k < NumClasses; k++) begin
      reserved += int'(any_pool[k].reserve) + (any_pool[k].lossless ? int'(any_pool[k].headroom) : 0);
      assume (any_pool[k].reserve <= count_t'(NumCells));
      assume (any_pool[k].headroom <= count_t'(NumCells));
    end
    assume (reserved <= NumCells);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed   <= 1'b0;
      ing_pending <= 1'b0;
    end else begin
      if (commit) begin
        committed <= 1'b1;
      end
      if (commit) begin
        ing_pending <= 1'b1;
      end else if (cfg.ing_applied || cfg.ing_refused) begin
        ing_pending <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      cfg.shadow_map[q] = (rst_n && committed) ? any_map[q] : class_t'(q >> 1);
    end
    for (int k = 0; k < NumClasses; k++) begin
      cfg.shadow_pool[k] = (rst_n && committed) ? any_pool[k] : reset_pool(k);
    end
    cfg.ing_pending = ing_pending;
  end

  // Ingress stand-in: a request of one to four cells, held until it is taken
  logic req_hold;
  queue_t req_queue_q;
  class_t req_class_q;
  pkt_cells_t req_cells_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_hold <= 1'b0;
    end else begin
      req_hold <= adm.req_valid && !adm.req_ready;
    end
    req_queue_q <= req_queue;
    req_class_q <= req_class;
    req_cells_q <= req_cells;
  end

  assign adm.req_valid  = req_valid;
  assign adm.req_queue  = req_queue;
  assign adm.req_class  = req_class;
  assign adm.req_length = '0;
  assign adm.req_cells  = req_cells;

  always_comb begin
    assume ((req_cells != '0) && (req_cells <= pkt_cells_t'(MaxPktCells)));
    if (rst_n && req_hold) begin
      assume (req_valid && (req_queue == req_queue_q) && (req_class == req_class_q) &&
              (req_cells == req_cells_q));
    end
  end

  // Queue manager stand-in: any strobes, any queue registers
  always_comb begin
    qstate.nonempty = '0;
    for (int q = 0; q < NumQueues; q++) begin
      qstate.head[q] = '0;
      qstate.head_length[q] = '0;
      qstate.tail[q] = '0;
      qstate.tail_length[q] = '0;
      qstate.pkt_count[q] = '0;
      qstate.cell_count[q] = cell_count[q];
    end
    qstate.link_done = link_done;
    qstate.link_queue = link_queue;
    qstate.link_cells = link_cells;
    qstate.pop_done = pop_done;
    qstate.pop_queue = pop_queue;
    qstate.pop_cells = pop_cells;
    qstate.unlink_done = 1'b0;
    qstate.unlink_queue = '0;
    qstate.unlink_cells = '0;
    qstate.writing_valid = 1'b0;
    qstate.writing_first = '0;
    qstate.reading_valid = '0;
    qstate.reading_first[0] = '0;
    qstate.reading_first[1] = '0;
  end

  assign release_credit.valid = release_valid;
  assign release_credit.klass = release_class;
  assign release_credit.cells = release_cells;
  assign discard_credit.valid = discard_valid;
  assign discard_credit.klass = discard_class;
  assign discard_credit.cells = discard_cells;

  // Pushout stand-in: victims of the classes it was given, only while a run
  // stands, and done only with a victim
  logic run_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_open <= 1'b0;
    end else if (po.start) begin
      run_open <= 1'b1;
    end else if (po.done) begin
      run_open <= 1'b0;
    end
  end

  assign po.credit_valid = credit_valid;
  assign po.credit_class = credit_class;
  assign po.credit_cells = credit_cells;
  assign po.done = run_done;

  always_comb begin
    if (rst_n) begin
      assume (!credit_valid || (run_open && po.victim_classes[credit_class] &&
                                (credit_cells != '0) &&
                                (credit_cells <= pkt_cells_t'(MaxPktCells))));
      assume (!run_done || credit_valid);
    end
  end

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

  // Counters within the buffer and their copies in agreement. The counts task
  // states these for admission and pushout together, but its induction is not
  // yet closed. Without them a free walk or credit could wrap one copy and not
  // another.
  typedef logic signed [CountWidth+3:0] tally_t;

  tally_t occupancy_sum;

  always_comb begin
    occupancy_sum = '0;
    for (int k = 0; k < NumClasses; k++) begin
      occupancy_sum += tally_t'(u_admit.u_counters.occupancy[k]);
    end
    if (rst_n) begin
      assume (tally_t'(u_admit.u_counters.total) == occupancy_sum);
      assume (u_admit.u_counters.total <= count_t'(NumCells));
      for (int k = 0; k < NumClasses; k++) begin
        count_t reserve;
        count_t claim_reserve;
        count_t late;
        reserve = u_admit.pool[k].reserve;
        claim_reserve = reserve + (u_admit.pool[k].lossless ? u_admit.pool[k].headroom : '0);
        late = u_admit.u_counters.in_flight_late[k];
        assume (u_admit.u_counters.in_flight[k] <= u_admit.u_counters.occupancy[k]);
        assume (late <= u_admit.u_counters.occupancy[k]);
        assume (tally_t'(late) == tally_t'(u_admit.u_counters.in_flight[k]) +
                (u_admit.u_counters.link_select_late[k] ?
                 tally_t'(u_admit.u_counters.link_cells_late) : '0) -
                (u_admit.u_counters.pop_select_late[k] ?
                 tally_t'(u_admit.u_counters.pop_cells_late) : '0));
        assume (tally_t'(u_admit.u_counters.excess[k]) ==
                tally_t'(u_admit.u_counters.occupancy[k]) - tally_t'(reserve));
        assume (tally_t'(u_admit.u_counters.over_headroom[k]) ==
                tally_t'(u_admit.u_counters.occupancy[k]) - tally_t'(reserve) -
                tally_t'(u_admit.pool[k].headroom));
        assume (tally_t'(u_admit.u_counters.flight_excess[k]) ==
                tally_t'(u_admit.u_counters.in_flight[k]) - tally_t'(reserve));
        assume (tally_t'(u_admit.u_counters.flight_excess_late[k]) ==
                tally_t'(late) - tally_t'(reserve));
        assume (u_admit.u_counters.reserved[k] == claim_reserve);
        assume (u_admit.u_counters.claimed[k] ==
                ((u_admit.u_counters.occupancy[k] > claim_reserve) ?
                 u_admit.u_counters.occupancy[k] : claim_reserve));
        assume (u_admit.u_counters.kept[k] ==
                (u_admit.pool[k].lossless ? u_admit.u_counters.claimed[k] :
                 ((late > reserve) ? late : reserve)));
      end
    end
  end

  // Margin F + E(c) - s of the arrival under decision, from admission's own
  // counters and pools
  pool_t margin;
  logic [NumClasses-1:0] lower;

  always_comb begin
    margin = shared_free(u_admit.pool, cls.occupancy) +
        evictable_space(u_admit.pool, cls.occupancy, cls.in_flight, u_admit.arrival_class) -
        shared_need(u_admit.pool, cls.occupancy, u_admit.arrival_class, u_admit.arrival_cells);
    for (int k = 0; k < NumClasses; k++) begin
      lower[k] = (class_t'(k) < u_admit.arrival_class) && !u_admit.pool[k].lossless;
    end
  end

  // Arrival from request to answer
  logic pending;
  logic pending_started;
  logic decided;
  logic decided_fit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_started <= 1'b0;
      decided <= 1'b0;
      decided_fit <= 1'b0;
    end else begin
      if (adm.req_valid && adm.req_ready) begin
        pending <= 1'b1;
        pending_started <= 1'b0;
      end else if (adm.resp_valid) begin
        pending <= 1'b0;
      end
      if (po.start) begin
        pending_started <= 1'b1;
      end
      decided <= po.decide;
      decided_fit <= margin >= 0;
    end
  end

  // The cycle after a pushout arrival's decision either starts its run or
  // answers it, and it is refused exactly when F + E(c) < s. A refusal starts
  // no run, so the speculative unlink of the decision cycle, which only a start
  // confirms, is refused too.
  fit_decide_exact :
  assert property (@(posedge clk)
      (!rst_n || !decided || ((adm.resp_valid != po.start) &&
       ((po.start || adm.resp_admit) == decided_fit))));
  fit_drop_no_run :
  assert property (@(posedge clk)
      (!rst_n || !adm.resp_valid || adm.resp_admit || (!pending_started && !po.start)));
  fit_start_decided :
  assert property (@(posedge clk) (!rst_n || !po.start || (decided && pending)));
  fit_victim_classes :
  assert property (@(posedge clk)
      (!rst_n || !(po.decide || run_open) || (po.victim_classes == lower)));

`ifdef UTM_FORMAL_REACH
  // Fails once an arrival has been refused for want of room and another has
  // started a run, as it must
  logic seen_refusal;
  logic seen_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_refusal <= 1'b0;
      seen_start   <= 1'b0;
    end else begin
      seen_refusal <= seen_refusal || (decided && !decided_fit && adm.resp_valid);
      seen_start   <= seen_start || po.start;
    end
  end

  reach_decide :
  assert property (@(posedge clk) (!rst_n || !(seen_refusal && seen_start)));
`endif

  // Lemmas on admission's own registers, so that the induction starts only from
  // states that admission can reach
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateDecide = 4'd1;
  localparam logic [3:0] StateRespond = 4'd2;
  localparam logic [3:0] StateRun = 4'd3;

  logic [NumQueues-1:0] map_ok;
  logic control_ok;
  logic enables_ok;
  logic pool_ok;

  always_comb begin
    tally_t claims;
    claims  = '0;
    pool_ok = 1'b1;
    for (int k = 0; k < NumClasses; k++) begin
      claims += tally_t'(u_admit.pool[k].reserve) +
          (u_admit.pool[k].lossless ? tally_t'(u_admit.pool[k].headroom) : '0);
      pool_ok &= (u_admit.pool[k].reserve <= count_t'(NumCells)) &&
          (u_admit.pool[k].headroom <= count_t'(NumCells));
    end
    pool_ok &= claims <= tally_t'(NumCells);
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      class_t klass;
      klass = u_admit.queue_class[q];
      map_ok[q] = (u_admit.queue_pushout[q] ==
                   (u_admit.pool[klass].pushout && !u_admit.pool[klass].lossless));
      for (int k = 0; k < NumClasses; k++) begin
        map_ok[q] &= u_admit.queue_select[q][k] == (klass == class_t'(k));
      end
    end
  end

  always_comb begin
    control_ok = (!u_admit.ready || (u_admit.state == StateIdle)) &&
        (pending == ((u_admit.state == StateDecide) || (u_admit.state == StateRespond) ||
                     (u_admit.state == StateRun))) &&
        (run_open == ((u_admit.state == StateRun) && !u_admit.start_q)) &&
        (u_admit.start_q == ((u_admit.state == StateRun) && decided)) &&
        (!decided || (u_admit.arrival_pushout && ((u_admit.state == StateRespond) ||
                                                  (u_admit.state == StateRun)))) &&
        (!pending || !pending_started || (u_admit.state == StateRun));
    if (pending) begin
      control_ok &= (u_admit.arrival_pushout == (u_admit.pool[u_admit.arrival_class].pushout &&
                                                 !u_admit.pool[u_admit.arrival_class].lossless)) &&
          (u_admit.arrival_lossless == u_admit.pool[u_admit.arrival_class].lossless) &&
          (u_admit.arrival_cells != '0) && (u_admit.arrival_cells <= pkt_cells_t'(MaxPktCells));
      for (int k = 0; k < NumClasses; k++) begin
        control_ok &= (u_admit.arrival_select[k] == (u_admit.arrival_class == class_t'(k))) &&
            (u_admit.arrival_below[k] == (class_t'(k) < u_admit.arrival_class));
      end
    end
  end

  always_comb begin
    enables_ok = (u_admit.u_counters.total_victim_enable == (u_admit.state == StateRun)) &&
        (u_admit.u_counters.victim_enable ==
         ((u_admit.state == StateRun) ? u_admit.arrival_lower : '0)) &&
        (u_admit.u_counters.total_charge_enable == (u_admit.u_counters.charge_enable != '0)) &&
        ((u_admit.u_counters.charge_now == '0) || (u_admit.state == StateRespond)) &&
        ((u_admit.u_counters.charge_at_end == '0) || (u_admit.state == StateRun)) &&
        ((u_admit.u_counters.apply_at_end == '0) || (u_admit.state == StateRun));
    for (int k = 0; k < NumClasses; k++) begin
      enables_ok &= (u_admit.u_counters.apply_enable[k] ==
                     (u_admit.u_counters.total_apply_enable &&
                      (u_admit.u_counters.pending[k] != '0))) &&
          (u_admit.u_counters.charge_enable[k] ==
           (u_admit.u_counters.total_charge_enable && u_admit.arrival_select[k]));
    end
  end

  // What the decision cycle holds, from the counters of the cycle it was taken
  // in. The checks of the cycle after it then need no sums of their own.
  // The reach of the decision is taken in three steps: F + E(c) with the late
  // copy of I from the accept cycle, the links and pops that the late copy had
  // not yet seen, and the strobes of the accept cycle itself.
  logic [6:0] decide_ok;
  pool_t free_ghost;
  count_t in_flight_q[NumClasses];
  count_t late_q[NumClasses];
  pool_t evictable_now;
  pool_t evictable_before;
  pool_t evictable_late;

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumClasses; k++) begin
      in_flight_q[k] <= u_admit.u_counters.in_flight[k];
      late_q[k] <= u_admit.u_counters.in_flight_late[k];
    end
  end

  always_comb begin
    free_ghost = shared_free(u_admit.pool, cls.occupancy);
    evictable_now =
        evictable_space(u_admit.pool, cls.occupancy, cls.in_flight, u_admit.arrival_class);
    evictable_before =
        evictable_space(u_admit.pool, cls.occupancy, in_flight_q, u_admit.arrival_class);
    evictable_late = evictable_space(u_admit.pool, cls.occupancy, late_q, u_admit.arrival_class);
    decide_ok = '1;
    if (u_admit.state == StateDecide) begin
      decide_ok[0] = pool_t'(u_admit.free_space) == free_ghost;
      decide_ok[1] = pool_t'(u_admit.need) ==
          shared_need(u_admit.pool, cls.occupancy, u_admit.arrival_class, u_admit.arrival_cells);
      decide_ok[2] = pool_t'(u_admit.reach) + pool_t'(u_admit.fold_pop) +
          pool_t'(u_admit.fold_link) + pool_t'(u_admit.fold_late) +
          pool_t'(u_admit.fold_late_link) == free_ghost + evictable_now;
      decide_ok[3] = u_admit.total_fit ==
          (widen(cls.total) + pool_t'({1'b0, u_admit.arrival_cells}) <= pool_t'(NumCells));
      decide_ok[4] = pool_t'(u_admit.reach) == free_ghost + evictable_late;
      decide_ok[5] = pool_t'(u_admit.fold_late) + pool_t'(u_admit.fold_late_link) ==
          evictable_before - evictable_late;
      decide_ok[6] = pool_t'(u_admit.fold_pop) + pool_t'(u_admit.fold_link) ==
          evictable_now - evictable_before;
    end
  end

  always_comb begin
    if (rst_n) begin
      lemma_decide_free : assert (decide_ok[0]);
      lemma_decide_need : assert (decide_ok[1]);
      lemma_decide_reach : assert (decide_ok[2]);
      lemma_decide_total : assert (decide_ok[3]);
      lemma_decide_kept : assert (decide_ok[4]);
      lemma_decide_late : assert (decide_ok[5]);
      lemma_decide_strobes : assert (decide_ok[6]);
      lemma_pool : assert (pool_ok);
      lemma_map : assert (map_ok == '1);
      lemma_control : assert (control_ok);
      lemma_enables : assert (enables_ok);
    end
  end

endmodule
