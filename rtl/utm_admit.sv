// Per-class pools, admission decisions, pause and the ingress side of COMMIT
//
// We keep O, I, O - R, O - R - H and I - R of every class as registers moved by
// the same deltas, so the sums for F and for every prefix of E can be registered
// each cycle from sign-selected terms. A request taken in cycle A is decided in
// A+1 against the state of A, with the one qmgr operation of A folded into E and
// the credits of A held back, and answered in A+2 or by the last victim of its
// run. Between arrivals we apply a commit: pools first, then one queue per cycle.
module utm_admit
  import utm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           utm_adm_if.admit                     adm,
           utm_qstate_if.user                   qstate,
           utm_credit_if.admit                  release_credit,
           utm_credit_if.admit                  discard_credit,
           utm_po_if.admit                      po,
           utm_cfg_if.admit                     cfg,
           utm_class_if.admit                   cls,
           utm_stat_if.admit                    stat,
    output logic               [PauseWidth-1:0] pause_tx
);

  localparam int unsigned SumWidth = CountWidth + 6;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [CountWidth:0] excess_t;
  typedef logic signed [CountWidth+1:0] headroom_t;

  typedef enum logic [2:0] {
    Idle,
    Decide,
    Respond,
    Run,
    Drain,
    Guard,
    Walk,
    Settle
  } state_e;

  function automatic sum_t positive_part(sum_t value);
    return value > 0 ? value : '0;
  endfunction

  // Lossy shared limit alpha x max(F, 0), as a shift
  function automatic sum_t dynamic_limit(sum_t free, logic [AlphaWidth-1:0] code);
    sum_t base;
    int unsigned a;
    base = positive_part(free);
    a = (int'(code) > AlphaMax) ? AlphaMax : int'(code);
    return (a >= AlphaUnity) ? sum_t'(base << (a - AlphaUnity)) : sum_t'(base >>> (AlphaUnity - a));
  endfunction

  state_e state;
  logic ready;
  logic applied_recently;
  queue_t walk_queue;
  logic [NumQueues-1:0] walk_select;

  // Active configuration
  class_t queue_class[NumQueues];
  class_pool_cfg_t pool[NumClasses];
  logic [NumClasses-1:0] lossless;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      lossless[k] = pool[k].lossless;
    end
  end

  // Classes a pushout arrival of class c may evict from
  function automatic logic [NumClasses-1:0] lower_classes(class_t c, logic [NumClasses-1:0] ll);
    logic [NumClasses-1:0] mask;
    for (int k = 0; k < NumClasses; k++) begin
      mask[k] = (k < int'(c)) && !ll[k];
    end
    return mask;
  endfunction

  // Class counters
  count_t occupancy[NumClasses];
  count_t in_flight[NumClasses];
  excess_t excess[NumClasses];
  headroom_t over_headroom[NumClasses];
  excess_t flight_excess[NumClasses];
  count_t pending[NumClasses];
  count_t total;
  count_t pending_total;
  count_t writing;

  // Positive parts of E's terms, registered beside the counters
  count_t excess_positive[NumClasses];
  count_t flight_positive[NumClasses];

  // Registered sums
  sum_t free_base;
  sum_t free_space;
  sum_t evictable[NumClasses];

  // qmgr operation of the previous cycle, as its change to the I part of E
  logic fold_valid;
  class_t fold_class;
  sum_t fold_before;
  sum_t fold_after;

  // Request under decision
  queue_t arrival_queue;
  class_t arrival_user_class;
  class_t arrival_class;
  pkt_cells_t arrival_cells;
  logic arrival_pushout;

  // Decision results
  logic admit_q;
  logic lossless_drop_q;
  logic start_q;
  count_t deficit_q;
  sum_t slack;

  // Request taken
  logic accept;
  class_t lookup_class;
  logic lookup_pushout;

  assign accept = adm.req_valid && ready;
  assign lookup_class = queue_class[adm.req_queue];
  assign lookup_pushout = pool[lookup_class].pushout && !pool[lookup_class].lossless;
  assign adm.req_ready = ready;

  // Answer
  logic answer;
  logic answer_admit;

  assign answer = (state == Respond) || (state == Run && po.done);
  assign answer_admit = (state == Run) || admit_q;
  assign adm.resp_valid = answer;
  assign adm.resp_admit = answer_admit;
  assign adm.resp_class = arrival_class;

  assign stat.adm_drop = answer && !answer_admit;
  assign stat.adm_drop_queue = arrival_queue;
  assign stat.lossless_drop = answer && lossless_drop_q;
  assign stat.mismatch = answer && arrival_user_class != arrival_class;

  // Credits that arrive while a decision or run is open wait for its answer
  logic busy;
  logic hold_credits;

  assign busy = (state == Decide) || (state == Respond) || (state == Run);
  assign hold_credits = accept || (busy && !answer);

  // Class of each queue event
  class_t link_class;
  class_t pop_class;

  assign link_class = queue_class[qstate.link_queue];
  assign pop_class  = queue_class[qstate.pop_queue];

  // Walk step
  logic   walk_move;
  class_t walk_old;
  class_t walk_new;
  count_t walk_cells;
  logic   rebase;

  // The walk reads through a one-hot copy of its index, which keeps the decode
  // out of the counter sums behind it.
  always_comb begin
    walk_old   = '0;
    walk_new   = '0;
    walk_cells = '0;
    for (int q = 0; q < NumQueues; q++) begin
      walk_old   = walk_old | (walk_select[q] ? queue_class[q] : '0);
      walk_new   = walk_new | (walk_select[q] ? cfg.shadow_map[q] : '0);
      walk_cells = walk_cells | (walk_select[q] ? qstate.cell_count[q] : '0);
    end
  end

  assign walk_move = (state == Walk) && walk_old != walk_new;
  assign rebase = (state == Drain) && writing == '0;

  // Counter updates
  logic charge;
  sum_t release_cells;
  sum_t discard_cells;
  class_pool_cfg_t initial_pool[NumClasses];
  count_t occupancy_next[NumClasses];
  count_t in_flight_next[NumClasses];
  excess_t excess_next[NumClasses];
  headroom_t over_headroom_next[NumClasses];
  excess_t flight_excess_next[NumClasses];
  count_t pending_next[NumClasses];

  assign charge = answer && answer_admit;
  assign release_cells = release_credit.valid ? sum_t'(release_credit.cells) : '0;
  assign discard_cells = discard_credit.valid ? sum_t'(discard_credit.cells) : '0;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      sum_t charged;
      sum_t victim;
      sum_t held;
      sum_t released;
      sum_t discarded;
      sum_t linked;
      sum_t popped;
      sum_t moved_in;
      sum_t moved_out;
      sum_t occupancy_base;
      sum_t over_headroom_base;
      sum_t flight_base;
      sum_t reserve_new;
      sum_t headroom_new;

      initial_pool[k] = reset_pool(k);

      // Credits are summed with the pending ones only in the cycle they are applied
      charged = (charge && arrival_class == class_t'(k)) ? sum_t'(arrival_cells) : '0;
      victim = (po.credit_valid && po.credit_class == class_t'(k)) ? sum_t'(po.credit_cells) : '0;
      released = (release_credit.valid && release_credit.klass == class_t'(k)) ?
          sum_t'(release_credit.cells) : '0;
      discarded = (discard_credit.valid && discard_credit.klass == class_t'(k)) ?
          sum_t'(discard_credit.cells) : '0;
      held = sum_t'(pending[k]);
      pending_next[k] = hold_credits ? count_t'(held + released + discarded) : '0;
      if (hold_credits) begin
        held = '0;
        released = '0;
        discarded = '0;
      end

      linked = (qstate.link_done && link_class == class_t'(k)) ? sum_t'(qstate.link_cells) : '0;
      popped = (qstate.pop_done && pop_class == class_t'(k)) ? sum_t'(qstate.pop_cells) : '0;
      moved_in = (walk_move && walk_new == class_t'(k)) ? sum_t'(walk_cells) : '0;
      moved_out = (walk_move && walk_old == class_t'(k)) ? sum_t'(walk_cells) : '0;

      // Differences against the pools restart from O and I when new pools are applied
      occupancy_base = rebase ? sum_t'(occupancy[k]) : sum_t'(excess[k]);
      over_headroom_base = rebase ? sum_t'(occupancy[k]) : sum_t'(over_headroom[k]);
      flight_base = rebase ? sum_t'(in_flight[k]) : sum_t'(flight_excess[k]);
      reserve_new = rebase ? sum_t'(cfg.shadow_pool[k].reserve) : '0;
      headroom_new = rebase ? sum_t'(cfg.shadow_pool[k].headroom) : '0;

      occupancy_next[k] = count_t'(sum_t'(occupancy[k]) + charged - victim - held - released -
                                   discarded + moved_in - moved_out);
      in_flight_next[k] = count_t'(sum_t'(in_flight[k]) + charged - held - released - discarded -
                                   linked + popped);
      excess_next[k] = excess_t'(occupancy_base - reserve_new + charged - victim - held - released -
                                 discarded + moved_in - moved_out);
      over_headroom_next[k] = headroom_t'(over_headroom_base - reserve_new - headroom_new +
                                          charged - victim - held - released - discarded +
                                          moved_in - moved_out);
      flight_excess_next[k] = excess_t'(flight_base - reserve_new + charged - held - released -
                                        discarded - linked + popped);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumClasses; k++) begin
        occupancy[k] <= '0;
        in_flight[k] <= '0;
        pending[k] <= '0;
        excess[k] <= -excess_t'(initial_pool[k].reserve);
        over_headroom[k] <= -headroom_t'(initial_pool[k].reserve) -
            headroom_t'(initial_pool[k].headroom);
        flight_excess[k] <= -excess_t'(initial_pool[k].reserve);
        excess_positive[k] <= '0;
        flight_positive[k] <= '0;
      end
      total <= '0;
      pending_total <= '0;
      writing <= '0;
    end else begin
      occupancy <= occupancy_next;
      in_flight <= in_flight_next;
      excess <= excess_next;
      over_headroom <= over_headroom_next;
      flight_excess <= flight_excess_next;
      for (int k = 0; k < NumClasses; k++) begin
        excess_positive[k] <= count_t'(positive_part(sum_t'(excess_next[k])));
        flight_positive[k] <= count_t'(positive_part(sum_t'(flight_excess_next[k])));
      end
      pending <= pending_next;
      if (hold_credits) begin
        total <= count_t'(sum_t'(total) + (charge ? sum_t'(arrival_cells) : '0) -
                          (po.credit_valid ? sum_t'(po.credit_cells) : '0));
        pending_total <= count_t'(sum_t'(pending_total) + release_cells + discard_cells);
      end else begin
        total <= count_t'(sum_t'(total) + (charge ? sum_t'(arrival_cells) : '0) -
                          (po.credit_valid ? sum_t'(po.credit_cells) : '0) -
                          sum_t'(pending_total) - release_cells - discard_cells);
        pending_total <= '0;
      end
      writing <= count_t'(sum_t'(writing) + sum_t'(charge) - sum_t'(qstate.link_done) -
                          sum_t'(discard_credit.valid));
    end
  end

  // F and every prefix of E, one cycle behind the counters
  sum_t   free_base_next;
  sum_t   free_space_next;
  sum_t   evictable_next  [NumClasses];
  class_t op_class;
  sum_t   op_before;
  sum_t   after_pop;
  sum_t   after_link;

  always_comb begin
    sum_t reserved;
    sum_t claimed;
    reserved = '0;
    claimed  = '0;
    for (int k = 0; k < NumClasses; k++) begin
      reserved = reserved + sum_t'(pool[k].reserve) + (lossless[k] ? sum_t'(pool[k].headroom) : '0);
      claimed = claimed + (lossless[k] ? positive_part(sum_t'(over_headroom[k])) :
                           positive_part(sum_t'(excess[k])));
    end
    free_base_next  = sum_t'(NumCells) - reserved;
    free_space_next = free_base - claimed;
  end

  // Each prefix is a sum of its own terms, not the previous prefix plus one, to keep it
  // to one carry chain
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      sum_t prefix;
      prefix = '0;
      for (int k = 0; k < c; k++) begin
        if (!lossless[k]) begin
          prefix = prefix + sum_t'(excess_positive[k]) - sum_t'(flight_positive[k]);
        end
      end
      evictable_next[c] = prefix;
    end
  end

  // A link or pop moves I in this cycle, after the sums above sampled it
  assign op_class   = qstate.pop_done ? pop_class : link_class;
  assign op_before  = sum_t'(flight_excess[op_class]);
  assign after_pop  = op_before + sum_t'(qstate.pop_cells);
  assign after_link = op_before - sum_t'(qstate.link_cells);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_base   <= '0;
      free_space  <= '0;
      fold_valid  <= 1'b0;
      fold_class  <= '0;
      fold_before <= '0;
      fold_after  <= '0;
      for (int k = 0; k < NumClasses; k++) begin
        evictable[k] <= '0;
      end
    end else begin
      free_base   <= free_base_next;
      free_space  <= free_space_next;
      evictable   <= evictable_next;
      fold_valid  <= qstate.pop_done || qstate.link_done;
      fold_class  <= op_class;
      fold_before <= positive_part(op_before);
      fold_after  <= qstate.pop_done ? positive_part(after_pop) : positive_part(after_link);
    end
  end

  // Decision
  sum_t                    cells;
  logic                    total_fit;
  logic                    decide_admit;
  logic                    decide_run;
  logic                    decide_lossless_drop;
  count_t                  shortfall;
  sum_t                    run_slack;

  logic   [NumClasses-1:0] arrival_lower;
  logic                    pop_below;
  sum_t                    slack_after_pop;

  assign arrival_lower = lower_classes(arrival_class, lossless);

  // Every pop below the arrival spends slack, lossless classes included
  assign pop_below = qstate.pop_done && (pop_class < arrival_class);
  assign slack_after_pop = slack - sum_t'(qstate.pop_cells);
  assign cells = sum_t'(arrival_cells);
  assign total_fit = sum_t'(total) + cells - sum_t'(NumCells) <= 0;

  // We decide for every class at once and pick the arrival's class last, so the
  // class select sits behind the sums rather than in front of them.
  logic [NumClasses-1:0] class_admit;
  logic [NumClasses-1:0] class_run;
  logic [NumClasses-1:0] class_lossless_drop;
  count_t class_shortfall[NumClasses];
  sum_t class_run_slack[NumClasses];

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [NumClasses-1:0] lower;
      logic fold_applies;
      sum_t fold_gain;
      sum_t fold_loss;
      sum_t class_excess;
      sum_t space;
      sum_t reach;
      logic from_reserve;
      logic all_reserve;
      logic fits_free;
      logic fits_reach;
      logic lossless_fit;
      logic threshold_fit;

      lower = lower_classes(class_t'(c), lossless);
      fold_applies = fold_valid && lower[fold_class];
      fold_gain = fold_applies ? fold_before : '0;
      fold_loss = fold_applies ? fold_after : '0;
      class_excess = sum_t'(excess[c]);
      space = free_space;
      reach = evictable[c];

      // s = n - r is n above the reserve, else what the reserve leaves over, never below zero.
      // Each test is one sum of its own operands, so it costs one carry chain.
      from_reserve = class_excess < 0;
      all_reserve = from_reserve && cells + class_excess <= 0;
      fits_free = from_reserve ? (space >= 0 && cells + class_excess - space <= 0) :
          cells - space <= 0;
      fits_reach = from_reserve ?
          (space + reach + fold_gain - fold_loss >= 0 &&
           cells + class_excess - space - reach - fold_gain + fold_loss <= 0) :
          cells - space - reach - fold_gain + fold_loss <= 0;

      lossless_fit = sum_t'(over_headroom[c]) + cells <= 0;
      threshold_fit = class_excess + cells - dynamic_limit(space, pool[c].alpha) <= 0;

      class_run[c] = 1'b0;
      if (pool[c].lossless) begin
        class_admit[c] = lossless_fit && total_fit;
      end else if (pool[c].pushout) begin
        class_admit[c] = fits_free && total_fit;
        class_run[c]   = !fits_free && fits_reach;
      end else begin
        class_admit[c] = (all_reserve || (fits_free && threshold_fit)) && total_fit;
      end
      class_lossless_drop[c] = pool[c].lossless && !lossless_fit;

      // Shortfall s - F and pop slack F + E - s of a run
      if (!from_reserve) begin
        class_shortfall[c] = count_t'(cells - space);
        class_run_slack[c] = space + reach + fold_gain - fold_loss - cells;
      end else if (all_reserve) begin
        class_shortfall[c] = count_t'(-space);
        class_run_slack[c] = space + reach + fold_gain - fold_loss;
      end else begin
        class_shortfall[c] = count_t'(cells + class_excess - space);
        class_run_slack[c] = space + reach + fold_gain - fold_loss - cells - class_excess;
      end
    end
  end

  assign decide_admit = class_admit[arrival_class];
  assign decide_run = class_run[arrival_class];
  assign decide_lossless_drop = class_lossless_drop[arrival_class];
  assign shortfall = class_shortfall[arrival_class];
  assign run_slack = class_run_slack[arrival_class];

  // Control
  state_e state_next;

  always_comb begin
    state_next = state;
    unique case (state)
      Idle: begin
        if (accept) begin
          state_next = Decide;
        end else if (cfg.ing_pending && !applied_recently) begin
          state_next = Drain;
        end
      end
      Decide: state_next = decide_run ? Run : Respond;
      Respond: state_next = Idle;
      Run: state_next = po.done ? Idle : Run;
      Drain: state_next = rebase ? Guard : Drain;
      Guard: state_next = Walk;
      Walk: state_next = (walk_queue == queue_t'(NumQueues - 1)) ? Settle : Walk;
      Settle: state_next = Idle;
      default: state_next = Idle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      ready <= 1'b0;
      applied_recently <= 1'b0;
      walk_queue <= '0;
      walk_select <= NumQueues'(1);
      arrival_queue <= '0;
      arrival_user_class <= '0;
      arrival_class <= '0;
      arrival_cells <= '0;
      arrival_pushout <= 1'b0;
      admit_q <= 1'b0;
      lossless_drop_q <= 1'b0;
      start_q <= 1'b0;
      deficit_q <= '0;
      slack <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        queue_class[q] <= reset_queue_class(q);
      end
      for (int k = 0; k < NumClasses; k++) begin
        pool[k] <= reset_pool(k);
      end
    end else begin
      state <= state_next;
      ready <= state_next == Idle && !(cfg.ing_pending && state != Settle);
      applied_recently <= state == Settle;

      if (accept) begin
        arrival_queue <= adm.req_queue;
        arrival_user_class <= adm.req_class;
        arrival_class <= lookup_class;
        arrival_cells <= adm.req_cells;
        arrival_pushout <= lookup_pushout;
      end

      start_q <= state == Decide && decide_run;
      if (state == Decide) begin
        admit_q <= decide_admit;
        lossless_drop_q <= decide_lossless_drop;
        deficit_q <= shortfall;
        slack <= run_slack;
      end else if (state == Run && pop_below) begin
        slack <= slack_after_pop;
      end

      if (rebase) begin
        pool <= cfg.shadow_pool;
      end
      if (state == Walk) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (walk_select[q]) begin
            queue_class[q] <= walk_new;
          end
        end
        walk_queue  <= walk_queue + 1'b1;
        walk_select <= {walk_select[NumQueues-2:0], 1'b0};
      end else begin
        walk_queue  <= '0;
        walk_select <= NumQueues'(1);
      end
    end
  end

  assign cfg.ing_applied = state == Settle;

  // Holds and pop slack, from the cycle a pushout request is taken
  logic early;

  assign early = accept && lookup_pushout;

  always_comb begin
    cls.link_hold = '0;
    cls.slack_active = 1'b0;
    cls.slack_class = arrival_class;
    cls.slack_cells = '0;
    if (early) begin
      cls.link_hold = lower_classes(lookup_class, lossless);
      cls.slack_active = 1'b1;
      cls.slack_class = lookup_class;
    end else if ((state == Decide && arrival_pushout) || state == Run) begin
      cls.link_hold = arrival_lower;
      cls.slack_active = 1'b1;
    end
    // The pop checked last cycle shows up only now, so we take it out at once.
    // The select sits after the subtract to keep the class lookup off the carry chain.
    if (state == Run) begin
      cls.slack_cells = (CountWidth + 1)'(pop_below ? slack_after_pop : slack);
    end
  end

  // Walk guard, from the cycle before the first step to the last
  logic walk_guard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_guard <= 1'b0;
    end else begin
      walk_guard <= state_next == Guard || state_next == Walk;
    end
  end

  assign cls.walk_guard = walk_guard;
  assign cls.walk_queue = walk_queue;
  assign cls.queue_class = queue_class;
  assign cls.occupancy = occupancy;
  assign cls.in_flight = in_flight;
  assign cls.total = total;

  // Pushout
  assign po.victim_classes = arrival_lower;
  assign po.decide = state == Decide && arrival_pushout;
  assign po.start = start_q;
  assign po.deficit = deficit_q;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      po.excess[k] = excess[k];
    end
  end

  // Pause, with raise winning over release
  logic [NumClasses-1:0] pause;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause <= '0;
    end else begin
      for (int k = 0; k < NumClasses; k++) begin
        pause[k] <= lossless[k] && (occupancy[k] >= pool[k].xoff ||
                                    (pause[k] && occupancy[k] > pool[k].xon));
      end
    end
  end

  assign pause_tx = PauseWidth'(pause);

endmodule
