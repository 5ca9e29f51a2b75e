// Class counters of admission, with the free space F, the room G beside the
// lossless promise and F + E(c) of every class. We move O, I and their
// differences against the pools by the same deltas, so these are plain sums of
// registered terms, one cycle behind the counters. The check of a COMMIT's
// lossless promise against the cells in use is here too.
module utm_admit_counters
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    utm_qstate_if.user  qstate,
    utm_credit_if.admit release_credit,
    utm_credit_if.admit discard_credit,

    // Pools in use, and the shadow pools that a rebase applies
    input class_pool_cfg_t pool       [NumClasses],
    input class_pool_cfg_t shadow_pool[NumClasses],

    // Map in use, one-hot, and the shadow map
    input logic   [NumClasses-1:0] queue_select[NumQueues],
    input class_t                  shadow_map  [NumQueues],

    // Class of the link and of the pop strobed now
    input logic [NumClasses-1:0] link_select,
    input logic [NumClasses-1:0] pop_select,

    // Admission control
    input logic                        accept,
    input logic                        check_sample,
    input logic                        check_sum,
    input logic                        rebase,
    input logic                        run_middle,
    input logic                        run_done,
    input logic                        charge,
    input logic                        run_next,
    input logic                        decide_next,
    input logic       [NumClasses-1:0] arrival_select,
    input logic       [NumClasses-1:0] arrival_lower,
    input pkt_cells_t                  arrival_cells,
    input excess_t                     walk_delta    [NumClasses],

    // Victims of a run
    input logic       credit_valid,
    input class_t     credit_class,
    input pkt_cells_t credit_cells,

    // Counters
    output count_t    occupancy         [NumClasses],
    output count_t    in_flight         [NumClasses],
    output count_t    total,
    output excess_t   excess            [NumClasses],
    output headroom_t over_headroom     [NumClasses],
    output excess_t   flight_excess     [NumClasses],
    output excess_t   flight_excess_late[NumClasses],

    // The link and pop classes a cycle late
    output logic [NumClasses-1:0] link_select_late,
    output logic [NumClasses-1:0] pop_select_late,

    // F, G, and F + E(c) of every class c a cycle ahead
    output space_t free_space,
    output space_t room,
    output space_t reach_next[NumClasses],

    // Verdict of the COMMIT check
    output logic commit_fits
);

  // NumCells less the sum of the claims, as carry-save stages of three terms into
  // two and one carry chain at the end. Synthesis would otherwise add the terms
  // one after another, which is a chain per term. Each claim enters as its
  // complement, and the ones that complete the negations join the constant.
  function automatic space_t space_left(count_t claim[NumClasses]);
    space_t level[NumClasses+1];
    space_t next[NumClasses+1];
    int count;
    int made;
    level[0] = space_t'(NumCells + NumClasses);
    for (int k = 0; k < NumClasses; k++) begin
      level[k+1] = ~space_t'(claim[k]);
    end
    count = NumClasses + 1;
    for (int stage = 0; stage < NumClasses; stage++) begin
      if (count > 2) begin
        made = 0;
        for (int i = 0; i < NumClasses + 1; i += 3) begin
          if (i + 2 < count) begin
            next[made] = level[i] ^ level[i+1] ^ level[i+2];
            next[made+1] = ((level[i] & level[i+1]) | (level[i] & level[i+2]) |
                            (level[i+1] & level[i+2])) << 1;
            made += 2;
          end else begin
            for (int j = i; j < count; j++) begin
              next[made] = level[j];
              made += 1;
            end
          end
        end
        level = next;
        count = made;
      end
    end
    return level[0] + level[1];
  endfunction

  // a + b as two half-width sums, the high half summed for both carries and
  // picked by the carry of the low half, which halves the carry chain
  localparam int unsigned SplitLow = $bits(sum_t) / 2;

  function automatic sum_t split_add(sum_t a, sum_t b);
    logic [SplitLow:0] low;
    logic [$bits(sum_t)-SplitLow-1:0] high;
    logic [$bits(sum_t)-SplitLow-1:0] high_carry;
    low = {1'b0, a[SplitLow-1:0]} + {1'b0, b[SplitLow-1:0]};
    high = a[$bits(sum_t)-1:SplitLow] + b[$bits(sum_t)-1:SplitLow];
    high_carry = a[$bits(sum_t)-1:SplitLow] + b[$bits(sum_t)-1:SplitLow] + 1'b1;
    return {low[SplitLow] ? high_carry : high, low[SplitLow-1:0]};
  endfunction

  // a + b - c - d - late_minus + late_plus, with the two late terms joining the
  // carry-save stages last, just ahead of the carry chain. Each subtrahend enters
  // as its complement, and the free low bits of the carry vectors take the ones
  // that complete them.
  function automatic sum_t late_sum(sum_t a, sum_t b, sum_t c, sum_t d, sum_t late_minus,
                                    sum_t late_plus);
    sum_t sum  [4];
    sum_t carry[4];
    sum[0] = a ^ b ^ ~c;
    carry[0] = ((a & b) | (a & ~c) | (b & ~c)) << 1 | sum_t'(1);
    sum[1] = sum[0] ^ carry[0] ^ ~d;
    carry[1] = ((sum[0] & carry[0]) | (sum[0] & ~d) | (carry[0] & ~d)) << 1 | sum_t'(1);
    sum[2] = sum[1] ^ carry[1] ^ ~late_minus;
    carry[2] = ((sum[1] & carry[1]) | (sum[1] & ~late_minus) | (carry[1] & ~late_minus)) << 1 |
        sum_t'(1);
    sum[3] = sum[2] ^ carry[2] ^ late_plus;
    carry[3] = ((sum[2] & carry[2]) | (sum[2] & late_plus) | (carry[2] & late_plus)) << 1;
    return split_add(sum[3], carry[3]);
  endfunction

  // Claims and what each class keeps. The claim of a class on the buffer is
  // max(O, R), with the headroom counted in R for a lossless class, and what it
  // keeps against an arrival that may evict from it is max(I, R). What it keeps
  // is taken from copies of I and I - R that see each link and pop a cycle late,
  // from registered operands, which keeps the class lookup of the strobes out of
  // those sums.
  count_t claimed[NumClasses];
  count_t kept[NumClasses];
  count_t in_flight_late[NumClasses];
  count_t reserved[NumClasses];
  count_t pending[NumClasses];
  count_t pending_total;

  // The same a cycle late
  pkt_cells_t link_cells_late;
  pkt_cells_t pop_cells_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_select_late <= '0;
      pop_select_late  <= '0;
    end else begin
      link_select_late <= link_select;
      pop_select_late  <= pop_select;
    end
    link_cells_late <= qstate.link_cells;
    pop_cells_late  <= qstate.pop_cells;
  end

  // Counter updates. Every credit waits in a pending count first, which is
  // applied in the next cycle unless a request is taken then or a decision or
  // run is open, and otherwise in the cycle that answers. The late strobes of a
  // run (a victim, and the end of the run with its charge and credits) only
  // pick between sums at the end, so no sum waits for them. One sum serves
  // every cycle but the middle of a run, which has its own, and a rebase has
  // its own too. The enables in front of the sums are registered, one copy per
  // class, to keep their fan-out small.
  count_t occupancy_next[NumClasses];
  count_t in_flight_next[NumClasses];
  count_t in_flight_late_next[NumClasses];
  excess_t flight_excess_late_next[NumClasses];
  excess_t excess_next[NumClasses];
  headroom_t over_headroom_next[NumClasses];
  excess_t flight_excess_next[NumClasses];
  count_t claimed_next[NumClasses];
  count_t kept_next[NumClasses];
  count_t pending_next[NumClasses];
  class_pool_cfg_t initial_pool[NumClasses];
  logic [NumClasses-1:0] charge_enable;
  logic [NumClasses-1:0] victim_enable;
  logic [NumClasses-1:0] apply_enable;
  logic [NumClasses-1:0] charge_now;
  logic [NumClasses-1:0] charge_at_end;
  logic [NumClasses-1:0] apply_now;
  logic [NumClasses-1:0] apply_at_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_enable <= '0;
      charge_now    <= '0;
      charge_at_end <= '0;
      apply_now     <= '0;
      apply_at_end  <= '0;
      victim_enable <= '0;
      apply_enable  <= '0;
    end else begin
      for (int k = 0; k < NumClasses; k++) begin
        charge_enable[k] <= arrival_select[k] && charge;
        // Each copy depends on its own class, which also keeps synthesis from
        // merging the copies back into one register
        victim_enable[k] <= run_next && arrival_lower[k];
        apply_enable[k]  <= !decide_next && pending_next[k] != '0;
        // The same split by whether a run goes on, which holds both until it ends
        charge_now[k]    <= arrival_select[k] && charge && !run_next;
        charge_at_end[k] <= arrival_select[k] && charge && run_next;
        apply_now[k]     <= !decide_next && pending_next[k] != '0 && !run_next;
        apply_at_end[k]  <= !decide_next && pending_next[k] != '0 && run_next;
      end
    end
  end

  // Change of I by a link (falls), a pop (rises) or both, by strobes bits
  sum_t change[4];

  assign change[0] = '0;
  assign change[1] = -sum_t'(qstate.link_cells);
  assign change[2] = sum_t'(qstate.pop_cells);
  assign change[3] = sum_t'(qstate.pop_cells) - sum_t'(qstate.link_cells);

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      count_t charged;
      excess_t own;
      count_t victim;
      count_t applied;
      count_t credited;
      count_t linked_late;
      count_t popped_late;
      count_t reserve_new;
      count_t headroom_new;
      count_t reserved_new;
      logic apply;
      count_t occupancy_step;
      count_t occupancy_victim;
      count_t in_flight_sum;
      sum_t strobe_change;
      sum_t charged_held;
      sum_t applied_held;
      excess_t excess_step;
      excess_t excess_victim;
      excess_t excess_rebase;
      headroom_t over_headroom_step;
      headroom_t over_headroom_victim;
      headroom_t over_headroom_rebase;
      excess_t flight_excess_sum;
      count_t in_flight_late_step;
      count_t in_flight_late_wait;
      excess_t flight_excess_late_step;
      excess_t flight_excess_late_wait;
      excess_t flight_excess_late_rebase;
      logic pick_wait;
      logic pick_step;
      logic pick_rebase;
      logic pick_victim;
      logic pick_hold;
      logic claim_lossless;
      count_t claim_reserve;
      count_t keep_reserve;

      initial_pool[k] = reset_pool(k);

      // Operands. A walk step never meets a charge, so they share one.
      charged = charge_enable[k] ? count_t'(arrival_cells) : '0;
      own = excess_t'(charged) | walk_delta[k];
      victim = (victim_enable[k] && credit_class == class_t'(k)) ? count_t'(credit_cells) : '0;
      apply = apply_enable[k] && !accept;
      applied = apply_enable[k] ? pending[k] : '0;
      credited = ((release_credit.valid && release_credit.klass == class_t'(k)) ?
                  count_t'(release_credit.cells) : '0) +
          ((discard_credit.valid && discard_credit.klass == class_t'(k)) ?
           count_t'(discard_credit.cells) : '0);
      linked_late = link_select_late[k] ? count_t'(link_cells_late) : '0;
      popped_late = pop_select_late[k] ? count_t'(pop_cells_late) : '0;

      // A request taken holds the credits and moves nothing else but I, so it
      // picks the sums of the middle of a run.
      pick_wait = run_middle || accept;
      pick_step = !rebase && !pick_wait;
      pick_rebase = rebase;
      pick_victim = run_middle && credit_valid;
      pick_hold = pick_wait && !pick_victim;

      // Any cycle but the middle of a run
      occupancy_step = occupancy[k] + count_t'(own) - victim - applied;
      excess_step = excess[k] + own - excess_t'(victim) - excess_t'(applied);
      over_headroom_step = over_headroom[k] + headroom_t'(own) - headroom_t'(victim) -
          headroom_t'(applied);
      // The charge and the credits move I unless a request is taken or a run
      // goes on. A charge never meets a request, and the end of a run reaches
      // only the enables that were set for it, to keep its load small.
      charged_held = (charge_now[k] || (charge_at_end[k] && run_done)) ? sum_t'(arrival_cells) : '0;
      applied_held = ((apply_now[k] && !accept) || (apply_at_end[k] && run_done)) ?
          sum_t'(pending[k]) : '0;

      // I moves by the link and pop strobed now, as one operand picked from
      // three changes summed ahead for every class, which joins the sums last
      strobe_change = '0;
      for (int strobes = 1; strobes < 4; strobes++) begin
        strobe_change = strobe_change |
            ({$bits(sum_t) {(link_select[k] == strobes[0]) && (pop_select[k] == strobes[1])}} &
             change[strobes]);
      end
      in_flight_sum = count_t
          '(late_sum(sum_t'(in_flight[k]), charged_held, applied_held, '0, '0, strobe_change));
      flight_excess_sum = excess_t'(late_sum(
        rebase ? sum_t'(in_flight[k]) : sum_t'(flight_excess[k]),
        charged_held,
        applied_held,
        rebase ? sum_t'(shadow_pool[k].reserve) : '0,
        '0,
        strobe_change
      ));
      in_flight_late_step = in_flight_late[k] + charged - applied - linked_late + popped_late;
      flight_excess_late_step = flight_excess_late[k] + excess_t'(charged) - excess_t'(applied) -
          excess_t'(linked_late) + excess_t'(popped_late);

      // The middle of a run: its victims, with every credit held
      occupancy_victim = occupancy[k] - victim;
      excess_victim = excess[k] - excess_t'(victim);
      over_headroom_victim = over_headroom[k] - headroom_t'(victim);
      in_flight_late_wait = in_flight_late[k] - linked_late + popped_late;
      flight_excess_late_wait = flight_excess_late[k] - excess_t'(linked_late) +
          excess_t'(popped_late);

      // A rebase restarts the differences from O and I against the new pools
      reserve_new = shadow_pool[k].reserve;
      headroom_new = shadow_pool[k].headroom;
      reserved_new = reserve_new + (shadow_pool[k].lossless ? headroom_new : '0);
      excess_rebase = excess_t'(occupancy[k]) - excess_t'(reserve_new) - excess_t'(applied);
      over_headroom_rebase = headroom_t'(occupancy[k]) - headroom_t'(reserve_new) -
          headroom_t'(headroom_new) - headroom_t'(applied);
      flight_excess_late_rebase = excess_t'(in_flight_late[k]) - excess_t'(reserve_new) -
          excess_t'(applied) - excess_t'(linked_late) + excess_t'(popped_late);

      // Picks. They are written as AND-OR so that synthesis keeps every sum
      // whole and the picks behind them, rather than moving the late selects in
      // front of one shared sum.
      occupancy_next[k] = ({CountWidth{pick_step || rebase}} & occupancy_step) |
          ({CountWidth{pick_victim}} & occupancy_victim) |
          ({CountWidth{pick_hold}} & occupancy[k]);
      excess_next[k] = ({(CountWidth + 1) {pick_step}} & excess_step) |
          ({(CountWidth + 1) {pick_rebase}} & excess_rebase) |
          ({(CountWidth + 1) {pick_victim}} & excess_victim) |
          ({(CountWidth + 1) {pick_hold}} & excess[k]);
      over_headroom_next[k] = ({(CountWidth + 2) {pick_step}} & over_headroom_step) |
          ({(CountWidth + 2) {pick_rebase}} & over_headroom_rebase) |
          ({(CountWidth + 2) {pick_victim}} & over_headroom_victim) |
          ({(CountWidth + 2) {pick_hold}} & over_headroom[k]);
      in_flight_next[k] = in_flight_sum;
      flight_excess_next[k] = flight_excess_sum;
      in_flight_late_next[k] = ({CountWidth{!pick_wait}} & in_flight_late_step) |
          ({CountWidth{pick_wait}} & in_flight_late_wait);
      flight_excess_late_next[k] = ({(CountWidth + 1) {pick_step}} & flight_excess_late_step) |
          ({(CountWidth + 1) {pick_rebase}} & flight_excess_late_rebase) |
          ({(CountWidth + 1) {pick_wait}} & flight_excess_late_wait);
      pending_next[k] = (apply && !run_middle) ? credited : pending[k] + credited;

      // Claims follow the counters, with the new pools in a rebase
      claim_lossless = rebase ? shadow_pool[k].lossless : pool[k].lossless;
      claim_reserve = rebase ? reserved_new : reserved[k];
      keep_reserve = rebase ? reserve_new : pool[k].reserve;
      if (claim_lossless) begin
        claimed_next[k] = (over_headroom_next[k] < 0) ? claim_reserve : occupancy_next[k];
        kept_next[k] = claimed_next[k];
      end else begin
        claimed_next[k] = (excess_next[k] < 0) ? claim_reserve : occupancy_next[k];
        kept_next[k] = (flight_excess_late_next[k] < 0) ? keep_reserve : in_flight_late_next[k];
      end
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
        in_flight_late[k] <= '0;
        flight_excess_late[k] <= -excess_t'(initial_pool[k].reserve);
        reserved[k] <= initial_pool[k].reserve +
            (initial_pool[k].lossless ? initial_pool[k].headroom : '0);
        claimed[k] <= initial_pool[k].reserve +
            (initial_pool[k].lossless ? initial_pool[k].headroom : '0);
        kept[k] <= initial_pool[k].reserve +
            (initial_pool[k].lossless ? initial_pool[k].headroom : '0);
      end
    end else begin
      occupancy <= occupancy_next;
      in_flight <= in_flight_next;
      excess <= excess_next;
      over_headroom <= over_headroom_next;
      flight_excess <= flight_excess_next;
      in_flight_late <= in_flight_late_next;
      flight_excess_late <= flight_excess_late_next;
      claimed <= claimed_next;
      kept <= kept_next;
      pending <= pending_next;
      if (rebase) begin
        for (int k = 0; k < NumClasses; k++) begin
          reserved[k] <= shadow_pool[k].reserve +
              (shadow_pool[k].lossless ? shadow_pool[k].headroom : '0);
        end
      end
    end
  end

  // Total occupancy, summed the same ways
  logic total_charge_enable;
  logic total_victim_enable;
  logic total_apply_enable;

  always_ff @(posedge clk) begin
    count_t charged;
    count_t victim;
    count_t applied;
    count_t credited;
    logic   apply;
    if (!rst_n) begin
      total <= '0;
      pending_total <= '0;
      total_charge_enable <= 1'b0;
      total_victim_enable <= 1'b0;
      total_apply_enable <= 1'b0;
    end else begin
      total_charge_enable <= charge;
      total_victim_enable <= run_next;
      total_apply_enable  <= !decide_next;

      charged = total_charge_enable ? count_t'(arrival_cells) : '0;
      victim = total_victim_enable ? count_t'(credit_cells) : '0;
      apply = total_apply_enable && !accept;
      applied = total_apply_enable ? pending_total : '0;
      credited = (release_credit.valid ? count_t'(release_credit.cells) : '0) +
          (discard_credit.valid ? count_t'(discard_credit.cells) : '0);
      if (!run_middle && !accept) begin
        total <= total + charged - victim - applied;
        pending_total <= apply ? credited : pending_total + credited;
      end else begin
        if (run_middle && credit_valid) begin
          total <= total - victim;
        end
        pending_total <= pending_total + credited;
      end
    end
  end

  // F and F + E(c), one cycle behind the counters. E's term of class k is
  // max(O, R) - max(I, R), so F + E(c) takes what each class below c keeps in
  // place of what it claims.
  space_t free_space_next;

  always_comb begin
    free_space_next = space_left(claimed);
    for (int c = 0; c < NumClasses; c++) begin
      count_t claim[NumClasses];
      for (int k = 0; k < NumClasses; k++) begin
        claim[k] = (k < c) ? kept[k] : claimed[k];
      end
      reach_next[c] = space_left(claim);
    end
  end

  // G takes O in place of the claim of every class that is not lossless
  space_t room_next;

  always_comb begin
    count_t room_claim[NumClasses];
    for (int k = 0; k < NumClasses; k++) begin
      room_claim[k] = pool[k].lossless ? claimed[k] : occupancy[k];
    end
    room_next = space_left(room_claim);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_space <= '0;
      room <= '0;
    end else begin
      free_space <= free_space_next;
      room <= room_next;
    end
  end

  // COMMIT check: T plus what every lossless class of the shadow still lacks
  // of R + H must fit in the buffer. A class that the shadow map takes a queue
  // with linked cells from counts only I, since the walk may move all of its
  // linked cells away. Every link is in the counters when admission samples
  // them, and a release or pop after that only lowers what the walk can add.
  localparam int unsigned PromiseWidth = CountWidth + 1;
  localparam int unsigned CheckWidth = PromiseWidth + ClassWidth + 2;

  typedef logic [PromiseWidth-1:0] promise_t;
  typedef logic signed [CheckWidth-1:0] check_t;

  // NumCells - T - the sum of what is lacking, carry-save as in space_left
  function automatic check_t check_margin(count_t used, promise_t lacking[NumClasses]);
    check_t level[NumClasses+2];
    check_t next[NumClasses+2];
    int count;
    int made;
    level[0] = check_t'(NumCells + NumClasses + 1);
    level[1] = ~check_t'(used);
    for (int k = 0; k < NumClasses; k++) begin
      level[k+2] = ~check_t'(lacking[k]);
    end
    count = NumClasses + 2;
    for (int stage = 0; stage < NumClasses; stage++) begin
      if (count > 2) begin
        made = 0;
        for (int i = 0; i < NumClasses + 2; i += 3) begin
          if (i + 2 < count) begin
            next[made] = level[i] ^ level[i+1] ^ level[i+2];
            next[made+1] = ((level[i] & level[i+1]) | (level[i] & level[i+2]) |
                            (level[i+1] & level[i+2])) << 1;
            made += 2;
          end else begin
            for (int j = i; j < count; j++) begin
              next[made] = level[j];
              made += 1;
            end
          end
        end
        level = next;
        count = made;
      end
    end
    return level[0] + level[1];
  endfunction

  logic [NumClasses-1:0] moving;
  promise_t lacking_next[NumClasses];
  promise_t lacking[NumClasses];
  count_t total_sampled;

  always_comb begin
    moving = '0;
    for (int q = 0; q < NumQueues; q++) begin
      for (int k = 0; k < NumClasses; k++) begin
        moving[k] = moving[k] | (queue_select[q][k] && shadow_map[q] != class_t'(k) &&
                                 qstate.cell_count[q] != '0);
      end
    end
    for (int k = 0; k < NumClasses; k++) begin
      sum_t base;
      sum_t lack;
      base = moving[k] ? sum_t'(in_flight[k]) : sum_t'(occupancy[k]);
      lack = sum_t'(shadow_pool[k].reserve) + sum_t'(shadow_pool[k].headroom) - base;
      lacking_next[k] = (shadow_pool[k].lossless && lack > 0) ? promise_t'(lack) : '0;
    end
  end

  // Sample in the last cycle of the drain, sum in the next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_sampled <= '0;
      commit_fits   <= 1'b0;
      for (int k = 0; k < NumClasses; k++) begin
        lacking[k] <= '0;
      end
    end else begin
      if (check_sample) begin
        total_sampled <= total;
        lacking <= lacking_next;
      end
      if (check_sum) begin
        commit_fits <= check_margin(total_sampled, lacking) >= 0;
      end
    end
  end

endmodule
