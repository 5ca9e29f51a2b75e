// Proof properties over the unit interfaces, one clocked expression each
module utm_formal_props
  import utm_pkg::*;
  import utm_ghost_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
          utm_adm_if                       adm,
          utm_cell_if                      cells,
          utm_qlink_if                     qlink,
          utm_pop_if                       pop,
          utm_pkt_if                       pkt,
          utm_unlink_if                    unlink,
          utm_qstate_if                    qstate,
          utm_class_if                     cls,
          utm_po_if                        po,
          utm_cfg_if                       cfg,
          utm_splice_if                    discard_splice,
          utm_splice_if                    release_splice,
          utm_splice_if                    pushout_splice,
    input logic                            m_axis_tvalid,
    input logic                            m_axis_tready,
    input logic         [   KeepWidth-1:0] m_axis_tkeep,
    input logic                            m_axis_tlast,
    input logic         [OutUserWidth-1:0] m_axis_tuser,
    input logic         [  PauseWidth-1:0] pause_rx
);

  `include "utm_formal_views.svh"

`ifdef UTM_FORMAL_CELLS
  // Cells: free or in exactly one packet
  cells_offer_free :
  assert property (@(posedge clk) (!rst_n || !cells.free_valid || !used[cells.free_cell]));
  cells_take_offered :
  assert property (@(posedge clk) (!rst_n || !cells.free_take || cells.free_valid));
  cells_open_fresh :
  assert property (@(posedge clk)
      (!rst_n || !open || (used_now[qlink.open_first] && !has_prev_now[qlink.open_first] &&
       (state[qlink.open_first] == PktIdle) && (writing_count == '0))));
  cells_chain_from_writing :
  assert property (@(posedge clk)
      (!rst_n || !chain || (used[cells.chain_cell] && !has_next[cells.chain_cell] &&
       (state_now[chain_owner] == PktWriting))));
  cells_chain_to_fresh :
  assert property (@(posedge clk)
      (!rst_n || !chain || (used_now[cells.chain_next] && !has_prev_now[cells.chain_next] &&
       (state_now[cells.chain_next] == PktIdle) && (cells.chain_next != cells.chain_cell))));
  cells_link_whole :
  assert property (@(posedge clk)
      (!rst_n || !link || ((state[qlink.first] == PktWriting) && used[qlink.last] &&
       (owner[qlink.last] == qlink.first) && !has_next[qlink.last] && link_size_ok)));
  cells_handoff_linked :
  assert property (@(posedge clk)
      (!rst_n || !pkt.valid || ((state[pkt.desc.first] == PktLinked) &&
       (owner[pkt.desc.last] == pkt.desc.first) && !has_next[pkt.desc.last])));
  cells_evict_linked :
  assert property (@(posedge clk)
      (!rst_n || !evict || ((state[unlink.victim_first] == PktLinked) &&
       (owner[unlink.victim_last] == unlink.victim_first) && !has_next[unlink.victim_last])));
  cells_release_reading :
  assert property (@(posedge clk)
      (!rst_n || !pkt.released || (state[pkt.released_first] == PktReading)));
  cells_discard_whole :
  assert property (@(posedge clk)
      (!rst_n || !discard_go || ((state[discard_splice.first] == PktWriting) &&
       used[discard_splice.last] && (owner[discard_splice.last] == discard_splice.first) &&
       !has_next[discard_splice.last])));
  cells_release_whole :
  assert property (@(posedge clk)
      (!rst_n || !release_go || (((state[release_splice.first] == PktReleased) ||
       ((state[release_splice.first] == PktReading) && pkt.released &&
        (pkt.released_first == release_splice.first))) &&
       used[release_splice.last] && (owner[release_splice.last] == release_splice.first) &&
       !has_next[release_splice.last])));
  cells_pushout_whole :
  assert property (@(posedge clk)
      (!rst_n || !pushout_go || ((state[pushout_splice.first] == PktEvicted) &&
       used[pushout_splice.last] && (owner[pushout_splice.last] == pushout_splice.first) &&
       !has_next[pushout_splice.last])));
  // The writer opens a packet or chains a cell one cycle after the take.
  cells_in_one_packet :
  assert property (@(posedge clk) (!rst_n || ((loose & ~taken_last) == '0)));
`endif

`ifdef UTM_FORMAL_ORDER
  // Packets: none lost, duplicated or reordered within a queue
  order_pop_head :
  assert property (@(posedge clk)
      (!rst_n || !pkt.valid || ((queue_count[ghost_pop_queue] != '0) &&
       (pkt.desc.first == queue_head[ghost_pop_queue]) &&
       (pkt.desc.last == pkt_last[pkt.desc.first]) &&
       (pkt.desc.length == pkt_length[pkt.desc.first]))));
  order_evict_tail :
  assert property (@(posedge clk)
      (!rst_n || !evict || ((queue_count[ghost_evict_queue] != '0) &&
       (unlink.victim_first == ghost_evict_named) &&
       (unlink.victim_first == queue_tail[ghost_evict_queue]) &&
       (unlink.victim_last == pkt_last[unlink.victim_first]) &&
       (unlink.victim_length == pkt_length[unlink.victim_first]))));
  order_count_match :
  assert property (@(posedge clk) (!rst_n || (count_match == '1)));
  order_head_match :
  assert property (@(posedge clk) (!rst_n || (head_match == '1)));
  order_tail_match :
  assert property (@(posedge clk) (!rst_n || (tail_match == '1)));
  order_cells_match :
  assert property (@(posedge clk) (!rst_n || (cells_match == '1)));
`endif

`ifdef UTM_FORMAL_EGRESS
  // Egress: packets leave whole, in handoff order, with their queue and class
  order_egress_known :
  assert property (@(posedge clk) (!rst_n || !m_axis_tvalid || !egress_empty));
  order_egress_user :
  assert property (@(posedge clk)
      (!rst_n || !m_axis_tvalid || !egress_first_beat || egress_user_match));
  order_egress_last :
  assert property (@(posedge clk) (!rst_n || !m_axis_tvalid || egress_last_match));
  order_egress_keep :
  assert property (@(posedge clk) (!rst_n || !m_axis_tvalid || !m_axis_tlast || egress_keep_match));
  order_egress_room :
  assert property (@(posedge clk)
      (!rst_n || !pkt.valid || !egress_full || (egress_beat && m_axis_tlast)));
`endif

`ifdef UTM_FORMAL_PUSHOUT
  // Pushout: victims of lower lossy classes only, never written or read
  pushout_arrival_mode :
  assert property (@(posedge clk) (!rst_n || !po.start || (arrival_pending && pushout_mode)));
  pushout_unlink_in_run :
  assert property (@(posedge clk) (!rst_n || !unlink.valid || run_now));
  pushout_victim_lower :
  assert property (@(posedge clk) (!rst_n || !evict || (run_active && (victim_class < run_class))));
  pushout_victim_lossy :
  assert property (@(posedge clk) (!rst_n || !evict || !pool[victim_class].lossless));
  pushout_victim_not_writing :
  assert property (@(posedge clk)
      (!rst_n || !evict || !(qstate.writing_valid &&
       (qstate.writing_first == unlink.victim_first))));
  pushout_victim_not_reading :
  assert property (@(posedge clk)
      (!rst_n || !evict || !((qstate.reading_valid[0] &&
       (qstate.reading_first[0] == unlink.victim_first)) || (qstate.reading_valid[1] &&
       (qstate.reading_first[1] == unlink.victim_first)))));
  pushout_victim_queued :
  assert property (@(posedge clk)
      (!rst_n || !evict || ((queue_count[ghost_evict_queue] != '0) &&
       (unlink.victim_first == queue_tail[ghost_evict_queue]))));
`endif

`ifdef UTM_FORMAL_FIT
  // Admission: an arrival that cannot fit evicts nothing
  fit_evict_for_arrival :
  assert property (@(posedge clk) (!rst_n || !evict || arrival_pending));
  fit_start_for_arrival :
  assert property (@(posedge clk)
      (!rst_n || !po.start || (arrival_pending && pushout_mode && (margin_best >= 0))));
  fit_refused_keeps_all :
  assert property (@(posedge clk)
      (!rst_n || !adm.resp_valid || adm.resp_admit || (!arrival_started && !arrival_evicted)));
  fit_unfit_refused :
  assert property (@(posedge clk)
      (!rst_n || !adm.resp_valid || !arrival_pending || !pushout_mode || (margin_best >= 0) ||
       !adm.resp_admit));
  fit_counts_bounded :
  assert property (@(posedge clk) (!rst_n || counts_bounded));
`endif

  // Events a bounded run must reach to mean anything
  logic seen_recycle;
  logic seen_link;
  logic seen_discard;
  logic seen_release;
  logic seen_evict_splice;
  logic seen_deep_pop;
  logic seen_deep_evict;
  logic seen_egress;
  logic seen_evict;
  logic seen_refusal;
  logic seen_run_admit;
  logic seen_low_wait;
  logic seen_audio_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_recycle      <= 1'b0;
      seen_link         <= 1'b0;
      seen_discard      <= 1'b0;
      seen_release      <= 1'b0;
      seen_evict_splice <= 1'b0;
      seen_deep_pop     <= 1'b0;
      seen_deep_evict   <= 1'b0;
      seen_egress       <= 1'b0;
      seen_evict        <= 1'b0;
      seen_refusal      <= 1'b0;
      seen_run_admit    <= 1'b0;
      seen_low_wait     <= 1'b0;
      seen_audio_wait   <= 1'b0;
    end else begin
      seen_recycle <= seen_recycle || (take && recycled[cells.free_cell]);
      seen_link <= seen_link || link;
      seen_discard <= seen_discard || discard_go;
      seen_release <= seen_release || release_go;
      seen_evict_splice <= seen_evict_splice || pushout_go;
      seen_deep_pop <= seen_deep_pop || (pkt.valid && (queue_count[ghost_pop_queue] > count_t'(1)));
      seen_deep_evict <= seen_deep_evict ||
          (evict && (queue_count[ghost_evict_queue] > count_t'(1)));
      seen_egress <= seen_egress || (egress_beat && m_axis_tlast);
      seen_evict <= seen_evict || evict;
      seen_refusal <= seen_refusal || (adm.resp_valid && !adm.resp_admit && arrival_pending &&
                                       pushout_mode && (margin_best < 0));
      seen_run_admit <= seen_run_admit || (adm.resp_valid && adm.resp_admit && arrival_started);
      seen_low_wait <= seen_low_wait || (waited[0] != '0);
      seen_audio_wait <= seen_audio_wait || (waited[Audio] != '0);
    end
  end

`ifdef UTM_FORMAL_REACH
  // Each of these fails when the run reaches the events, as it must
  reach_cells :
  assert property (@(posedge clk)
      (!rst_n || !(seen_link && seen_discard && seen_release && seen_evict_splice)));
  reach_recycle :
  assert property (@(posedge clk) (!rst_n || !seen_recycle));
  reach_order :
  assert property (@(posedge clk) (!rst_n || !(seen_deep_pop && seen_deep_evict)));
  reach_egress :
  assert property (@(posedge clk) (!rst_n || !(seen_deep_pop && seen_egress)));
  reach_pushout :
  assert property (@(posedge clk) (!rst_n || !seen_evict));
  reach_fit :
  assert property (@(posedge clk) (!rst_n || !(seen_refusal && seen_run_admit)));
  reach_progress :
  assert property (@(posedge clk) (!rst_n || !(seen_low_wait && seen_audio_wait)));
  reach_queue_bound :
  assert property (@(posedge clk) (!rst_n || (queue_at_bound == '0)));
`endif

`ifdef UTM_FORMAL_PROGRESS
  // Progress: every backlogged queue and, with audio shaped, every eligible class within its bound
  progress_queue :
  assert property (@(posedge clk) (!rst_n || (queue_late == '0)));
  progress_low_class :
  assert property (@(posedge clk) (!rst_n || !audio_shaped || (waited[0] <= 4'(LowClassWait))));
  progress_audio :
  assert property (@(posedge clk) (!rst_n || !audio_shaped || (waited[Audio] <= 4'(AudioWait))));

`ifdef UTM_FORMAL_FREE_QMGR
  // Lemmas for the induction of progress_queue, on the scheduler's registers
  // and the queue manager stand-in. A queue's wait plus what is still owed
  // before its turn stays within its bound: ceil(d / 64) packets for every
  // other queue of its class with a positive deficit d, and ceil((1 - d) / Q)
  // credit rounds for the queue itself while its deficit d is not positive,
  // each round worth the bound's sum over the other queues.
  localparam int unsigned DeficitWidth = QuantumWidth + 2;
  localparam logic [1:0] SchedIdle = 2'd0;
  localparam logic [1:0] SchedOutcome = 2'd2;
  localparam logic [1:0] SchedUnused = 2'd3;

  typedef logic signed [DeficitWidth-1:0] deficit_t;
  typedef logic [LenWidth:0] span_t;
  typedef logic [QueueWaitWidth+2:0] owed_t;

  deficit_t deficit[NumQueues];
  logic [NumQueues-1:0] positive;
  logic [NumQueues-1:0] deficit_in_range;
  logic [QuantumWidth-6:0] sends_left[NumQueues];
  span_t quantum_upto_max[NumQueues];
  span_t rounds_left[NumQueues];
  owed_t owed[NumQueues];
  logic [NumQueues-1:0] owed_in_bound;
  logic in_flight_ok;
  logic picks_ok;
  logic head_lengths_ok;
  logic blocked_ok;
  logic copies_ok;

  // A credit reaches the stored deficit one cycle late
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      deficit[q] = u_sched.u_queues.stored[q] +
          (u_sched.u_queues.owing[q] ? deficit_t'(u_sched.u_queues.owed_quantum[q]) : '0);
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      positive[q] = deficit[q] > 0;
      deficit_in_range[q] = (deficit[q] <= deficit_t'({2'b00, cfg.queue_quantum[q]})) &&
          (deficit[q] >= deficit_t'(1 - int'(MaxLenBytes)));
      sends_left[q] = positive[q] ? (QuantumWidth - 5)'((deficit[q] + 63) >>> 6) : '0;
      quantum_upto_max[q] = (cfg.queue_quantum[q] >= QuantumWidth'(MaxLenBytes)) ?
          span_t'(MaxLenBytes) : span_t'(cfg.queue_quantum[q]);
      rounds_left[q] = (positive[q] || (quantum_upto_max[q] == '0)) ? '0 :
          (span_t'(1 - deficit[q]) + quantum_upto_max[q] - 1'b1) / quantum_upto_max[q];
    end
    for (int q = 0; q < NumQueues; q++) begin
      owed[q] = owed_t'(queue_waited[q]) + owed_t'(rounds_left[q] * u_ghost_progress.others[q]);
      for (int j = 0; j < NumQueues; j++) begin
        if ((j != q) && (cls.queue_class[j] == cls.queue_class[q])) begin
          owed[q] += owed_t'(sends_left[j]);
        end
      end
      owed_in_bound[q] = !queue_bounded[q] || (queue_bound[q] == '1) ||
          (owed[q] <= owed_t'(queue_bound[q]));
    end
  end

  // A pop in flight is of a positive queue with a legal length, and the
  // stand-in answers for the queue the scheduler chose
  always_comb begin
    in_flight_ok = pkt.valid == (pop.done && pop.accepted);
    if (u_sched.state != SchedIdle) begin
      in_flight_ok &= positive[u_sched.chosen_queue] &&
          (u_sched.chosen_class == cls.queue_class[u_sched.chosen_queue]);
    end
    if (u_sched.state == SchedOutcome) begin
      in_flight_ok &= (u_sched.chosen_length >= len_t'(MinLenBytes)) &&
          (u_sched.chosen_length <= len_t'(MaxLenBytes)) &&
          (u_ghost_progress.granted_queue == u_sched.chosen_queue) &&
          ((u_qmgr.stage_valid && u_qmgr.stage_pop) != pop.done) &&
          (!(u_qmgr.stage_valid && u_qmgr.stage_pop) || (u_qmgr.stage_queue == u_sched.chosen_queue)) &&
          (!pop.done || ((pkt.desc.queue == u_sched.chosen_queue) &&
           (pkt.desc.klass == cls.queue_class[pkt.desc.queue])));
    end else begin
      in_flight_ok &= !(u_qmgr.stage_valid && u_qmgr.stage_pop) && !pop.done;
    end
  end

  // Registered picks name positive queues of their class once the settle
  // time after a pop outcome has run down
  always_comb begin
    picks_ok = 1'b1;
    for (int k = 0; k < NumClasses; k++) begin
      if ((u_sched.settle <= 2'd1) && u_sched.u_queues.class_ready[k]) begin
        picks_ok &= positive[u_sched.u_queues.class_pick[k]] &&
            (cls.queue_class[u_sched.u_queues.class_pick[k]] == class_t'(k));
      end
    end
    if ((u_sched.settle == '0) && u_sched.ready_valid) begin
      picks_ok &= positive[u_sched.ready_queue] &&
          (cls.queue_class[u_sched.ready_queue] == u_sched.ready_class);
    end
  end

  // Legal head lengths in the stand-in
  always_comb begin
    head_lengths_ok = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      head_lengths_ok &= (qstate.head_length[q] >= len_t'(MinLenBytes)) &&
          (qstate.head_length[q] <= len_t'(MaxLenBytes));
    end
  end

  // Refused queues sit out with positive deficits until a pop is accepted,
  // and the wait of each leaves room for a full round of the other queues,
  // which may be credited past it.
  always_comb begin
    blocked_ok = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      if (u_sched.blocked[q]) begin
        blocked_ok &= positive[q] && (!queue_bounded[q] || (queue_bound[q] == '1) ||
            (owed_t'(queue_waited[q]) + owed_t'(u_ghost_progress.others[q]) <=
             owed_t'(queue_bound[q])));
      end
    end
  end

  // A legal state, and the scheduler's own copies: signs of the deficits,
  // one-hot selects, and the debited deficit formed before the outcome
  always_comb begin
    copies_ok = (u_sched.state != SchedUnused) &&
        (u_sched.chosen_queue_select == NumQueues'(1) << u_sched.chosen_queue) &&
        (u_sched.chosen_class_select == NumClasses'(1) << u_sched.chosen_class);
    for (int q = 0; q < NumQueues; q++) begin
      copies_ok &= u_sched.u_queues.positive[q] == positive[q];
    end
    if (u_sched.state != SchedIdle) begin
      copies_ok &= !u_sched.u_queues.owing[u_sched.chosen_queue] &&
          (u_sched.ready_queue == u_sched.chosen_queue) &&
          (u_sched.ready_class == u_sched.chosen_class);
    end
    if ((u_sched.state == SchedOutcome) && pop.done) begin
      copies_ok &= (u_sched.u_queues.paid ==
           u_sched.u_queues.stored[u_sched.chosen_queue] - deficit_t'(u_sched.chosen_length));
    end
  end

  // The lemmas are immediate, so that an induction step assumes them in the
  // cycle it starts from rather than one cycle later.
  always_comb begin
    if (rst_n) begin
      lemma_deficit_range : assert (deficit_in_range == '1);
      lemma_in_flight : assert (in_flight_ok);
      lemma_blocked : assert (blocked_ok);
      lemma_picks : assert (picks_ok);
      lemma_head_lengths : assert (head_lengths_ok);
      lemma_owed : assert (owed_in_bound == '1);
      lemma_copies : assert (copies_ok);
    end
  end
`endif
`endif

endmodule
