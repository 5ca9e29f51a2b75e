// Concurrent twins of the proof properties, bound to utm_top for simulation
module utm_formal_props_sva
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

  // A credit reaches the stored deficit one cycle late
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      sched_queue_deficit[q] = u_sched.u_queues.stored[q] +
          (u_sched.u_queues.owing[q] ? $signed({2'b00, u_sched.u_queues.owed_quantum[q]}) : '0);
    end
  end
  assign sched_class_deficit = u_sched.class_deficit;

  // Cells: free or in exactly one packet
  cells_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) cells.free_valid |-> !used[cells.free_cell]);
  cells_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) cells.free_take |-> cells.free_valid);
  cells_open_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      open |-> (used_now[qlink.open_first] && !has_prev_now[qlink.open_first] && (state[qlink.open_first] == PktIdle) && (writing_count == '0)));
  cells_chain_from_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain |-> (used[cells.chain_cell] && !has_next[cells.chain_cell] && (state_now[chain_owner] == PktWriting)));
  cells_chain_to_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain |-> (used_now[cells.chain_next] && !has_prev_now[cells.chain_next] && (state_now[cells.chain_next] == PktIdle) && (cells.chain_next != cells.chain_cell)));
  cells_link_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      link |-> ((state[qlink.first] == PktWriting) && used[qlink.last] && (owner[qlink.last] == qlink.first) && !has_next[qlink.last] && link_size_ok));
  cells_handoff_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt.valid |-> ((state[pkt.desc.first] == PktLinked) && (owner[pkt.desc.last] == pkt.desc.first) && !has_next[pkt.desc.last]));
  cells_evict_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> ((state[unlink.victim_first] == PktLinked) && (owner[unlink.victim_last] == unlink.victim_first) && !has_next[unlink.victim_last]));
  cells_release_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt.released |-> (state[pkt.released_first] == PktReading));
  cells_discard_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_go |-> ((state[discard_splice.first] == PktWriting) && used[discard_splice.last] && (owner[discard_splice.last] == discard_splice.first) && !has_next[discard_splice.last]));
  cells_release_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_go |-> (((state[release_splice.first] == PktReleased) || ((state[release_splice.first] == PktReading) && pkt.released && (pkt.released_first == release_splice.first))) && used[release_splice.last] && (owner[release_splice.last] == release_splice.first) && !has_next[release_splice.last]));
  cells_pushout_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      pushout_go |-> ((state[pushout_splice.first] == PktEvicted) && used[pushout_splice.last] && (owner[pushout_splice.last] == pushout_splice.first) && !has_next[pushout_splice.last]));

  // Cells taken but in no live packet. The writer opens a packet or chains a
  // cell one cycle after the take. The cell map is walked once at each edge,
  // on the values from before it as a concurrent check samples them, because
  // a walk at every change of the map costs the simulator far more.
  int loose_cell;

  always @(posedge clk) begin
    loose_cell = -1;
    for (int c = 0; c < NumCells; c++) begin
      if (used[c] && !taken_last[c] && (state[owner[c]] == PktIdle)) loose_cell = c;
    end
    if (rst_n) begin
      cells_in_one_packet :
      assert (loose_cell < 0)
      else $error("cell %0d is taken but in no live packet", loose_cell);
    end
  end

  // Packets: none lost, duplicated or reordered within a queue
  order_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt.valid |-> ((queue_count[ghost_pop_queue] != '0) && (pkt.desc.first == queue_head[ghost_pop_queue]) && (pkt.desc.last == pkt_last[pkt.desc.first]) && (pkt.desc.length == pkt_length[pkt.desc.first])));
  order_evict_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> ((queue_count[ghost_evict_queue] != '0) && (unlink.victim_first == ghost_evict_named) && (unlink.victim_first == queue_tail[ghost_evict_queue]) && (unlink.victim_last == pkt_last[unlink.victim_first]) && (unlink.victim_length == pkt_length[unlink.victim_first])));
  order_count_match :
  assert property (@(posedge clk) disable iff (!rst_n) (count_match == '1));
  order_head_match :
  assert property (@(posedge clk) disable iff (!rst_n) (head_match == '1));
  order_tail_match :
  assert property (@(posedge clk) disable iff (!rst_n) (tail_match == '1));
  order_cells_match :
  assert property (@(posedge clk) disable iff (!rst_n) (cells_match == '1));

  // The rules that the queue manager stand-in of the fit tasks keeps
  order_list_rules :
  assert property (@(posedge clk) disable iff (!rst_n) (list_rules == '1));

  // Egress: packets leave whole, in handoff order, with their queue and class
  order_egress_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !egress_empty);
  order_egress_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && egress_first_beat |-> egress_user_match);
  order_egress_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> egress_last_match);
  order_egress_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> egress_keep_match);
  order_egress_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt.valid && egress_full |-> egress_beat && m_axis_tlast);

  // Pushout: victims of lower lossy classes only, never written or read
  pushout_arrival_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      po.start |-> (arrival_pending && pushout_mode));
  pushout_unlink_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) unlink.valid |-> run_now);
  pushout_victim_lower :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> (run_active && (victim_class < run_class)));
  pushout_victim_lossy :
  assert property (@(posedge clk) disable iff (!rst_n) evict |-> !pool[victim_class].lossless);
  pushout_victim_not_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> !(qstate.writing_valid && (qstate.writing_first == unlink.victim_first)));
  pushout_victim_not_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> !((qstate.reading_valid[0] && (qstate.reading_first[0] == unlink.victim_first)) || (qstate.reading_valid[1] && (qstate.reading_first[1] == unlink.victim_first))));
  pushout_victim_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> ((queue_count[ghost_evict_queue] != '0) && (unlink.victim_first == queue_tail[ghost_evict_queue])));

  // Admission: an arrival that cannot fit evicts nothing
  fit_evict_for_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) evict |-> arrival_pending);
  fit_start_for_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      po.start |-> (arrival_pending && pushout_mode && (margin_best >= 0)));
  fit_refused_keeps_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm.resp_valid && !adm.resp_admit |-> !arrival_started && !arrival_evicted);
  fit_unfit_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm.resp_valid && arrival_pending && pushout_mode && (margin_best < 0) |-> !adm.resp_admit);
  fit_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) counts_bounded);

  // Progress: every backlogged queue and, with audio shaped, every eligible class within its bound
  progress_queue :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_late == '0));
  progress_low_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_class_rule |-> (QueueWaitWidth'(waited[0]) <= low_class_bound));
  progress_audio :
  assert property (@(posedge clk) disable iff (!rst_n)
      audio_shaped |-> (QueueWaitWidth'(waited[Audio]) <= audio_bound));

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


  // Events the proofs must reach, as covers
  reach_cells :
  cover property (@(posedge clk) disable iff (!rst_n)
      seen_link && seen_discard && seen_release && seen_evict_splice);
  reach_recycle :
  cover property (@(posedge clk) disable iff (!rst_n) seen_recycle);
  reach_order :
  cover property (@(posedge clk) disable iff (!rst_n) seen_deep_pop && seen_deep_evict);
  reach_egress :
  cover property (@(posedge clk) disable iff (!rst_n) seen_deep_pop && seen_egress);
  reach_pushout :
  cover property (@(posedge clk) disable iff (!rst_n) seen_evict);
  reach_fit :
  cover property (@(posedge clk) disable iff (!rst_n) seen_refusal && seen_run_admit);
  reach_progress :
  cover property (@(posedge clk) disable iff (!rst_n) seen_low_wait && seen_audio_wait);
  reach_queue_bound :
  cover property (@(posedge clk) disable iff (!rst_n) (queue_at_bound != '0));

endmodule

bind utm_top utm_formal_props_sva u_formal_props_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .adm           (adm),
    .cells         (cells),
    .qlink         (qlink),
    .pop           (pop),
    .pkt           (pkt),
    .unlink        (unlink),
    .qstate        (qstate),
    .cls           (cls),
    .po            (po),
    .cfg           (cfg),
    .discard_splice(discard_splice),
    .release_splice(release_splice),
    .pushout_splice(pushout_splice),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .pause_rx      (pause_rx)
);
