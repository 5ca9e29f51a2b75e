// Fit run harness: pushout alone, with free stand-ins for admission and the queue manager
module utm_fit_pushout_top
  import utm_pkg::*;
  import utm_ghost_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admission stand-in: requests, decisions, shortfalls and class figures
    input logic                     accept,
    input logic                     run_start,
    input count_t                   run_deficit,
    input logic    [NumClasses-1:0] lower_classes,
    input logic                     move,
    input excess_t [NumClasses-1:0] new_excess,
    input class_t  [ NumQueues-1:0] new_map,

    // Queue manager stand-in
    input logic                   unlink_ready,
    input logic                   unlink_take,
    input cell_t                  victim_first,
    input cell_t                  victim_last,
    input len_t                   victim_length,
    input logic   [NumQueues-1:0] nonempty,
    input cell_t                  tail         [NumQueues],
    input len_t                   tail_length  [NumQueues],
    input count_t                 pkt_count    [NumQueues],

    // Buffer manager
    input logic splice_ready
);

  utm_po_if po ();
  utm_unlink_if unlink ();
  utm_splice_if splice ();
  utm_qstate_if qstate ();
  utm_class_if cls ();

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

  // Admission stand-in. A pushout request is taken in an idle cycle and decided
  // in the next, and the cycle after that starts a run or answers at once. A
  // run lasts until pushout is done. The map and the class figures may change
  // only where admission moves them outside a request: not from the cycle a
  // request is taken until its answer, except that a victim's credit leaves its
  // class at once.
  typedef enum logic [1:0] {
    AdmitIdle,
    AdmitDecide,
    AdmitAnswer,
    AdmitRun
  } admit_state_e;

  admit_state_e admit_state;
  logic [NumClasses-1:0] victim_classes;
  count_t deficit;
  excess_t [NumClasses-1:0] excess;
  class_t [NumQueues-1:0] map;
  logic running;

  assign running = admit_state == AdmitRun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_state <= AdmitIdle;
      victim_classes <= '0;
    end else begin
      unique case (admit_state)
        AdmitIdle: begin
          if (accept) begin
            admit_state <= AdmitDecide;
            victim_classes <= lower_classes;
          end
        end
        AdmitDecide: admit_state <= run_start ? AdmitRun : AdmitAnswer;
        AdmitAnswer: admit_state <= AdmitIdle;
        AdmitRun: begin
          if (po.done) begin
            admit_state <= AdmitIdle;
          end
        end
        default: admit_state <= AdmitIdle;
      endcase
    end
  end

  // The shortfall handed over with the start is positive
  logic start_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_now <= 1'b0;
    end else begin
      start_now <= (admit_state == AdmitDecide) && run_start;
    end
    if ((admit_state == AdmitDecide) && run_start) begin
      deficit <= run_deficit;
    end
  end

  always_comb begin
    assume ((run_deficit != '0) && (run_deficit <= count_t'(NumCells)));
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumClasses; k++) begin
      if (!rst_n) begin
        excess[k] <= '0;
      end else if (move && (admit_state == AdmitIdle) && !accept) begin
        excess[k] <= new_excess[k];
      end else if (po.credit_valid && victim_classes[k] && (po.credit_class == class_t'(k))) begin
        excess[k] <= excess[k] - excess_t'(po.credit_cells);
      end
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (!rst_n) begin
        map[q] <= class_t'(q >> 1);
      end else if (move && (admit_state == AdmitIdle) && !accept) begin
        map[q] <= new_map[q];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      assume ((new_excess[k] >= -excess_t'(NumCells)) && (new_excess[k] <= excess_t'(NumCells)));
    end
  end

  assign po.victim_classes = victim_classes;
  assign po.decide = admit_state == AdmitDecide;
  assign po.start = start_now;
  assign po.deficit = deficit;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      po.excess[k] = excess[k];
    end
    for (int q = 0; q < NumQueues; q++) begin
      cls.queue_class[q] = map[q];
    end
    for (int k = 0; k < NumClasses; k++) begin
      cls.occupancy[k] = '0;
      cls.in_flight[k] = '0;
    end
    cls.total = '0;
    cls.link_hold = '0;
    cls.slack_active = 1'b0;
    cls.slack_class = '0;
    cls.slack_cells = '0;
    cls.walk_guard = 1'b0;
    cls.walk_queue = '0;
  end

  // Queue manager stand-in. An unlink taken in one cycle has its descriptor
  // cycle in the next, where it reads confirm, and its outcome in the one
  // after. It is accepted only if confirmed, and then at the stand-in's choice.
  logic   staged;
  logic   staged_confirm;
  logic   answering;
  queue_t staged_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
      answering <= 1'b0;
      staged_confirm <= 1'b0;
    end else begin
      staged <= unlink.valid && unlink.ready;
      answering <= staged;
      staged_confirm <= staged && unlink.confirm && unlink_take;
    end
    if (unlink.valid && unlink.ready) begin
      staged_queue <= unlink.queue;
    end
  end

  assign unlink.ready = unlink_ready && !staged;
  assign unlink.done = answering;
  assign unlink.accepted = staged_confirm;
  assign unlink.victim_first = victim_first;
  assign unlink.victim_last = victim_last;
  assign unlink.victim_length = victim_length;

  always_comb begin
    qstate.nonempty = nonempty;
    for (int q = 0; q < NumQueues; q++) begin
      qstate.head[q] = '0;
      qstate.head_length[q] = '0;
      qstate.tail[q] = tail[q];
      qstate.tail_length[q] = tail_length[q];
      qstate.pkt_count[q] = pkt_count[q];
      qstate.cell_count[q] = '0;
      assume ((tail_length[q] >= len_t'(MinLenBytes)) && (tail_length[q] <= len_t'(MaxLenBytes)));
    end
    qstate.link_done = 1'b0;
    qstate.link_queue = '0;
    qstate.link_cells = '0;
    qstate.pop_done = 1'b0;
    qstate.pop_queue = '0;
    qstate.pop_cells = '0;
    qstate.unlink_done = 1'b0;
    qstate.unlink_queue = '0;
    qstate.unlink_cells = '0;
    qstate.writing_valid = 1'b0;
    qstate.writing_first = '0;
    qstate.reading_valid = '0;
    qstate.reading_first[0] = '0;
    qstate.reading_first[1] = '0;
  end

  assign splice.ready = splice_ready;

  utm_pushout u_pushout (
      .clk   (clk),
      .rst_n (rst_n),
      .po    (po.pushout),
      .unlink(unlink.pushout),
      .splice(splice.source),
      .qstate(qstate.user),
      .cls   (cls.user)
  );

  // Shortfall still to meet: the start's, less what each credited victim frees
  // in the shared space, min(cells, max(O - R, 0)) of its class
  pool_t remaining;
  pool_t gain;
  pool_t remaining_after;

  always_comb begin
    pool_t class_excess;
    class_excess = pool_t'(excess[po.credit_class]);
    gain = min_pool(pool_t'({1'b0, po.credit_cells}), max_pool('0, class_excess));
    remaining_after = remaining - gain;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= '0;
    end else if (po.start) begin
      remaining <= widen(po.deficit);
    end else if (po.credit_valid) begin
      remaining <= remaining_after;
    end
  end

  // Unlinks only for a request, confirmed only while a run stands, for victims
  // of the classes below the arrival, and the run ends with the victim that
  // meets the shortfall
  fit_run_unlink_for_request :
  assert property (@(posedge clk) (!rst_n || !unlink.valid || po.decide || running));
  fit_run_confirm_in_run :
  assert property (@(posedge clk) (!rst_n || !staged || !unlink.confirm || running));
  fit_run_victim_lower :
  assert property (@(posedge clk)
      (!rst_n || !staged || !unlink.confirm || victim_classes[map[staged_queue]]));
  fit_run_credit_lower :
  assert property (@(posedge clk)
      (!rst_n || !po.credit_valid || (running && !po.start && victim_classes[po.credit_class])));
  fit_run_done_with_victim :
  assert property (@(posedge clk) (!rst_n || !po.done || po.credit_valid));
  fit_run_stops_when_met :
  assert property (@(posedge clk)
      (!rst_n || !po.credit_valid || (po.done == (remaining_after <= 0))));


`ifdef UTM_FORMAL_REACH
  // Fails once a run has ended on its second victim and a speculative unlink
  // has gone unconfirmed, as it must
  logic [1:0] seen_credits;
  logic seen_long_run;
  logic seen_unconfirmed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_credits <= '0;
      seen_long_run <= 1'b0;
      seen_unconfirmed <= 1'b0;
    end else begin
      if (po.start) begin
        seen_credits <= '0;
      end else if (po.credit_valid && (seen_credits != 2'd3)) begin
        seen_credits <= seen_credits + 1'b1;
      end
      seen_long_run <= seen_long_run || (po.done && (seen_credits != '0));
      seen_unconfirmed <= seen_unconfirmed || (staged && u_pushout.speculative && !unlink.confirm);
    end
  end

  reach_run :
  assert property (@(posedge clk) (!rst_n || !(seen_long_run && seen_unconfirmed)));
`endif

  // Lemmas on pushout's own registers against the stand-ins, so that the
  // induction starts only from states that pushout can reach
  logic moved;
  logic decided;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved   <= 1'b0;
      decided <= 1'b0;
    end else begin
      moved   <= move && (admit_state == AdmitIdle) && !accept;
      decided <= po.decide;
    end
  end

  logic  control_ok;
  logic  victim_ok;
  logic  candidate_ok;
  logic  deficit_ok;
  pool_t victim_excess;
  pool_t victim_gain;

  always_comb begin
    control_ok = (u_pushout.run == (running && !start_now)) &&
        (u_pushout.decided == decided) &&
        (decided == (start_now || (admit_state == AdmitAnswer))) &&
        (u_pushout.staging == staged) &&
        (u_pushout.outstanding == (staged || answering)) &&
        !(staged && answering) &&
        (!u_pushout.requested || running) &&
        (!staged || (u_pushout.victim_queue == staged_queue)) &&
        (!u_pushout.requested || ((u_pushout.victim_queue == u_pushout.candidate_queue) &&
                                  (u_pushout.victim_class == u_pushout.candidate_class) &&
                                  !staged && !answering)) &&
        (!staged_confirm || answering) &&
        (!(staged && !u_pushout.speculative) || running) &&
        (!(staged && u_pushout.speculative) || start_now || (admit_state == AdmitAnswer)) &&
        (!(answering && u_pushout.speculative && !running) || (admit_state == AdmitIdle)) &&
        (!answering || !running || !start_now) &&
        (!(answering && staged_confirm) || running);
  end

  always_comb begin
    victim_excess = pool_t'(excess[u_pushout.victim_class]);
    victim_gain = max_pool('0, victim_excess);
    victim_ok = 1'b1;
    if (staged || answering || u_pushout.requested) begin
      victim_ok = (u_pushout.victim_select == (NumClasses'(1) << u_pushout.victim_class)) &&
          (map[u_pushout.victim_queue] == u_pushout.victim_class) &&
          victim_classes[u_pushout.victim_class] &&
          (u_pushout.victim_cells != '0) && (u_pushout.victim_cells <= pkt_cells_t'(MaxPktCells)) &&
          (pool_t'(u_pushout.victim_gain) == victim_gain) &&
          (u_pushout.victim_within_gain ==
           (pool_t'({1'b0, u_pushout.victim_cells}) <= victim_gain)) &&
          (pool_t'(u_pushout.excess_after) == victim_excess - pool_t'({1'b0, u_pushout.victim_cells}));
    end
  end

  always_comb begin
    pool_t class_excess;
    class_excess = pool_t'(excess[u_pushout.candidate_class]);
    if (answering && (u_pushout.victim_class == u_pushout.candidate_class)) begin
      class_excess -= pool_t'({1'b0, u_pushout.victim_cells});
    end
    candidate_ok = !u_pushout.candidate_found || moved ||
        ((map[u_pushout.candidate_queue] == u_pushout.candidate_class) &&
         (pool_t'(u_pushout.candidate_excess) == class_excess));
  end

  always_comb begin
    deficit_ok = 1'b1;
    if (u_pushout.run) begin
      deficit_ok = (pool_t'(u_pushout.deficit) == remaining) && (remaining > 0);
      if (answering) begin
        deficit_ok &= (pool_t'(u_pushout.deficit_after) == remaining -
                       min_pool(pool_t'({1'b0, u_pushout.victim_cells}), victim_gain)) &&
            (u_pushout.victim_fits == (u_pushout.deficit_after <= 0));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      lemma_control : assert (control_ok);
      lemma_victim : assert (victim_ok);
      lemma_candidate : assert (candidate_ok);
      lemma_deficit : assert (deficit_ok);
    end
  end

endmodule
