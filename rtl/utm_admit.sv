// Admission decides every arrival against the per-class pools and drives the
// pause vector. A request is prepared in the cycle it is taken and decided in
// the next, and a pushout arrival that does not fit starts a run of evictions.
// Between arrivals we check a commit against the cells in use and then apply
// it, the pools first and then the map one queue per cycle, or refuse it whole.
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

  // The dynamic threshold lies within sixteen buffers either way of zero
  localparam int unsigned LimitWidth = CountWidth + 5;

  typedef logic signed [LimitWidth-1:0] limit_t;

  typedef enum logic [3:0] {
    Idle,
    Decide,
    Respond,
    Run,
    Drain,
    Guard,
    Walk,
    Settle,
    Check,
    Verdict
  } state_e;

  // Lossy shared limit alpha x max(F, 0), as a shift
  function automatic limit_t dynamic_limit(space_t free, logic [AlphaWidth-1:0] code);
    limit_t base;
    int unsigned a;
    base = (free > 0) ? limit_t'(free) : '0;
    a = (int'(code) > AlphaMax) ? AlphaMax : int'(code);
    return (a >= AlphaUnity) ? limit_t'(base << (a - AlphaUnity)) :
        limit_t'(base >>> (AlphaUnity - a));
  endfunction

  // a + b + carry as two half-width sums, the high half summed for both
  // carries and picked by the carry of the low half, which halves the chain
  localparam int unsigned SplitLow = $bits(sum_t) / 2;

  function automatic sum_t split_add(sum_t a, sum_t b, logic carry);
    logic [SplitLow:0] low;
    logic [$bits(sum_t)-SplitLow-1:0] high;
    logic [$bits(sum_t)-SplitLow-1:0] high_carry;
    low = {1'b0, a[SplitLow-1:0]} + {1'b0, b[SplitLow-1:0]} + (SplitLow + 1)'(carry);
    high = a[$bits(sum_t)-1:SplitLow] + b[$bits(sum_t)-1:SplitLow];
    high_carry = a[$bits(sum_t)-1:SplitLow] + b[$bits(sum_t)-1:SplitLow] + 1'b1;
    return {low[SplitLow] ? high_carry : high, low[SplitLow-1:0]};
  endfunction

  // max(0, x) - max(0, x + plus - minus). Each case is its own sum of the
  // operands, carry-save ahead of one split chain, so the signs pick a result
  // and no sum waits for another.
  function automatic sum_t positive_drop(sum_t x, sum_t plus, sum_t minus);
    sum_t moved_sum;
    sum_t moved_carry;
    sum_t past_sum;
    sum_t past_carry;
    sum_t moved;
    sum_t back_past;
    moved_sum = x ^ plus ^ ~minus;
    moved_carry = ((x & plus) | (x & ~minus) | (plus & ~minus)) << 1 | sum_t'(1);
    moved = split_add(moved_sum, moved_carry, 1'b0);
    past_sum = minus ^ ~plus ^ ~x;
    past_carry = ((minus & ~plus) | (minus & ~x) | (~plus & ~x)) << 1 | sum_t'(1);
    back_past = split_add(past_sum, past_carry, 1'b1);
    if (x >= 0) begin
      return (moved >= 0) ? minus - plus : x;
    end
    return (moved >= 0) ? back_past : '0;
  endfunction

  // Classes a pushout arrival of class c may evict from
  function automatic logic [NumClasses-1:0] lower_classes(class_t c, logic [NumClasses-1:0] ll);
    logic [NumClasses-1:0] mask;
    for (int k = 0; k < NumClasses; k++) begin
      mask[k] = (k < int'(c)) && !ll[k];
    end
    return mask;
  endfunction

  // One-hot queue number, from the two halves of the number decoded apart so
  // that no bit drives every line
  localparam int unsigned LowQueueBits = QueueWidth / 2;
  localparam int unsigned HighQueueBits = QueueWidth - LowQueueBits;

  function automatic logic [NumQueues-1:0] queue_decode(queue_t q);
    logic [(1 << LowQueueBits)-1:0] low;
    logic [(1 << HighQueueBits)-1:0] high;
    logic [NumQueues-1:0] hit;
    for (int i = 0; i < (1 << LowQueueBits); i++) begin
      low[i] = q[LowQueueBits-1:0] == LowQueueBits'(i);
    end
    for (int i = 0; i < (1 << HighQueueBits); i++) begin
      high[i] = q[QueueWidth-1:LowQueueBits] == HighQueueBits'(i);
    end
    for (int i = 0; i < NumQueues; i++) begin
      hit[i] = low[i%(1<<LowQueueBits)] && high[i/(1<<LowQueueBits)];
    end
    return hit;
  endfunction

  state_e state;
  state_e state_next;
  logic ready;
  logic applied_recently;

  // Active configuration
  class_t queue_class[NumQueues];
  class_pool_cfg_t pool[NumClasses];
  logic [NumClasses-1:0] queue_select[NumQueues];
  logic [NumClasses-1:0] lossless;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      lossless[k] = pool[k].lossless;
    end
  end

  // Class counters
  count_t occupancy[NumClasses];
  count_t in_flight[NumClasses];
  count_t total;
  excess_t excess[NumClasses];
  headroom_t over_headroom[NumClasses];
  excess_t flight_excess[NumClasses];
  excess_t flight_excess_late[NumClasses];
  logic [NumClasses-1:0] link_select_late;
  logic [NumClasses-1:0] pop_select_late;
  space_t free_space;
  space_t room;
  space_t reach_next[NumClasses];
  logic commit_fits;

  // Request taken
  logic accept;
  class_t lookup_class;
  logic [NumClasses-1:0] lookup_select;
  logic lookup_pushout;
  logic [NumQueues-1:0] queue_pushout;
  logic [NumClasses-1:0] lookup_lower;
  logic [NumClasses-1:0] pushout_mode;

  assign accept = adm.req_valid && ready;
  assign lookup_class = queue_class[adm.req_queue];

  // The holds of the accept cycle reach the queue manager late in the cycle, so
  // they come from a one-hot lookup of their own
  always_comb begin
    logic [NumQueues-1:0] request_hit;
    request_hit   = queue_decode(adm.req_queue);
    lookup_select = '0;
    for (int q = 0; q < NumQueues; q++) begin
      lookup_select = lookup_select | (request_hit[q] ? queue_select[q] : '0);
    end
    for (int k = 0; k < NumClasses; k++) begin
      pushout_mode[k] = pool[k].pushout && !pool[k].lossless;
      lookup_lower[k] = !lossless[k] && |(lookup_select & ~((NumClasses'(2) << k) - 1'b1));
    end
  end

  assign lookup_pushout = queue_pushout[adm.req_queue];
  assign adm.req_ready  = ready;

  // Request under decision
  queue_t arrival_queue;
  class_t arrival_user_class;
  class_t arrival_class;
  logic [NumClasses-1:0] arrival_select;
  pkt_cells_t arrival_cells;
  logic arrival_pushout;
  logic arrival_lossless;
  logic [AlphaWidth-1:0] arrival_alpha;
  logic [NumClasses-1:0] arrival_lower;
  logic [NumClasses-1:0] arrival_below;

  assign arrival_lower = lower_classes(arrival_class, lossless);

  // Decision results
  logic   decide_admit;
  logic   decide_run;
  logic   admit_q;
  logic   lossless_drop_q;
  logic   start_q;
  count_t deficit_q;
  sum_t   slack;

  // Answer, in A+2 for a request taken in A, or with the last victim of its
  // run, which is A+3 for one victim, so the next request is taken in A+4
  logic   answer;
  logic   answer_admit;

  assign answer = (state == Respond) || (state == Run && po.done);
  assign answer_admit = (state == Run) || admit_q;
  assign adm.resp_valid = answer;
  assign adm.resp_admit = answer_admit;
  assign adm.resp_class = arrival_class;

  assign stat.adm_drop = answer && !answer_admit;
  assign stat.adm_drop_queue = arrival_queue;
  assign stat.lossless_drop = answer && lossless_drop_q;
  assign stat.mismatch = answer && arrival_user_class != arrival_class;

  // A commit is checked once nothing admitted is still being written or
  // waiting to link, and its pools apply with the verdict
  count_t writing;
  logic   rebase;

  assign rebase = (state == Verdict) && commit_fits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= '0;
    end else begin
      writing <= writing + count_t'(answer && answer_admit) - count_t'(qstate.link_done) -
          count_t'(discard_credit.valid);
    end
  end

  // Class of each queue event, from a one-hot copy of the map so that the
  // lookup is a shallow OR in front of the counter sums
  logic [NumClasses-1:0] link_select;
  logic [NumClasses-1:0] pop_select;

  always_comb begin
    logic [NumQueues-1:0] link_hit;
    logic [NumQueues-1:0] pop_hit;
    link_hit = queue_decode(qstate.link_queue);
    pop_hit = queue_decode(qstate.pop_queue);
    link_select = '0;
    pop_select = '0;
    for (int q = 0; q < NumQueues; q++) begin
      link_select = link_select | (link_hit[q] ? queue_select[q] : '0);
      pop_select  = pop_select | (pop_hit[q] ? queue_select[q] : '0);
    end
    link_select = qstate.link_done ? link_select : '0;
    pop_select  = qstate.pop_done ? pop_select : '0;
  end

  // Map walk. A step reads its queue in one cycle and moves the cells and the
  // class entry at the end of the next, so the reads stay out of the counter sums.
  queue_t walk_queue;
  logic [NumQueues-1:0] walk_select;
  logic walk_guard;
  class_t walk_old;
  class_t walk_new;
  count_t walk_cells;
  logic walk_apply;
  logic [NumQueues-1:0] walk_apply_select;
  class_t walk_apply_class;
  excess_t walk_delta[NumClasses];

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_apply <= 1'b0;
      walk_apply_select <= '0;
      walk_apply_class <= '0;
      for (int k = 0; k < NumClasses; k++) begin
        walk_delta[k] <= '0;
      end
    end else begin
      walk_apply <= state == Walk;
      walk_apply_select <= walk_select;
      walk_apply_class <= walk_new;
      for (int k = 0; k < NumClasses; k++) begin
        walk_delta[k] <= '0;
        if (state == Walk && walk_old != walk_new) begin
          if (walk_new == class_t'(k)) begin
            walk_delta[k] <= excess_t'(walk_cells);
          end else if (walk_old == class_t'(k)) begin
            walk_delta[k] <= -excess_t'(walk_cells);
          end
        end
      end
    end
  end

  // Pushout mode of every queue, moved with the map and the pools
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        queue_pushout[q] <= reset_pool(int'(reset_queue_class(q))).pushout &&
            !reset_pool(int'(reset_queue_class(q))).lossless;
      end
    end else if (rebase) begin
      for (int q = 0; q < NumQueues; q++) begin
        queue_pushout[q] <= cfg.shadow_pool[queue_class[q]].pushout &&
            !cfg.shadow_pool[queue_class[q]].lossless;
      end
    end else if (walk_apply) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (walk_apply_select[q]) begin
          queue_pushout[q] <= pushout_mode[walk_apply_class];
        end
      end
    end
  end

  // Class counters, moved by the decisions and runs of this unit
  logic run_middle;
  logic charge;

  assign run_middle = (state == Run) && !po.done;
  assign charge = state_next == Run || (state == Decide && state_next == Respond && decide_admit);

  utm_admit_counters u_counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .qstate            (qstate),
      .release_credit    (release_credit),
      .discard_credit    (discard_credit),
      .pool              (pool),
      .shadow_pool       (cfg.shadow_pool),
      .queue_select      (queue_select),
      .shadow_map        (cfg.shadow_map),
      .link_select       (link_select),
      .pop_select        (pop_select),
      .accept            (accept),
      .check_sample      (state == Drain),
      .check_sum         (state == Check),
      .rebase            (rebase),
      .run_middle        (run_middle),
      .run_done          (po.done),
      .charge            (charge),
      .run_next          (state_next == Run),
      .decide_next       (state_next == Decide),
      .arrival_select    (arrival_select),
      .arrival_lower     (arrival_lower),
      .arrival_cells     (arrival_cells),
      .walk_delta        (walk_delta),
      .credit_valid      (po.credit_valid),
      .credit_class      (po.credit_class),
      .credit_cells      (po.credit_cells),
      .occupancy         (occupancy),
      .in_flight         (in_flight),
      .total             (total),
      .excess            (excess),
      .over_headroom     (over_headroom),
      .flight_excess     (flight_excess),
      .flight_excess_late(flight_excess_late),
      .link_select_late  (link_select_late),
      .pop_select_late   (pop_select_late),
      .free_space        (free_space),
      .room              (room),
      .reach_next        (reach_next),
      .commit_fits       (commit_fits)
  );

  // The class of a request picks its sum as AND-OR, which keeps the sums apart
  // instead of one sum behind the class lookup
  space_t reach_pick;

  always_comb begin
    reach_pick = '0;
    for (int c = 0; c < NumClasses; c++) begin
      reach_pick = reach_pick | ({$bits(space_t) {lookup_select[c]}} & reach_next[c]);
    end
  end

  // Preparation in the cycle a request is taken. Nothing moves O in that cycle,
  // so what we take from the counters still holds in the decision.
  sum_t   need;
  sum_t   need_next;
  sum_t   over_reserve;
  sum_t   over_reserve_next;
  logic   lossless_fit;
  logic   total_fit;
  space_t reach;
  sum_t   fold_pop;
  sum_t   fold_pop_next;
  sum_t   fold_link;
  sum_t   fold_link_next;
  sum_t   fold_late;
  sum_t   fold_late_next;
  sum_t   fold_late_link;
  sum_t   fold_late_link_next;

  // s = n - min(n, max(0, R - O)), and O - R + n for the dynamic threshold.
  // Every class takes its own sums and the request's class picks one at the
  // end, which keeps the map lookup of the request beside the carry chains.
  logic   lossless_fit_next;

  always_comb begin
    sum_t cells;
    cells = sum_t'(adm.req_cells);
    need_next = '0;
    over_reserve_next = '0;
    lossless_fit_next = 1'b0;
    for (int k = 0; k < NumClasses; k++) begin
      sum_t class_excess;
      sum_t class_need;
      sum_t class_over;
      logic class_fit;
      class_excess = sum_t'(excess[k]);
      class_need = (class_excess < 0) ? cells + class_excess : cells;
      class_need = (class_need > 0) ? class_need : '0;
      class_over = cells + class_excess;
      class_fit = sum_t'(over_headroom[k]) + cells <= 0;
      need_next = need_next | ({$bits(sum_t) {lookup_select[k]}} & class_need);
      over_reserve_next = over_reserve_next | ({$bits(sum_t) {lookup_select[k]}} & class_over);
      lossless_fit_next = lossless_fit_next | (lookup_select[k] && class_fit);
    end
  end

  // A link or pop strobed now moves I after the sums sampled it, so we take its
  // change of F + E into the decision. Both on one class count as one change.
  // Every class works out its own changes from registers, and the strobes and
  // the request's classes only pick one at the end.
  always_comb begin
    fold_pop_next  = '0;
    fold_link_next = '0;
    for (int k = 0; k < NumClasses; k++) begin
      sum_t pop_alone;
      sum_t pop_with_link;
      sum_t link_alone;
      logic pop_here;
      logic link_here;
      pop_alone = positive_drop(sum_t'(flight_excess[k]), sum_t'(qstate.pop_cells), '0);
      pop_with_link = positive_drop(sum_t'(flight_excess[k]), sum_t'(qstate.pop_cells),
                                    sum_t'(qstate.link_cells));
      link_alone = positive_drop(sum_t'(flight_excess[k]), '0, sum_t'(qstate.link_cells));
      pop_here = pop_select[k] && lookup_lower[k];
      link_here = link_select[k] && lookup_lower[k];
      fold_pop_next = fold_pop_next | ({$bits(sum_t) {pop_here && link_select[k]}} & pop_with_link)
          | ({$bits(sum_t) {pop_here && !link_select[k]}} & pop_alone);
      fold_link_next = fold_link_next | ({$bits(sum_t) {link_here && !pop_select[k]}} & link_alone);
    end
  end

  // The links and pops strobed last cycle are in I but not yet in its late copy
  // that the kept terms came from, so we add back what they took from F + E.
  always_comb begin
    sum_t gap[NumClasses];
    for (int k = 0; k < NumClasses; k++) begin
      gap[k] = ((flight_excess_late[k] > 0) ? sum_t'(flight_excess_late[k]) : '0) -
          ((flight_excess[k] > 0) ? sum_t'(flight_excess[k]) : '0);
    end
    fold_late_next = '0;
    fold_late_link_next = '0;
    for (int k = 0; k < NumClasses; k++) begin
      if (pop_select_late[k] && lookup_lower[k]) begin
        fold_late_next = fold_late_next | gap[k];
      end
      if (link_select_late[k] && !pop_select_late[k] && lookup_lower[k]) begin
        fold_late_link_next = fold_late_link_next | gap[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need <= '0;
      over_reserve <= '0;
      lossless_fit <= 1'b0;
      total_fit <= 1'b0;
      reach <= '0;
      fold_pop <= '0;
      fold_link <= '0;
      fold_late <= '0;
      fold_late_link <= '0;
    end else begin
      need <= need_next;
      over_reserve <= over_reserve_next;
      lossless_fit <= lossless_fit_next;
      total_fit <= sum_t'(total) + sum_t'(adm.req_cells) - sum_t'(NumCells) <= 0;
      reach <= reach_pick;
      fold_pop <= fold_pop_next;
      fold_link <= fold_link_next;
      fold_late <= fold_late_next;
      fold_late_link <= fold_late_link_next;
    end
  end

  // Decision
  logic fits_free;
  logic fits_room;
  logic fits_reach;
  logic threshold_fit;
  logic decide_lossless_drop;
  sum_t shortfall;
  sum_t run_slack;
  logic pop_below;
  sum_t slack_after_pop;

  assign shortfall = need - sum_t'(free_space);
  assign run_slack = sum_t'(reach) + fold_pop + fold_link + fold_late + fold_late_link - need;
  assign fits_free = shortfall <= 0;
  assign fits_room = sum_t'(arrival_cells) - sum_t'(room) <= 0;
  assign fits_reach = run_slack >= 0;
  assign threshold_fit = limit_t'(over_reserve) - dynamic_limit(free_space, arrival_alpha) <= 0;

  always_comb begin
    decide_run = 1'b0;
    decide_lossless_drop = 1'b0;
    if (arrival_lossless) begin
      decide_admit = lossless_fit && total_fit;
      decide_lossless_drop = !lossless_fit;
    end else if (arrival_pushout) begin
      decide_admit = fits_free && total_fit;
      decide_run   = !fits_free && fits_reach;
    end else begin
      decide_admit = ((need == 0 && fits_room) || (fits_free && threshold_fit)) && total_fit;
    end
  end

  // Every pop below the arrival spends slack, lossless classes included. The
  // queues below the arrival are registered a cycle after the request is
  // taken, which is still ahead of any run, so the pop's queue indexes them
  // directly instead of going through the map.
  logic [NumQueues-1:0] queue_below;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_below <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        queue_below[q] <= |(queue_select[q] & arrival_below);
      end
    end
  end

  assign pop_below = qstate.pop_done && queue_below[qstate.pop_queue];
  // The pop's cells reach only the low bits of the slack, so the high bits
  // take the borrow out of them from a decrement made ahead
  localparam int unsigned SlackLowWidth = PktCellsWidth;

  logic [SlackLowWidth:0] slack_low_after;
  logic [$bits(sum_t)-SlackLowWidth-1:0] slack_high_less;

  assign slack_low_after = {1'b0, slack[SlackLowWidth-1:0]} - {1'b0, qstate.pop_cells};
  assign slack_high_less = slack[$bits(sum_t)-1:SlackLowWidth] - 1'b1;
  assign slack_after_pop = {
    slack_low_after[SlackLowWidth] ? slack_high_less : slack[$bits(sum_t)-1:SlackLowWidth],
    slack_low_after[SlackLowWidth-1:0]
  };

  // Control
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
      Drain: state_next = (writing == '0) ? Check : Drain;
      Check: state_next = Verdict;
      Verdict: state_next = commit_fits ? Guard : Idle;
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
      walk_guard <= 1'b0;
      arrival_queue <= '0;
      arrival_user_class <= '0;
      arrival_class <= '0;
      arrival_select <= '0;
      arrival_below <= '0;
      arrival_cells <= '0;
      arrival_pushout <= 1'b0;
      arrival_lossless <= 1'b0;
      arrival_alpha <= '0;
      admit_q <= 1'b0;
      lossless_drop_q <= 1'b0;
      start_q <= 1'b0;
      deficit_q <= '0;
      slack <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        queue_class[q] <= reset_queue_class(q);
        for (int k = 0; k < NumClasses; k++) begin
          queue_select[q][k] <= reset_queue_class(q) == class_t'(k);
        end
      end
      for (int k = 0; k < NumClasses; k++) begin
        pool[k] <= reset_pool(k);
      end
    end else begin
      state <= state_next;
      ready <= state_next == Idle && !(cfg.ing_pending && state != Settle && state != Verdict);
      applied_recently <= state == Settle || cfg.ing_refused;

      if (accept) begin
        arrival_queue <= adm.req_queue;
        arrival_user_class <= adm.req_class;
        arrival_class <= lookup_class;
        arrival_cells <= adm.req_cells;
        arrival_pushout <= lookup_pushout;
        arrival_lossless <= pool[lookup_class].lossless;
        arrival_alpha <= pool[lookup_class].alpha;
        for (int k = 0; k < NumClasses; k++) begin
          arrival_select[k] <= lookup_class == class_t'(k);
          arrival_below[k]  <= k < int'(lookup_class);
        end
      end

      start_q <= state == Decide && decide_run;
      if (state == Decide) begin
        admit_q <= decide_admit;
        lossless_drop_q <= decide_lossless_drop;
        deficit_q <= count_t'(shortfall);
        slack <= run_slack;
      end else if (state == Run && pop_below) begin
        slack <= slack_after_pop;
      end

      if (rebase) begin
        pool <= cfg.shadow_pool;
      end

      // Walk: one queue read per cycle, guarded from the cycle before the first
      walk_guard <= state_next == Guard || state_next == Walk;
      if (state == Walk) begin
        walk_queue  <= walk_queue + 1'b1;
        walk_select <= {walk_select[NumQueues-2:0], 1'b0};
      end else begin
        walk_queue  <= '0;
        walk_select <= NumQueues'(1);
      end
      if (walk_apply) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (walk_apply_select[q]) begin
            queue_class[q] <= walk_apply_class;
            for (int k = 0; k < NumClasses; k++) begin
              queue_select[q][k] <= walk_apply_class == class_t'(k);
            end
          end
        end
      end
    end
  end

  assign cfg.ing_refused = (state == Verdict) && !commit_fits;
  assign cfg.ing_applied = state == Settle;

  // Holds and pop slack, from the cycle a pushout request is taken
  logic early;

  assign early = accept && lookup_pushout;

  // Every link waits in the cycle a request is taken, whatever its class. The
  // class lookup of the request is too slow for the link grant of the queue
  // manager, and one cycle of waiting is within the link's window. A request
  // is taken only while we are idle, so the holds of a decision or run never
  // meet it, and neither hold waits for the lookup.
  logic hold_lower;

  assign hold_lower = (state == Decide && arrival_pushout) || state == Run;
  assign cls.link_hold = hold_lower ? arrival_lower : {NumClasses{accept}};
  assign cls.slack_active = early || hold_lower;
  // The arrival's class for the queue manager comes from its one-hot copy,
  // which carries far less load than the class register
  class_t arrival_class_copy;

  always_comb begin
    arrival_class_copy = '0;
    for (int k = 0; k < NumClasses; k++) begin
      arrival_class_copy = arrival_class_copy | (arrival_select[k] ? class_t'(k) : '0);
    end
  end

  assign cls.slack_class = accept ? lookup_class : arrival_class_copy;

  // The queue manager takes out the limited pop it strobes in the same cycle
  assign cls.slack_cells = (state == Run) ? (CountWidth + 1)'(slack) : '0;

  assign cls.walk_guard = walk_guard;
  assign cls.walk_queue = walk_queue;
  assign cls.queue_class = queue_class;
  assign cls.occupancy = occupancy;
  assign cls.in_flight = in_flight;
  assign cls.total = total;

  // Pushout. In the decision cycle pushout may offer its candidate at once. The
  // holds from the accept cycle keep the victim classes still at the end of it,
  // so the candidate it took from that cycle is the one this decision wants.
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
