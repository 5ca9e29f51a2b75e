// Checker of admission: request handshake, class counters, holds, runs, the
// COMMIT check and the walk guard
module utm_admit_sva
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input queue_t req_queue,
    input class_t req_class,
    input pkt_cells_t req_cells,
    input logic resp_valid,
    input logic resp_admit,
    input count_t occupancy[NumClasses],
    input count_t in_flight[NumClasses],
    input count_t total,
    input class_t queue_class[NumQueues],
    input count_t cell_count[NumQueues],
    input class_pool_cfg_t pool[NumClasses],
    input space_t room,
    input logic ing_pending,
    input logic ing_taken,
    input logic ing_refused,
    input logic ing_applied,
    input class_pool_cfg_t shadow_pool[NumClasses],
    input class_t shadow_map[NumQueues],
    input logic draining,
    input count_t writing,
    input logic [NumClasses-1:0] link_hold,
    input logic slack_active,
    input class_t slack_class,
    input logic deciding,
    input logic running,
    input sum_t slack,
    input logic early,
    input logic accept,
    input logic arrival_pushout,
    input class_t arrival_class,
    input pkt_cells_t arrival_cells,
    input logic credit_valid,
    input class_t credit_class,
    input pkt_cells_t credit_cells,
    input logic run_done,
    input logic decide,
    input logic start,
    input logic [NumClasses-1:0] victim_classes,
    input logic link_done,
    input queue_t link_queue,
    input logic pop_done,
    input queue_t pop_queue,
    input logic unlink_done,
    input logic guarding,
    input logic walking,
    input logic walk_guard,
    input queue_t walk_queue,
    input logic [PauseWidth-1:0] pause_tx
);

  // Request handshake
  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= 1'b0;
    else if (req_valid && req_ready) outstanding <= 1'b1;
    else if (resp_valid) outstanding <= 1'b0;
  end

  a_answer_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> outstanding);
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !req_ready);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid && !req_ready |=> req_valid && $stable(
      req_queue
  ) && $stable(
      req_class
  ) && $stable(
      req_cells
  ));

  // Counters stay in range and T is their sum
  logic [CountWidth+NumClasses-1:0] occupancy_sum;
  logic [NumClasses-1:0] in_range;

  always_comb begin
    occupancy_sum = '0;
    for (int k = 0; k < NumClasses; k++) begin
      occupancy_sum += (CountWidth + NumClasses)'(occupancy[k]);
      in_range[k] = occupancy[k] <= count_t'(NumCells) && in_flight[k] <= occupancy[k];
    end
  end

  a_counters_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) &in_range);
  a_total_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   occupancy_sum == (CountWidth + NumClasses)'(total));

  // O = linked + I, with the queue registers of the cycle before
  count_t cell_count_q[NumQueues];
  logic counted;
  logic [NumClasses-1:0] balanced;

  always_ff @(posedge clk) begin
    cell_count_q <= cell_count;
    counted <= rst_n;
  end

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      logic [CountWidth+QueueWidth-1:0] linked;
      linked = '0;
      for (int q = 0; q < NumQueues; q++) begin
        if (queue_class[q] == class_t'(k)) linked += (CountWidth + QueueWidth)'(cell_count_q[q]);
      end
      balanced[k] = (CountWidth + QueueWidth)'(occupancy[k]) ==
          linked + (CountWidth + QueueWidth)'(in_flight[k]);
    end
  end

  a_occupancy_balance :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> &balanced);

  // Holds and slack only for a pushout arrival, never on a lossless class or at or above it
  logic [NumClasses-1:0] allowed_hold;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      allowed_hold[k] = k < int'(slack_class) && !pool[k].lossless;
    end
  end

  // Every link waits in the cycle a request is taken
  a_hold_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (link_hold != '0 || slack_active) |->
                   accept || (deciding && arrival_pushout) || running);
  a_hold_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> &link_hold);
  a_hold_classes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept || ((link_hold & ~allowed_hold) == '0 &&
                              (link_hold == '0 || slack_active)));
  a_slack_early :
  assert property (@(posedge clk) disable iff (!rst_n) slack_active && accept |-> early);

  // Victims: only lower classes that are not lossless, and the run stops once s <= F
  logic signed [CountWidth+5:0] free_after;
  logic signed [CountWidth+5:0] need;

  always_comb begin
    free_after = (CountWidth + 6)'(NumCells);
    for (int k = 0; k < NumClasses; k++) begin
      logic signed [CountWidth+5:0] held;
      logic signed [CountWidth+5:0] claim;
      held = (CountWidth + 6)'(occupancy[k]);
      if (credit_valid && credit_class == class_t'(k)) held -= (CountWidth + 6)'(credit_cells);
      claim = (CountWidth + 6)'(pool[k].reserve);
      if (pool[k].lossless) claim += (CountWidth + 6)'(pool[k].headroom);
      free_after -= held > claim ? held : claim;
    end
    need = (CountWidth + 6)'(arrival_cells);
    if (occupancy[arrival_class] < pool[arrival_class].reserve) begin
      logic signed [CountWidth+5:0] room;
      room = (CountWidth + 6)'(pool[arrival_class].reserve) -
          (CountWidth + 6)'(occupancy[arrival_class]);
      need = need > room ? need - room : '0;
    end
  end

  a_victim_class :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_valid |-> running && credit_class < arrival_class &&
                   !pool[credit_class].lossless);
  a_run_stops_when_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_valid |-> (run_done == (need <= free_after)));
  a_done_with_victim :
  assert property (@(posedge clk) disable iff (!rst_n) run_done |-> credit_valid);

  // The answer of a run admits only once the shortfall is gone, s <= F with the
  // last victim returned
  a_run_answer_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && resp_admit && running |-> need <= free_after);

  // Pushout may offer its candidate in the decision cycle because nothing moved
  // the victim classes at the end of the accept cycle: no queue operation on
  // them is strobed now and their occupancy is as it was.
  count_t occupancy_q[NumClasses];
  logic [NumClasses-1:0] view_still;

  always_ff @(posedge clk) begin
    occupancy_q <= occupancy;
  end

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      view_still[k] = !victim_classes[k] || (occupancy[k] == occupancy_q[k] &&
          !(link_done && queue_class[link_queue] == class_t'(k)) &&
          !(pop_done && queue_class[pop_queue] == class_t'(k)));
    end
  end

  a_decide_pushout :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide |-> deciding && arrival_pushout && victim_classes == allowed_hold);
  a_decide_view_still :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> &view_still && !unlink_done);

  // The fit rule of a pushout arrival. The cycle after its decision starts a
  // run or answers, and the arrival is refused exactly when the free space F
  // and the evictable space E(c) of the decision cycle are less than its need
  // s. A refusal starts no run, so the speculative unlink is not confirmed.
  logic signed [CountWidth+5:0] margin;
  logic decide_fits;
  logic started;

  always_comb begin
    logic signed [CountWidth+5:0] room;
    margin = (CountWidth + 6)'(NumCells);
    for (int k = 0; k < NumClasses; k++) begin
      logic signed [CountWidth+5:0] held;
      logic signed [CountWidth+5:0] moving;
      logic signed [CountWidth+5:0] claim;
      logic signed [CountWidth+5:0] reserve;
      held = (CountWidth + 6)'(occupancy[k]);
      moving = (CountWidth + 6)'(in_flight[k]);
      reserve = (CountWidth + 6)'(pool[k].reserve);
      claim = reserve;
      if (pool[k].lossless) claim += (CountWidth + 6)'(pool[k].headroom);
      margin -= held > claim ? held : claim;
      if (k < int'(arrival_class) && !pool[k].lossless) begin
        margin += (held > reserve ? held - reserve : '0) - (moving > reserve ? moving - reserve : '0);
      end
    end
    room = (CountWidth + 6)'(pool[arrival_class].reserve) -
        (CountWidth + 6)'(occupancy[arrival_class]);
    margin -= (CountWidth + 6)'(arrival_cells);
    if (room > 0)
      margin += room < (CountWidth + 6)'(arrival_cells) ? room : (CountWidth + 6)'(arrival_cells);
  end

  always_ff @(posedge clk) begin
    decide_fits <= margin >= 0;
    if (!rst_n || accept) started <= 1'b0;
    else if (start) started <= 1'b1;
  end

  a_decide_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide |=> resp_valid != start && (start || resp_admit) == decide_fits);
  a_start_after_decide :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> $past(decide));
  a_refusal_starts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_valid && !resp_admit |-> !start && !started);
  a_run_victim_classes :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> victim_classes == allowed_hold);

  // Walk guard: up in the cycle before the first step and in every step, and
  // never otherwise. A queue's class changes at the end of the cycle after the
  // step that reads it, so the guard must have named that queue in the step and
  // covered it in the cycle before, which keeps every pop of it away from the
  // two cycles whose stage would meet the move. A pop strobe therefore finds its
  // queue in the class of its stage cycle.
  logic [2:0] guard_history;
  queue_t guard_queue_history[3];
  class_t queue_class_q[NumQueues];
  logic [NumQueues-1:0] change_guarded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_history <= '0;
    end else begin
      guard_history <= {guard_history[1:0], walk_guard};
    end
    guard_queue_history[0] <= walk_queue;
    guard_queue_history[1] <= guard_queue_history[0];
    guard_queue_history[2] <= guard_queue_history[1];
    queue_class_q <= queue_class;
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      change_guarded[q] = queue_class[q] == queue_class_q[q] ||
          (guard_history[1] && guard_queue_history[1] == queue_t'(q) && guard_history[2] &&
           (guard_queue_history[2] == queue_t'(q) ||
            queue_t'(guard_queue_history[2] + 1'b1) == queue_t'(q)));
    end
  end

  a_guard_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_guard == (guarding || walking));
  a_guard_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) guarding |-> walk_queue == '0);
  a_guard_before_change :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> &change_guarded);
  a_pop_class_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counted && pop_done |-> queue_class[pop_queue] == queue_class_q[pop_queue]);

  // The pop slack of a run stays within the buffer
  a_run_slack_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   running |-> slack >= 0 && slack <= sum_t'(NumCells));

  // Pause only for lossless classes
  logic [PauseWidth-1:0] pause_allowed;

  always_ff @(posedge clk) begin
    pause_allowed <= '0;
    for (int k = 0; k < NumClasses; k++) pause_allowed[k] <= pool[k].lossless;
  end

  a_pause_lossless :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> (pause_tx & ~pause_allowed) == '0);

  // Room beside the lossless promise, G = NumCells - sum of max(O, R + H) over
  // lossless classes - sum of O over the others. Admission's copy is a cycle
  // behind the counters.
  logic signed [CountWidth+5:0] room_seen;
  logic signed [CountWidth+5:0] room_seen_q;

  always_comb begin
    room_seen = (CountWidth + 6)'(NumCells);
    for (int k = 0; k < NumClasses; k++) begin
      logic signed [CountWidth+5:0] held;
      logic signed [CountWidth+5:0] promise;
      held = (CountWidth + 6)'(occupancy[k]);
      promise = (CountWidth + 6)'(pool[k].reserve) + (CountWidth + 6)'(pool[k].headroom);
      room_seen -= (pool[k].lossless && promise > held) ? promise : held;
    end
  end

  always_ff @(posedge clk) begin
    room_seen_q <= room_seen;
  end

  a_room_positive :
  assert property (@(posedge clk) disable iff (!rst_n) room >= 0 && room_seen >= 0);
  a_room_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counted |-> (CountWidth + 6)'(room) == room_seen_q);

  // A lossless arrival within R + H passes the total check and is admitted
  class_t request_class;
  logic   request_within;

  always_comb begin
    request_class = queue_class[req_queue];
    request_within = (CountWidth + 6)'(occupancy[request_class]) + (CountWidth + 6)'(req_cells) <=
        (CountWidth + 6)'(pool[request_class].reserve) +
        (CountWidth + 6)'(pool[request_class].headroom);
  end

  a_lossless_backstop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && pool[request_class].lossless && request_within |->
                   (CountWidth + 6)'(total) + (CountWidth + 6)'(req_cells) <=
                   (CountWidth + 6)'(NumCells));
  a_lossless_admitted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept && pool[request_class].lossless && request_within |->
                   ##2 resp_valid && resp_admit);

  // COMMIT check, recomputed from the counters, the map and the shadow: T plus
  // what each lossless class of the shadow lacks of R + H beside B must fit,
  // where B is I for a class that the shadow map takes a queue with linked
  // cells from, and O otherwise
  localparam int unsigned CheckCycles = 2;

  logic signed [CountWidth+5:0] commit_need;
  logic commit_over;

  always_comb begin
    logic [NumClasses-1:0] moving;
    moving = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (shadow_map[q] != queue_class[q] && cell_count[q] != '0) moving[queue_class[q]] = 1'b1;
    end
    commit_need = (CountWidth + 6)'(total);
    for (int k = 0; k < NumClasses; k++) begin
      logic signed [CountWidth+5:0] base;
      logic signed [CountWidth+5:0] promise;
      base = (CountWidth + 6)'(moving[k] ? in_flight[k] : occupancy[k]);
      promise = (CountWidth + 6)'(shadow_pool[k].reserve) +
          (CountWidth + 6)'(shadow_pool[k].headroom);
      if (shadow_pool[k].lossless && promise > base) commit_need += promise - base;
    end
    commit_over = commit_need > (CountWidth + 6)'(NumCells);
  end

  // An apply opens when admission starts to drain and ends with its refusal or
  // its settle cycle. No request is taken meanwhile, and the pools are taken
  // at most once.
  logic apply_open;
  logic apply_open_q;
  logic taken_seen;

  assign apply_open = draining || apply_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_open_q <= 1'b0;
      taken_seen   <= 1'b0;
    end else begin
      apply_open_q <= apply_open && !ing_refused && !ing_applied;
      if (ing_taken) taken_seen <= 1'b1;
      else if (ing_applied) taken_seen <= 1'b0;
    end
  end

  a_verdict_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_taken && ing_refused));
  a_verdict_in_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ing_taken || ing_refused |-> apply_open && ing_pending && !taken_seen);
  a_applied_after_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ing_applied |-> taken_seen && !ing_taken);
  a_no_request_in_apply :
  assert property (@(posedge clk) disable iff (!rst_n) apply_open |-> !accept);
  a_verdict_after_links :
  assert property (@(posedge clk) disable iff (!rst_n) ing_taken || ing_refused |-> $past(
      draining && writing == '0, CheckCycles
  ));
  a_refused_when_over :
  assert property (@(posedge clk) disable iff (!rst_n) ing_refused |-> $past(
      commit_over, CheckCycles
  ));
  a_taken_when_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ing_taken |-> !$past(
      commit_over, CheckCycles
  ));

endmodule

bind utm_admit utm_admit_sva u_admit_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (adm.req_valid),
    .req_ready      (adm.req_ready),
    .req_queue      (adm.req_queue),
    .req_class      (adm.req_class),
    .req_cells      (adm.req_cells),
    .resp_valid     (adm.resp_valid),
    .resp_admit     (adm.resp_admit),
    .occupancy      (occupancy),
    .in_flight      (in_flight),
    .total          (total),
    .queue_class    (queue_class),
    .cell_count     (qstate.cell_count),
    .pool           (pool),
    .room           (room),
    .ing_pending    (cfg.ing_pending),
    .ing_taken      (rebase),
    .ing_refused    (cfg.ing_refused),
    .ing_applied    (cfg.ing_applied),
    .shadow_pool    (cfg.shadow_pool),
    .shadow_map     (cfg.shadow_map),
    .draining       (state == Drain),
    .writing        (writing),
    .link_hold      (cls.link_hold),
    .slack_active   (cls.slack_active),
    .slack_class    (cls.slack_class),
    .deciding       (state == Decide),
    .running        (state == Run),
    .slack          (slack),
    .early          (early),
    .accept         (accept),
    .arrival_pushout(arrival_pushout),
    .arrival_class  (arrival_class),
    .arrival_cells  (arrival_cells),
    .credit_valid   (po.credit_valid),
    .credit_class   (po.credit_class),
    .credit_cells   (po.credit_cells),
    .run_done       (po.done),
    .decide         (po.decide),
    .start          (po.start),
    .victim_classes (po.victim_classes),
    .link_done      (qstate.link_done),
    .link_queue     (qstate.link_queue),
    .pop_done       (qstate.pop_done),
    .pop_queue      (qstate.pop_queue),
    .unlink_done    (qstate.unlink_done),
    .guarding       (state == Guard),
    .walking        (state == Walk),
    .walk_guard     (cls.walk_guard),
    .walk_queue     (cls.walk_queue),
    .pause_tx       (pause_tx)
);
