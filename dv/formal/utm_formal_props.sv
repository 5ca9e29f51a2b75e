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

  // Deficits of the scheduler, which only the progress tasks hold. A credit
  // reaches the stored deficit one cycle late.
`ifdef UTM_FORMAL_PROGRESS
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      sched_queue_deficit[q] = u_sched.u_queues.stored[q] + (u_sched.u_queues.owing[q] ?
          $signed({2'b00, u_sched.u_queues.owed_quantum[q]}) : '0);
    end
  end
  assign sched_class_deficit = u_sched.class_deficit;
`else
  assign sched_queue_deficit = '{default: '0};
  assign sched_class_deficit = '{default: '0};
`endif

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
  // Cells taken but in no live packet. The writer opens a packet or chains a
  // cell one cycle after the take.
  logic [NumCells-1:0] loose;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      loose[c] = used[c] && (state[owner[c]] == PktIdle);
    end
  end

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
  // The rules that the queue manager stand-in of the fit tasks keeps
  order_list_rules :
  assert property (@(posedge clk) (!rst_n || (list_rules == '1)));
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

`ifdef UTM_FORMAL_LIST_QMGR
  // Lemmas for the unbounded fit proofs, on admission's counters against the
  // packets that the stand-ins hold. Each class's occupancy is the cells of its
  // packets that are admitted, being written, queued, handed off, read or evicted
  // and not yet credited, plus its pending credits. In-flight cells leave out
  // the queued packets, except a link that admission has not yet seen.

  // Tallies hold, with a sign and whatever the counters hold, the cells of
  // every queue together and MaxPktCells cells for each packet of one queue
  localparam int unsigned QueuesTallyWidth = CountWidth + QueueWidth + 2;
  localparam int unsigned ShapeTallyWidth = $clog2(MaxPktCells * (2 ** CountWidth) + 1) + 1;
  localparam int unsigned TallyWidth =
      (QueuesTallyWidth > ShapeTallyWidth) ? QueuesTallyWidth : ShapeTallyWidth;

  typedef logic signed [TallyWidth-1:0] tally_t;

  logic walk_ok;
  logic deciding;

  tally_t held_cells[NumClasses];
  tally_t moving_cells[NumClasses];
  tally_t queued_cells[NumClasses];
  tally_t claimed_sum;
  tally_t occupancy_sum;
  tally_t pending_sum;
  logic [NumClasses-1:0] apply_ok;
  logic [6*NumClasses-1:0] redundant_ok;
  logic [NumClasses-1:0] occupancy_ok;
  logic [NumClasses-1:0] in_flight_ok;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      moving_cells[k] = '0;
      queued_cells[k] = '0;
      for (int i = 0; i < 2; i++) begin
        if ((i < int'(u_ingress.count)) && (u_ingress.admitted_class[i] == class_t'(k))) begin
          moving_cells[k] += tally_t'(cells_of(u_ingress.admitted[i].length));
        end
        if ((i < int'(u_deq.count)) && (u_deq.held[i].klass == class_t'(k))) begin
          moving_cells[k] += tally_t'(cells_of(u_deq.held[i].length));
        end
      end
      if ((u_ingress.write_state != 2'd0) && (u_ingress.writing_class == class_t'(k))) begin
        moving_cells[k] += tally_t'(cells_of(u_ingress.writing.length));
      end
      moving_cells[k] += tally_t'(u_admit.u_counters.pending[k]);
      for (int q = 0; q < NumQueues; q++) begin
        if (cls.queue_class[q] == class_t'(k)) begin
          queued_cells[k] += tally_t'(qstate.cell_count[q]);
        end
      end
      held_cells[k] = moving_cells[k] + queued_cells[k];
      if (pkt.valid && (pkt.desc.klass == class_t'(k))) begin
        held_cells[k] += tally_t'(cells_of(pkt.desc.length));
      end
      if (unlink.done && unlink.accepted && (u_pushout.victim_class == class_t'(k))) begin
        held_cells[k] += tally_t'(u_pushout.victim_cells);
      end
      if (qstate.link_done && (cls.queue_class[qstate.link_queue] == class_t'(k))) begin
        moving_cells[k] += tally_t'(qstate.link_cells);
      end
      occupancy_ok[k] = tally_t'(u_admit.u_counters.occupancy[k]) == held_cells[k];
      in_flight_ok[k] = tally_t'(u_admit.u_counters.in_flight[k]) == moving_cells[k];
    end
  end

  // Stand-in and pushout registers that agree with one another, legal lengths,
  // and queues of one to MaxPktCells cells a packet
  logic [16:0] stand_ins_ok;
  queue_t guarded_queue;
  logic [NumClasses-1:0] late_ok;
  logic [NumQueues-1:0] lists_ok;

  function automatic logic legal(len_t length);
    return (length >= len_t'(MinLenBytes)) && (length <= len_t'(MaxLenBytes));
  endfunction

  always_comb begin
    stand_ins_ok[0] = (u_ingress.count < 2'd1) || legal(u_ingress.admitted[0].length);
    stand_ins_ok[1] = (u_ingress.count < 2'd2) || legal(u_ingress.admitted[1].length);
    stand_ins_ok[2] = (u_ingress.write_state == 2'd0) || legal(u_ingress.writing.length);
    stand_ins_ok[3] = !(u_ingress.requesting || u_ingress.waiting) || legal(u_ingress.request.length);
    stand_ins_ok[4] = (u_deq.count < 2'd1) || legal(u_deq.held[0].length);
    stand_ins_ok[5] = (u_deq.count < 2'd2) || legal(u_deq.held[1].length);
    stand_ins_ok[6] = !pkt.valid || legal(pkt.desc.length);
    stand_ins_ok[7] = !(unlink.done && unlink.accepted) ||
        (u_pushout.victim_cells == cells_of(unlink.victim_length));
    stand_ins_ok[8] = (u_ingress.count < 2'd1) ||
        (u_ingress.admitted_class[0] == cls.queue_class[u_ingress.admitted[0].queue]);
    stand_ins_ok[9] = (u_ingress.count < 2'd2) ||
        (u_ingress.admitted_class[1] == cls.queue_class[u_ingress.admitted[1].queue]);
    stand_ins_ok[10] = (u_ingress.write_state == 2'd0) ||
        (u_ingress.writing_class == cls.queue_class[u_ingress.writing.queue]);
    stand_ins_ok[12] = !u_pushout.staging || (u_qmgr.stage_valid && u_qmgr.stage_unlink &&
                                             (u_qmgr.stage_queue == u_pushout.victim_queue) &&
                                             (u_qmgr.stage_victim == u_pushout.victim_cell) &&
                                             (!u_qmgr.stage_allowed ||
                                              (u_pushout.victim_cells ==
                                               cells_of(qstate.tail_length[u_pushout.victim_queue]))
        ));
    stand_ins_ok[13] = !(u_pushout.staging || u_pushout.outstanding) ||
        ((u_pushout.victim_class == cls.queue_class[u_pushout.victim_queue]) &&
         (u_pushout.victim_select == (NumClasses'(1) << u_pushout.victim_class)));
    stand_ins_ok[14] = !u_pushout.candidate_found || !deciding ||
        (u_pushout.candidate_class == cls.queue_class[u_pushout.candidate_queue]);
    stand_ins_ok[15] = (u_pushout.outstanding ==
                      ((u_qmgr.stage_valid && u_qmgr.stage_unlink) || unlink.done)) &&
        (u_pushout.staging == (u_qmgr.stage_valid && u_qmgr.stage_unlink)) &&
        !(u_qmgr.stage_valid && u_qmgr.stage_unlink && unlink.done) &&
        (!u_pushout.staging || (u_admit.state == 4'd2) || (u_admit.state == 4'd3)) &&
        (!(u_pushout.outstanding && !u_pushout.staging) || (u_admit.state == 4'd0) ||
         (u_admit.state == 4'd3)) &&
        (!u_pushout.decided || (u_admit.state == 4'd2) || (u_admit.state == 4'd3)) &&
        (!(unlink.done && unlink.accepted) || u_pushout.run) &&
        (!(u_qmgr.stage_valid && u_qmgr.stage_unlink && unlink.confirm) || u_pushout.run ||
         po.start);
    stand_ins_ok[16] = walk_ok && (qstate.pop_done == pkt.valid) &&
        (qstate.unlink_done == (unlink.done && unlink.accepted)) &&
        (!pkt.valid || ((qstate.pop_cells == cells_of(pkt.desc.length)) &&
        (qstate.pop_queue == pkt.desc.queue) && (pkt.desc.klass == cls.queue_class[pkt.desc.queue])
        && pop.done && pop.accepted)) && (!qstate.link_done || (qstate.link_cells != '0)) &&
        (!u_qmgr.stage_valid || u_qmgr.stage_unlink || u_sched.waiting) &&
        (!pop.done || u_sched.waiting) &&
        !(pop.done && u_qmgr.stage_valid && !u_qmgr.stage_unlink) &&
        !(pop.valid && u_sched.waiting);
    // A pop in its descriptor cycle was granted past the two queues that the
    // walk guarded in the cycle before, which was the step before this one, the
    // guard cycle ahead of the first step, or the last step ahead of the settle
    // cycle
    guarded_queue = (u_admit.state == 4'd7) ? queue_t'(NumQueues - 1) :
        ((u_admit.walk_queue == '0) ? '0 : u_admit.walk_queue - 1'b1);
    stand_ins_ok[11] = (!u_admit.walk_apply || ((u_admit.state == 4'd6) &&
                                                (u_admit.walk_queue != '0)) ||
                        (u_admit.state == 4'd7)) &&
        !(u_qmgr.stage_valid && !u_qmgr.stage_unlink &&
          ((u_admit.state == 4'd6) || (u_admit.state == 4'd7)) &&
          ((u_qmgr.stage_queue == guarded_queue) ||
           (u_qmgr.stage_queue == queue_t'(guarded_queue + 1'b1))));
    for (int k = 0; k < NumClasses; k++) begin
      late_ok[k] = tally_t'(u_admit.u_counters.in_flight_late[k]) ==
          tally_t'(u_admit.u_counters.in_flight[k]) +
          (u_admit.u_counters.link_select_late[k] ?
           tally_t'(u_admit.u_counters.link_cells_late) : '0) -
          (u_admit.u_counters.pop_select_late[k] ?
           tally_t'(u_admit.u_counters.pop_cells_late) : '0);
    end
    for (int q = 0; q < NumQueues; q++) begin
      tally_t ends;
      tally_t others;
      ends = tally_t'(cells_of(qstate.head_length[q])) + tally_t'(cells_of(qstate.tail_length[q]));
      others = tally_t'(qstate.pkt_count[q]) - tally_t'(2);
      if (qstate.pkt_count[q] == '0) begin
        lists_ok[q] = (qstate.cell_count[q] == '0);
      end else if (qstate.pkt_count[q] == count_t'(1)) begin
        lists_ok[q] = legal(qstate.head_length[q]) && (qstate.head[q] == qstate.tail[q]) &&
            (qstate.head_length[q] == qstate.tail_length[q]) &&
            (qstate.cell_count[q] == count_t'(cells_of(qstate.head_length[q])));
      end else begin
        lists_ok[q] = legal(qstate.head_length[q]) && legal(qstate.tail_length[q]) &&
            (ends + others <= tally_t'(qstate.cell_count[q])) &&
            (tally_t'(qstate.cell_count[q]) <= ends + tally_t'(MaxPktCells) * others);
      end
    end
  end

  // Admission in one of its ten states, and admitted packets not yet linked or
  // discarded, none of them while a commit is checked or the map walks. The
  // legal state is a term of this lemma because the counts task keeps an exact
  // number of lemmas.
  logic writing_ok;

  assign writing_ok = (u_admit.state <= 4'd9) &&
      (u_admit.writing == count_t'(u_ingress.count) +
       count_t'(u_ingress.write_state != 2'd0) + count_t'(qstate.link_done)) &&
      (!((u_admit.state == 4'd5) || (u_admit.state == 4'd6) || (u_admit.state == 4'd7) ||
         (u_admit.state == 4'd8) || (u_admit.state == 4'd9)) ||
       ((u_admit.writing == '0) && !u_ingress.waiting && !adm.req_ready));

  // A run's shortfall never below the arrival's shared need less the free space
  pool_t free_now;
  pool_t need_now;
  pool_t victim_gain;
  pool_t victim_taken;
  logic  decide_ok;
  logic  deficit_ok;

  always_comb begin
    pool_t excess;
    free_now = pool_t'(NumCells);
    for (int k = 0; k < NumClasses; k++) begin
      free_now -= pool_t'({1'b0, u_admit.u_counters.claimed[k]});
    end
    need_now =
        shared_need(u_admit.pool, cls.occupancy, u_admit.arrival_class, u_admit.arrival_cells);
    excess = pool_t'(u_admit.u_counters.excess[u_pushout.victim_class]);
    victim_gain = min_pool(pool_t'({1'b0, u_pushout.victim_cells}), max_pool('0, excess));
    victim_taken = u_pushout.victim_within_gain ? pool_t'({1'b0, u_pushout.victim_cells}) :
        pool_t'(u_pushout.victim_gain);
  end

  always_comb begin
    decide_ok = 1'b1;
    if (((u_admit.state == 4'd1) || (u_admit.state == 4'd3)) && u_pushout.candidate_found) begin
      // A refused victim's figures may come from an empty queue, and the
      // candidate taken with them is not offered.
      decide_ok = (u_pushout.outstanding && !u_pushout.staging && !u_pushout.credited &&
                   (u_pushout.victim_class == u_pushout.candidate_class)) ||
          (pool_t'(u_pushout.candidate_excess) ==
           pool_t'(u_admit.u_counters.excess[u_pushout.candidate_class]) -
           ((u_pushout.credited && (u_pushout.victim_class == u_pushout.candidate_class)) ?
            pool_t'({1'b0, u_pushout.victim_cells}) : '0));
    end
    if (u_admit.state == 4'd1) begin
      decide_ok &= (u_admit.u_counters.apply_enable == '0) &&
          !u_admit.u_counters.total_apply_enable && (pool_t'(u_admit.need) == need_now) &&
          (pool_t'(u_admit.u_counters.free_space) == free_now) &&
          (u_admit.total_fit == (pool_t'({1'b0, cls.total}) + pool_t'({1'b0, u_admit.arrival_cells}) <=
                                 pool_t'(NumCells)));
    end
    decide_ok &= !u_pushout.requested && (u_pushout.victim_gain >= 0) &&
        (!((u_pushout.staging && u_qmgr.stage_allowed) || u_pushout.credited) ||
         (u_pushout.victim_within_gain ==
         (pool_t'({1'b0, u_pushout.victim_cells}) <= pool_t'(u_pushout.victim_gain))));
    if ((u_pushout.staging && u_qmgr.stage_allowed) || u_pushout.credited) begin
      decide_ok &= pool_t'(u_pushout.excess_after) <=
          pool_t'(u_admit.u_counters.excess[u_pushout.victim_class]) -
          pool_t'({1'b0, u_pushout.victim_cells});
    end
    // While a decision or run stands, nothing but the victim in flight moves
    // the class figures pushout judged it by
    if (((u_pushout.staging && u_qmgr.stage_allowed) || u_pushout.credited) &&
        ((u_admit.state == 4'd1) || (u_admit.state == 4'd3))) begin
      decide_ok &= (pool_t'(u_pushout.excess_after) ==
                    pool_t'(u_admit.u_counters.excess[u_pushout.victim_class]) -
                    pool_t'({1'b0, u_pushout.victim_cells})) &&
          (pool_t'(u_pushout.victim_gain) ==
           max_pool('0, pool_t'(u_admit.u_counters.excess[u_pushout.victim_class])));
    end
    if (u_admit.state == 4'd2) begin
      decide_ok &= (u_admit.u_counters.total_charge_enable == u_admit.admit_q) &&
          (!u_admit.admit_q ||
           (pool_t'({1'b0, cls.total}) + pool_t'({1'b0, u_admit.arrival_cells}) <=
            pool_t'(NumCells)));
    end else if (u_admit.state == 4'd3) begin
      decide_ok &= u_admit.u_counters.total_charge_enable;
    end else begin
      decide_ok &= !u_admit.u_counters.total_charge_enable;
    end
    deficit_ok = !u_pushout.credited || (u_pushout.victim_fits == (u_pushout.deficit_after <= 0));
    if (u_admit.state == 4'd3) begin
      deficit_ok &= (po.start ? pool_t'({1'b0, u_admit.deficit_q}) : pool_t'(u_pushout.deficit)) >=
          need_now - free_now;
      if (u_pushout.staging && u_qmgr.stage_accepted && u_qmgr.stage_unlink) begin
        deficit_ok &= (victim_taken <= victim_gain) && po.victim_classes[u_pushout.victim_class];
      end
      if (u_pushout.credited) begin
        deficit_ok &= pool_t'(u_pushout.deficit_after) >= need_now - free_now - victim_gain;
      end
    end
  end

  // Pools in use within what COMMIT accepts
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

  // Map walk: one queue read a cycle, its cells moved a cycle later

  always_comb begin
    queue_t applied;
    class_t old_class;
    applied = u_admit.walk_queue - 1'b1;
    old_class = cls.queue_class[applied];
    walk_ok = (u_admit.walk_guard == ((u_admit.state == 4'd5) || (u_admit.state == 4'd6))) &&
        ((u_admit.state == 4'd6) || (u_admit.walk_queue == '0)) &&
        (u_admit.walk_select ==
               ((u_admit.state == 4'd7) ? '0 : (NumQueues'(1) << u_admit.walk_queue)));
    for (int k = 0; k < NumClasses; k++) begin
      if (!u_admit.walk_apply || (old_class == u_admit.walk_apply_class)) begin
        walk_ok &= u_admit.walk_delta[k] == '0;
      end else if (u_admit.walk_apply_class == class_t'(k)) begin
        walk_ok &= u_admit.walk_delta[k] == excess_t'(qstate.cell_count[applied]);
      end else if (old_class == class_t'(k)) begin
        walk_ok &= u_admit.walk_delta[k] == -excess_t'(qstate.cell_count[applied]);
      end
    end
    if (u_admit.walk_apply) begin
      walk_ok &= (u_admit.walk_apply_select == (NumQueues'(1) << applied));
    end
  end

  // One-hot copies of the map
  logic [NumQueues-1:0] select_ok;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      select_ok[q] = 1'b1;
      for (int k = 0; k < NumClasses; k++) begin
        select_ok[q] &= u_admit.queue_select[q][k] == (u_admit.queue_class[q] == class_t'(k));
      end
    end
  end

  // The request under decision is the one the packet source waits on
  logic arrival_ok;

  assign deciding = (u_admit.state == 4'd1) || (u_admit.state == 4'd2) || (u_admit.state == 4'd3);

  always_comb begin
    arrival_ok = (u_ingress.waiting == deciding) && !(u_ingress.requesting && u_ingress.waiting) &&
        (!u_admit.ready || (u_admit.state == 4'd0));
    if (u_ingress.waiting) begin
      arrival_ok &= (u_admit.arrival_cells == cells_of(u_ingress.request.length)) &&
          (u_admit.arrival_class == cls.queue_class[u_ingress.request.queue]);
    end
    for (int k = 0; k < NumClasses; k++) begin
      arrival_ok &= !u_ingress.waiting ||
          (u_admit.arrival_select[k] == (u_admit.arrival_class == class_t'(k)));
    end
  end

  // Redundant copies of the counters against the pools in use
  always_comb begin
    claimed_sum   = '0;
    occupancy_sum = '0;
    pending_sum   = '0;
    for (int k = 0; k < NumClasses; k++) begin
      count_t claim_reserve;
      claim_reserve = u_admit.pool[k].reserve +
          (u_admit.pool[k].lossless ? u_admit.pool[k].headroom : '0);
      claimed_sum += tally_t'(u_admit.u_counters.claimed[k]);
      occupancy_sum += tally_t'(u_admit.u_counters.occupancy[k]);
      pending_sum += tally_t'(u_admit.u_counters.pending[k]);
      apply_ok[k] = u_admit.u_counters.apply_enable[k] ==
          (u_admit.u_counters.total_apply_enable && (u_admit.u_counters.pending[k] != '0));
      redundant_ok[k] =
          (tally_t'(u_admit.u_counters.excess[k]) ==
           tally_t'(u_admit.u_counters.occupancy[k]) - tally_t'(u_admit.pool[k].reserve));
      redundant_ok[NumClasses+k] =
          (tally_t'(u_admit.u_counters.over_headroom[k]) ==
           tally_t'(u_admit.u_counters.occupancy[k]) - tally_t'(u_admit.pool[k].reserve) -
           tally_t'(u_admit.pool[k].headroom));
      redundant_ok[2*NumClasses+k] =
          (tally_t'(u_admit.u_counters.flight_excess[k]) ==
           tally_t'(u_admit.u_counters.in_flight[k]) - tally_t'(u_admit.pool[k].reserve));
      redundant_ok[3*NumClasses+k] =
          (tally_t'(u_admit.u_counters.flight_excess_late[k]) ==
           tally_t'(u_admit.u_counters.in_flight_late[k]) - tally_t'(u_admit.pool[k].reserve));
      redundant_ok[4*NumClasses+k] = (u_admit.u_counters.reserved[k] == claim_reserve);
      redundant_ok[5*NumClasses+k] =
          (u_admit.u_counters.claimed[k] ==
           ((u_admit.u_counters.occupancy[k] > claim_reserve) ?
            u_admit.u_counters.occupancy[k] : claim_reserve));
    end
  end

  always_comb begin
    if (rst_n) begin
      lemma_counts : assert (counts_bounded);
      lemma_occupancy : assert (occupancy_ok == '1);
      lemma_in_flight : assert (in_flight_ok == '1);
      lemma_redundant : assert (redundant_ok == '1);
      lemma_total :
      assert ((tally_t'(u_admit.u_counters.total) == occupancy_sum) &&
                            (tally_t'(u_admit.u_counters.pending_total) == pending_sum) &&
                            (u_admit.u_counters.total_charge_enable ==
                             (u_admit.u_counters.charge_enable != '0)) &&
                            ((u_admit.u_counters.victim_enable == '0) ||
                             u_admit.u_counters.total_victim_enable) &&
                            (apply_ok == '1) &&
                            (u_admit.u_counters.total_victim_enable == (u_admit.state == 4'd3)) &&
                            (u_admit.u_counters.charge_enable ==
                             (u_admit.u_counters.total_charge_enable ? u_admit.arrival_select : '0)) &&
                            (!(u_pushout.staging || u_pushout.credited) ||
                             po.victim_classes[u_pushout.victim_class]) &&
                            (u_admit.u_counters.victim_enable ==
                             ((u_admit.state == 4'd3) ? u_admit.arrival_lower : '0)) &&
                            ((u_admit.u_counters.charge_now | u_admit.u_counters.charge_at_end) ==
                             u_admit.u_counters.charge_enable) &&
                            ((u_admit.u_counters.apply_now | u_admit.u_counters.apply_at_end) ==
                             u_admit.u_counters.apply_enable) &&
                            ((u_admit.u_counters.charge_now == '0) || (u_admit.state == 4'd2)) &&
                            ((u_admit.u_counters.charge_at_end == '0) || (u_admit.state == 4'd3)) &&
                            ((u_admit.u_counters.apply_at_end == '0) || (u_admit.state == 4'd3)) &&
                            ((u_admit.u_counters.apply_now == '0) || (u_admit.state != 4'd3)));
      lemma_stand_ins :
      assert ((u_deq.count <= 2'd1) &&
                                (3'(u_ingress.count) + 3'(u_ingress.requesting || u_ingress.waiting) <=
                                 3'd2) &&
                                (stand_ins_ok == '1) && (!u_deq.offering || (u_deq.count != '0)) &&
                                (!(pkt.valid || (u_qmgr.stage_valid && !u_qmgr.stage_unlink)) ||
                                 (u_deq.count == '0)));
      lemma_late : assert (late_ok == '1);
      lemma_writing : assert (writing_ok);
      lemma_select : assert (select_ok == '1);
      lemma_pool : assert (pool_ok);
      lemma_arrival : assert (arrival_ok);
      lemma_decide : assert (decide_ok);
      lemma_deficit : assert (deficit_ok);
      lemma_run : assert ((u_pushout.run == ((u_admit.state == 4'd3) && !po.start)) &&
                          (!po.start || (u_admit.state == 4'd3)) &&
                          (!u_pushout.decided || (u_admit.state != 4'd1)));
      lemma_lists : assert (lists_ok == '1);
    end
  end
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

  // A pop taken in the descriptor cycle of an unlink of its queue, with both accepted
  logic   unlink_staged;
  queue_t unlink_staged_queue;
  logic   pop_behind_unlink;
  logic   pop_behind_evict;
  logic   seen_pop_behind_unlink;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unlink_staged          <= 1'b0;
      pop_behind_unlink      <= 1'b0;
      pop_behind_evict       <= 1'b0;
      seen_pop_behind_unlink <= 1'b0;
    end else begin
      unlink_staged <= unlink.valid && unlink.ready;
      pop_behind_unlink <= unlink_staged && pop.valid && pop.ready &&
          (pop.queue == unlink_staged_queue);
      pop_behind_evict <= pop_behind_unlink && unlink.done && unlink.accepted;
      seen_pop_behind_unlink <= seen_pop_behind_unlink ||
          (pop_behind_evict && pop.done && pop.accepted);
    end
    unlink_staged_queue <= unlink.queue;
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
  reach_refused_wait :
  assert property (@(posedge clk) (!rst_n || !(audio_shaped && waited_past_refusal[0])));
  reach_pop_behind_unlink :
  assert property (@(posedge clk) (!rst_n || !seen_pop_behind_unlink));
`endif

`ifdef UTM_FORMAL_PROGRESS
  // Progress: every backlogged queue and, with audio shaped, every eligible class within its bound
  progress_queue :
  assert property (@(posedge clk) (!rst_n || (queue_late == '0)));
  progress_low_class :
  assert property (@(posedge clk) (!rst_n || !low_class_late));
  progress_audio :
  assert property (@(posedge clk) (!rst_n || !audio_late));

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
  logic head_stand_ins_ok;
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
    head_stand_ins_ok = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      head_stand_ins_ok &= (qstate.head_length[q] >= len_t'(MinLenBytes)) &&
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
      lemma_head_lengths : assert (head_stand_ins_ok);
      lemma_owed : assert (owed_in_bound == '1);
      lemma_copies : assert (copies_ok);
    end
  end
`endif
`endif

endmodule
