// Ghost models and their views, shared by the proof properties and their twins
  // Ghost models
  logic [NumCells-1:0] used;
  cell_t owner[NumCells];
  logic [NumCells-1:0] has_next;
  pkt_state_e state[NumCells];
  logic [NumCells-1:0] used_now;
  logic [NumCells-1:0] has_prev_now;
  pkt_state_e state_now[NumCells];
  logic [NumCells-1:0] taken_last;
  logic [NumCells-1:0] recycled;
  count_t writing_count;
  count_t link_cells;

  utm_ghost_cells u_ghost_cells (
      .clk           (clk),
      .rst_n         (rst_n),
      .cells         (cells),
      .qlink         (qlink),
      .pkt           (pkt),
      .unlink        (unlink),
      .discard_splice(discard_splice),
      .release_splice(release_splice),
      .pushout_splice(pushout_splice),
      .used          (used),
      .owner         (owner),
      .has_next      (has_next),
      .state         (state),
      .used_now      (used_now),
      .has_prev_now  (has_prev_now),
      .state_now     (state_now),
      .taken_last    (taken_last),
      .recycled      (recycled),
      .writing_count (writing_count),
      .link_cells    (link_cells)
  );
  queue_t ghost_pop_queue;
  queue_t ghost_evict_queue;
  cell_t ghost_evict_named;
  count_t queue_count[NumQueues];
  cell_t queue_head[NumQueues];
  cell_t queue_tail[NumQueues];
  count_t view_count[NumQueues];
  cell_t view_head[NumQueues];
  cell_t view_tail[NumQueues];
  count_t view_cells[NumQueues];
  cell_t pkt_last[NumCells];
  len_t pkt_length[NumCells];

  utm_ghost_queues u_ghost_queues (
      .clk        (clk),
      .rst_n      (rst_n),
      .qlink      (qlink),
      .pkt        (pkt),
      .unlink     (unlink),
      .pop_queue  (ghost_pop_queue),
      .evict_queue(ghost_evict_queue),
      .evict_named(ghost_evict_named),
      .count      (queue_count),
      .head       (queue_head),
      .tail       (queue_tail),
      .view_count (view_count),
      .view_head  (view_head),
      .view_tail  (view_tail),
      .view_cells (view_cells),
      .last       (pkt_last),
      .length     (pkt_length)
  );

  logic [4:0] list_rules;

  utm_ghost_lists u_ghost_lists (
      .clk     (clk),
      .rst_n   (rst_n),
      .qlink   (qlink),
      .pop     (pop),
      .unlink  (unlink),
      .pkt     (pkt),
      .cls     (cls),
      .qstate  (qstate),
      .rules_ok(list_rules)
  );

  logic egress_empty;
  logic egress_full;
  logic egress_beat;
  logic egress_first_beat;
  logic egress_user_match;
  logic egress_last_match;
  logic egress_keep_match;

  utm_ghost_egress u_ghost_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .pkt          (pkt),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .empty        (egress_empty),
      .full         (egress_full),
      .beat         (egress_beat),
      .first_beat   (egress_first_beat),
      .user_match   (egress_user_match),
      .last_match   (egress_last_match),
      .keep_match   (egress_keep_match)
  );

  class_pool_cfg_t pool[NumClasses];

  utm_ghost_config u_ghost_config (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .pool (pool)
  );

  logic   arrival_pending;
  logic   run_active;
  class_t run_class;
  logic   run_now;
  logic   arrival_started;
  logic   arrival_evicted;
  pool_t  margin_best;
  logic   pushout_mode;

  utm_ghost_admission u_ghost_admission (
      .clk         (clk),
      .rst_n       (rst_n),
      .adm         (adm),
      .po          (po),
      .unlink      (unlink),
      .cls         (cls),
      .pool        (pool),
      .pending     (arrival_pending),
      .run_active  (run_active),
      .run_class   (run_class),
      .run_now     (run_now),
      .started     (arrival_started),
      .evicted     (arrival_evicted),
      .margin_best (margin_best),
      .pushout_mode(pushout_mode)
  );
  localparam int unsigned ClassWaitWidth = 6;
  localparam int unsigned WaitCycleWidth = 10;

  logic [ClassWaitWidth-1:0] waited[NumClasses];
  logic [WaitCycleWidth-1:0] wait_cycles[NumClasses];
  queue_wait_t class_refused[NumClasses];
  logic [NumClasses-1:0] waited_past_refusal;
  queue_wait_t queue_waited[NumQueues];
  queue_wait_t queue_bound[NumQueues];
  logic [NumQueues-1:0] queue_bounded;
  logic class_bounded;

  // The scheduler's deficits, driven by each module that includes this file
  logic signed [QuantumWidth+1:0] sched_queue_deficit[NumQueues];
  logic signed [QuantumWidth+1:0] sched_class_deficit[NumClasses];

  utm_ghost_progress #(
      .WaitWidth (ClassWaitWidth),
      .CycleWidth(WaitCycleWidth)
  ) u_ghost_progress (
      .clk                (clk),
      .rst_n              (rst_n),
      .pop                (pop),
      .pkt                (pkt),
      .qstate             (qstate),
      .cls                (cls),
      .cfg                (cfg),
      .pause_rx           (pause_rx),
      .m_axis_tready      (m_axis_tready),
      .queue_deficit      (sched_queue_deficit),
      .class_deficit      (sched_class_deficit),
      .waited             (waited),
      .wait_cycles        (wait_cycles),
      .class_refused      (class_refused),
      .waited_past_refusal(waited_past_refusal),
      .queue_waited       (queue_waited),
      .queue_bound        (queue_bound),
      .queue_bounded      (queue_bounded),
      .class_bounded      (class_bounded)
  );

  // Audio is the top class. Shaped to at most a quarter byte per cycle with a
  // burst of 64 bytes, it can take at most two decisions in a row (each costs
  // 64 bytes or more and needs a bucket of zero or more), and we allow one
  // more for a decision already under way. Audio itself, being strict, waits
  // for at most the one decision under way. Both bounds gain the refusal term
  // of the class.
  localparam int unsigned Audio = NumClasses - 1;
  localparam int unsigned AudioRateMax = 1 << (RateFracBits - 2);
  localparam int unsigned AudioBurstMax = 64;
  localparam int unsigned LowClassWait = 3;
  localparam int unsigned AudioWait = 1;

  // A wait through refused pops can outlast the audio bucket, which regains a
  // 64-byte decision every 256 cycles, so class 0 is owed one more decision
  // for each 256 cycles of its wait. No bounded task runs that long.
  localparam int unsigned AudioRefillShift = $clog2((AudioBurstMax << RateFracBits) / AudioRateMax);

  logic audio_shaped;
  logic low_class_rule;
  queue_wait_t low_class_bound;
  queue_wait_t audio_bound;
  logic low_class_late;
  logic audio_late;

  assign audio_shaped = cfg.class_sched[Audio].strict && cfg.class_sched[Audio].shaped &&
      (cfg.class_sched[Audio].rate <= RateWidth'(AudioRateMax)) &&
      (cfg.class_sched[Audio].burst <= BurstWidth'(AudioBurstMax));

  // Saturated terms lift the bound, and so do settings outside its premise
  assign low_class_bound = (!class_bounded || (class_refused[0] == '1) ||
                            (wait_cycles[0] == '1)) ? '1 :
      QueueWaitWidth'(LowClassWait) + QueueWaitWidth'(wait_cycles[0] >> AudioRefillShift) +
      class_refused[0];
  assign audio_bound = (!class_bounded || (class_refused[Audio] == '1)) ? '1 :
      QueueWaitWidth'(AudioWait) + class_refused[Audio];
  // The low-class bound counts audio as the only other class, which holds at
  // the formal size alone. At larger sizes class 0 also waits for classes 1 and up.
  assign low_class_rule = audio_shaped && (NumClasses == 2);
  assign low_class_late = low_class_rule && (QueueWaitWidth'(waited[0]) > low_class_bound);
  assign audio_late = audio_shaped && (QueueWaitWidth'(waited[Audio]) > audio_bound);

  // Backlogged queues passed more often than their bound
  logic [NumQueues-1:0] queue_late;
  logic [NumQueues-1:0] queue_at_bound;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_late[q] = queue_bounded[q] && (queue_waited[q] > queue_bound[q]);
      queue_at_bound[q] = queue_bounded[q] && (queue_bound[q] != '0) &&
          (queue_waited[q] == queue_bound[q]);
    end
  end

  // Event decodes
  logic   take;
  logic   chain;
  logic   open;
  logic   link;
  logic   evict;
  logic   discard_go;
  logic   release_go;
  logic   pushout_go;
  cell_t  chain_owner;
  logic   link_size_ok;
  class_t victim_class;

  assign take = cells.free_valid && cells.free_take;
  assign chain = cells.chain_valid;
  assign open = qlink.open_valid;
  assign link = qlink.valid && qlink.ready;
  assign evict = unlink.done && unlink.accepted;
  assign discard_go = discard_splice.valid && discard_splice.ready;
  assign release_go = release_splice.valid && release_splice.ready;
  assign pushout_go = pushout_splice.valid && pushout_splice.ready;
  assign chain_owner = owner[cells.chain_cell];
  assign link_size_ok = (link_cells == count_t'(cells_of(qlink.length)));
  assign victim_class = cls.queue_class[ghost_evict_queue];

  // Class counters within the buffer, in-flight cells within occupancy
  logic counts_bounded;

  always_comb begin
    counts_bounded = (cls.total <= count_t'(NumCells));
    for (int k = 0; k < NumClasses; k++) begin
      counts_bounded &= (cls.occupancy[k] <= count_t'(NumCells)) &&
          (cls.in_flight[k] <= cls.occupancy[k]);
    end
  end

  // Queue registers against the ghost lists
  logic [NumQueues-1:0] count_match;
  logic [NumQueues-1:0] head_match;
  logic [NumQueues-1:0] tail_match;
  logic [NumQueues-1:0] cells_match;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      count_match[q] = (qstate.pkt_count[q] == view_count[q]) &&
          (qstate.nonempty[q] == (view_count[q] != '0));
      head_match[q] = (view_count[q] == '0) || ((qstate.head[q] == view_head[q]) &&
          (qstate.head_length[q] == pkt_length[view_head[q]]));
      tail_match[q] = (view_count[q] == '0) || ((qstate.tail[q] == view_tail[q]) &&
          (qstate.tail_length[q] == pkt_length[view_tail[q]]));
      cells_match[q] = (qstate.cell_count[q] == view_cells[q]);
    end
  end
