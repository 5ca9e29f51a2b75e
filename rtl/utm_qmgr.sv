// Per-queue doubly linked packet lists, with the ends and counts of every queue
// in flops and each packet's neighbours in the descriptor RAM at its first
// cell. One operation starts per cycle, an unlink ahead of pops and links in
// turn. A link updates the registers at once, while a pop or an unlink reads
// its descriptor and updates them a cycle later, once its check is known.
module utm_qmgr
  import utm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          utm_qlink_if.qmgr  qlink,
          utm_pop_if.qmgr    pop,
          utm_unlink_if.qmgr unlink,
          utm_pkt_if.qmgr    pkt,
          utm_class_if.user  cls,
          utm_qstate_if.qmgr qstate
);

  typedef struct packed {
    cell_t next;
    len_t  next_length;
    cell_t prev;
    len_t  prev_length;
    cell_t last;
  } desc_t;

  localparam int unsigned DescWidth = $bits(desc_t);
  localparam int unsigned WriteDepth = 4;

  localparam desc_t NextMask = '{
      next: '1,
      next_length: '1,
      prev: '0,
      prev_length: '0,
      last: '0
  };

  // Queue registers
  cell_t                      head                [NumQueues];
  len_t                       head_length         [NumQueues];
  cell_t                      tail                [NumQueues];
  len_t                       tail_length         [NumQueues];
  count_t                     pkt_count           [NumQueues];
  count_t                     cell_count          [NumQueues];
  logic       [NumQueues-1:0] nonempty;

  // Arbitration
  logic                       busy;
  queue_t                     busy_queue;
  logic                       link_ready;
  class_t                     link_class;
  logic                       link_blocked;
  logic                       link_eligible;
  logic                       pop_guarded;
  logic                       pop_eligible;
  logic                       unlink_eligible;
  logic                       link_go;
  logic                       pop_go;
  logic                       unlink_go;
  logic                       read_pick_pop;
  logic                       read_candidate;
  logic                       pop_turn;

  // Link
  queue_t                     link_queue;
  logic                       link_into_empty;
  pkt_cells_t                 link_cells;

  // Pop checks
  queue_t                     pop_queue;
  pkt_cells_t                 pop_cells;
  logic                       pop_limited;
  logic                       pop_fits;

  // Unlink checks
  queue_t                     unlink_queue;
  logic                       unlink_tail_match;
  logic                       unlink_accept;

  // Checks after the other kind of operation, now in its descriptor cycle on the same queue
  logic                       pop_after_unlink;
  logic                       unlink_after_pop;
  logic                       read_after_other;
  count_t                     read_count;

  // Descriptor read in flight
  logic                       stage_valid;
  logic                       stage_unlink;
  logic                       stage_after_other;
  logic                       stage_allowed;
  logic                       stage_allowed_alone;
  logic                       stage_allowed_after;
  logic                       stage_accepted;
  class_t                     stage_class;
  logic                       stage_single;
  logic                       stage_single_alone;
  logic                       stage_single_after;
  logic                       stage_other_done;
  queue_t                     stage_queue;
  logic       [NumQueues-1:0] stage_select;
  cell_t                      stage_first;
  len_t                       stage_length;
  desc_t                      stage_forward_data  [        2];
  desc_t                      stage_forward_mask  [        2];
  desc_t                      forward_pick_data;
  desc_t                      forward_pick_mask;
  desc_t                      read_desc;
  pkt_cells_t                 stage_cells;
  logic                       stage_pop_done;
  logic                       stage_unlink_done;

  // Descriptor RAM and write queue
  logic                       read_valid;
  cell_t                      read_addr;
  desc_t                      ram_rd_data;
  logic       [          1:0] write_valid;
  cell_t                      write_addr          [        2];
  logic       [DescWidth-1:0] write_data          [        2];
  logic       [DescWidth-1:0] write_mask          [        2];
  logic                       write_room;
  cell_t                      candidate_addr      [        2];
  logic       [DescWidth-1:0] forward_data        [        2];
  logic       [DescWidth-1:0] forward_mask        [        2];
  logic                       ram_wr_en;
  cell_t                      ram_wr_addr;
  logic       [DescWidth-1:0] ram_wr_data;
  logic       [DescWidth-1:0] ram_wr_mask;

  // Queue held by a descriptor read, whatever its slack check gives. An
  // unconfirmed unlink holds nothing, as it will have no effect.
  assign busy = stage_valid && stage_allowed && (!stage_unlink || unlink.confirm);
  assign busy_queue = stage_queue;

  assign link_queue = qlink.queue;
  assign pop_queue = pop.queue;
  assign unlink_queue = unlink.queue;

  // While the map walk moves a queue, the cycle before it and its own cycle take no pop of it
  assign pop_guarded = cls.walk_guard &&
      (pop_queue == cls.walk_queue || pop_queue == cls.walk_queue + 1'b1);

  // The hold arrives late from admission, so it only gates the link at the end.
  // An unlink waits only for another unlink of its queue, and a pop only for a
  // pop of its queue, so a pushout run that unlinks every second cycle leaves
  // a pop of its queue the cycles in between.
  assign link_ready = qlink.valid && write_room && !(busy && (busy_queue == link_queue));
  assign link_class = cls.queue_class[link_queue];
  assign link_blocked = cls.link_hold[link_class];
  assign link_eligible = link_ready && !link_blocked;
  assign pop_eligible = pop.valid && !(busy && !stage_unlink && (busy_queue == pop_queue)) &&
      !pop_guarded;
  assign unlink_eligible = unlink.valid && !(busy && stage_unlink && (busy_queue == unlink_queue));

  // Unlink first, then pop and link in turn
  always_comb begin
    link_go   = 1'b0;
    pop_go    = 1'b0;
    unlink_go = 1'b0;
    if (unlink_eligible) begin
      unlink_go = 1'b1;
    end else if (pop_eligible && (pop_turn || !link_eligible)) begin
      pop_go = 1'b1;
    end else if (link_eligible) begin
      link_go = 1'b1;
    end
    if (!rst_n) begin
      link_go   = 1'b0;
      pop_go    = 1'b0;
      unlink_go = 1'b0;
    end
  end

  assign qlink.ready = link_go;
  assign pop.ready = pop_go;
  assign unlink.ready = unlink_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_turn <= 1'b0;
    end else if (link_go) begin
      pop_turn <= 1'b1;
    end else if (pop_go) begin
      pop_turn <= 1'b0;
    end
  end

  // Link writes
  assign link_into_empty = !nonempty[link_queue];
  assign link_cells = cells_of(qlink.length);

  always_comb begin
    desc_t entry;
    desc_t update;
    entry = '{
        next: '0,
        next_length: '0,
        prev: tail[link_queue],
        prev_length: tail_length[link_queue],
        last: qlink.last
    };
    update = '{
        next: qlink.first,
        next_length: qlink.length,
        prev: '0,
        prev_length: '0,
        last: '0
    };
    write_valid[0] = link_go;
    write_valid[1] = link_go && !link_into_empty;
    write_addr[0] = qlink.first;
    write_addr[1] = tail[link_queue];
    write_data[0] = entry;
    write_data[1] = update;
    write_mask[0] = '1;
    write_mask[1] = NextMask;
  end

  assign pop_cells = cells_of(head_length[pop_queue]);

  assign unlink_tail_match = tail[unlink_queue] == unlink.victim;
  assign unlink_accept = nonempty[unlink_queue] && unlink_tail_match;

  // A pop and an unlink of one queue in consecutive cycles. The one in its
  // descriptor cycle moves only its own end, unless it takes the last packet,
  // so the later one keeps both outcomes and picks one with the earlier one's
  // strobe in its own descriptor cycle.
  assign pop_after_unlink = stage_valid && stage_unlink && (stage_queue == pop_queue);
  assign unlink_after_pop = stage_valid && !stage_unlink && (stage_queue == unlink_queue);
  assign read_after_other = read_pick_pop ? pop_after_unlink : unlink_after_pop;
  assign read_count = read_pick_pop ? pkt_count[pop_queue] : pkt_count[unlink_queue];

  // The read is issued before any check, and a refused operation ignores its data
  assign read_valid = pop_go || unlink_go;

  // Read address and forwarding go ahead of the grant
  assign read_pick_pop = !unlink_eligible;
  assign read_candidate = pop_eligible || unlink_eligible;
  assign candidate_addr[0] = tail[unlink_queue];
  assign candidate_addr[1] = head[pop_queue];
  assign read_addr = read_pick_pop ? candidate_addr[1] : candidate_addr[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= pop_go || unlink_go;
    end
  end

  always_ff @(posedge clk) begin
    // Loaded for any candidate, and used only while stage_valid
    if (read_candidate) begin
      stage_unlink <= !read_pick_pop;
      stage_after_other <= read_after_other;
      stage_queue <= read_pick_pop ? pop_queue : unlink_queue;
      for (int q = 0; q < NumQueues; q++) begin
        stage_select[q] <= (read_pick_pop ? pop_queue : unlink_queue) == queue_t'(q);
      end
      stage_first <= read_addr;
      stage_length <= read_pick_pop ? head_length[pop_queue] : tail_length[unlink_queue];
      stage_cells <= read_pick_pop ? pop_cells : cells_of(tail_length[unlink_queue]);
      stage_allowed_alone <= read_pick_pop ? nonempty[pop_queue] : unlink_accept;
      stage_allowed_after <= (read_count > count_t'(1)) && (read_pick_pop || unlink_tail_match);
      stage_single_alone <= read_count == count_t'(1);
      stage_single_after <= read_count == count_t'(2);
      stage_forward_data[0] <= forward_data[0];
      stage_forward_data[1] <= forward_data[1];
      stage_forward_mask[0] <= forward_mask[0];
      stage_forward_mask[1] <= forward_mask[1];
    end
  end

  // The operation that was in its descriptor cycle when this one was taken, as strobed now
  assign stage_other_done = stage_after_other &&
      (stage_unlink ? qstate.pop_done : qstate.unlink_done);
  assign stage_allowed = stage_other_done ? stage_allowed_after : stage_allowed_alone;
  assign stage_single = stage_other_done ? stage_single_after : stage_single_alone;

  // Pop slack check. Admission's slack does not yet hold a limited pop that we
  // took last cycle, so we take that one out here from our own copy, which
  // keeps the check behind flops only. The slack is signed and must be
  // sign-extended before it meets the unsigned cell counts.
  typedef logic signed [CountWidth+1:0] slack_t;

  logic       limited_popped;
  pkt_cells_t limited_cells;
  slack_t     slack_given;
  slack_t     slack_spent;
  slack_t     slack_need;
  slack_t     slack_left;

  // The class is read in the check cycle and not at the grant. The map walk
  // moves the last queue's class at the end of its final cycle without a guard,
  // and a request can be taken in the next one.
  always_comb begin
    stage_class = '0;
    for (int q = 0; q < NumQueues; q++) begin
      stage_class = stage_class | ({$bits(class_t) {stage_select[q]}} & cls.queue_class[q]);
    end
  end

  assign pop_limited = !stage_unlink && cls.slack_active && (stage_class < cls.slack_class);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limited_popped <= 1'b0;
    end else begin
      limited_popped <= stage_pop_done && pop_limited;
    end
  end

  always_ff @(posedge clk) begin
    limited_cells <= stage_cells;
  end

  assign slack_given = slack_t'($signed(cls.slack_cells));
  assign slack_spent = limited_popped ? slack_t'({1'b0, limited_cells}) : '0;
  assign slack_need = slack_t'({1'b0, stage_cells});
  assign slack_left = slack_given - slack_spent - slack_need;
  assign pop_fits = !pop_limited || (slack_left >= 0);
  assign stage_accepted = stage_allowed && (stage_unlink ? unlink.confirm : pop_fits);

  // Both candidates' forwarding is kept, so the late pick of the read stays off it
  assign forward_pick_data = stage_unlink ? stage_forward_data[0] : stage_forward_data[1];
  assign forward_pick_mask = stage_unlink ? stage_forward_mask[0] : stage_forward_mask[1];
  assign read_desc = (ram_rd_data & ~forward_pick_mask) | (forward_pick_data & forward_pick_mask);
  // Each outcome takes only its own check, so the late pop check never
  // reaches the registers that only an unlink changes
  assign stage_pop_done = stage_valid && !stage_unlink && stage_allowed && pop_fits;
  assign stage_unlink_done = stage_valid && stage_unlink && stage_allowed && unlink.confirm;

  // Queue registers
  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic   link_here;
    logic   pop_here;
    logic   unlink_here;
    logic   held_here;
    count_t pkt_count_up;
    count_t pkt_count_down;
    count_t cell_count_up;
    count_t cell_count_down;

    assign link_here = link_go && (link_queue == queue_t'(q));
    assign pop_here = stage_pop_done && stage_select[q];
    assign unlink_here = stage_unlink_done && stage_select[q];

    // A link and a pop or unlink never meet on one queue, and a queue held by
    // its descriptor cycle can only shrink. So every new value is picked by
    // early state (the hold, the queue being empty, the unlink's confirm), and
    // the late grant and pop check reach only the enables. The picks are AND-OR
    // to keep synthesis from folding them back in front of one shared sum.
    assign held_here = busy && stage_select[q];
    assign pkt_count_up = pkt_count[q] + 1'b1;
    assign pkt_count_down = pkt_count[q] - 1'b1;
    assign cell_count_up = cell_count[q] + count_t'(link_cells);
    assign cell_count_down = cell_count[q] - count_t'(stage_cells);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head[q]        <= '0;
        head_length[q] <= '0;
        tail[q]        <= '0;
        tail_length[q] <= '0;
        pkt_count[q]   <= '0;
        cell_count[q]  <= '0;
        nonempty[q]    <= 1'b0;
      end else begin
        if ((link_here && !nonempty[q]) || (pop_here && !stage_single)) begin
          head[q]        <= nonempty[q] ? read_desc.next : qlink.first;
          head_length[q] <= nonempty[q] ? read_desc.next_length : qlink.length;
        end
        if (link_here || (unlink_here && !stage_single)) begin
          tail[q]        <= held_here ? read_desc.prev : qlink.first;
          tail_length[q] <= held_here ? read_desc.prev_length : qlink.length;
        end
        if (link_here || pop_here || unlink_here) begin
          pkt_count[q] <= ({CountWidth{!held_here}} & pkt_count_up) |
              ({CountWidth{held_here}} & pkt_count_down);
          cell_count[q] <= ({CountWidth{!held_here}} & cell_count_up) |
              ({CountWidth{held_here}} & cell_count_down);
          nonempty[q] <= !held_here || !stage_single;
        end
      end
    end
  end

  // Outcomes. pop.accepted is read only with pop.done, so it takes the check
  // alone, which keeps it a flop of its own beside the other pop strobes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop.done           <= 1'b0;
      pop.accepted       <= 1'b0;
      unlink.done        <= 1'b0;
      unlink.accepted    <= 1'b0;
      pkt.valid          <= 1'b0;
      qstate.link_done   <= 1'b0;
      qstate.pop_done    <= 1'b0;
      qstate.unlink_done <= 1'b0;
    end else begin
      pop.done           <= stage_valid && !stage_unlink;
      pop.accepted       <= stage_accepted;
      unlink.done        <= stage_valid && stage_unlink;
      unlink.accepted    <= stage_unlink_done;
      pkt.valid          <= stage_pop_done;
      qstate.link_done   <= link_go;
      qstate.pop_done    <= stage_pop_done;
      qstate.unlink_done <= stage_unlink_done;
    end
  end

  always_ff @(posedge clk) begin
    if (link_go) begin
      qstate.link_queue <= link_queue;
      qstate.link_cells <= link_cells;
    end
    if (stage_pop_done) begin
      pkt.desc <= '{
          first: stage_first,
          last: read_desc.last,
          length: stage_length,
          queue: stage_queue,
          klass: cls.queue_class[stage_queue]
      };
      qstate.pop_queue <= stage_queue;
      qstate.pop_cells <= stage_cells;
    end
    if (stage_unlink_done) begin
      qstate.unlink_queue  <= stage_queue;
      qstate.unlink_cells  <= stage_cells;
      unlink.victim_first  <= stage_first;
      unlink.victim_last   <= read_desc.last;
      unlink.victim_length <= stage_length;
    end
  end

  // Published queue state
  for (genvar q = 0; q < NumQueues; q++) begin : g_publish
    assign qstate.nonempty[q] = nonempty[q];
    assign qstate.head[q] = head[q];
    assign qstate.head_length[q] = head_length[q];
    assign qstate.tail[q] = tail[q];
    assign qstate.tail_length[q] = tail_length[q];
    assign qstate.pkt_count[q] = pkt_count[q];
    assign qstate.cell_count[q] = cell_count[q];
  end

  // Packet being written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qstate.writing_valid <= 1'b0;
      qstate.writing_first <= '0;
    end else if (qlink.open_valid) begin
      qstate.writing_valid <= 1'b1;
      qstate.writing_first <= qlink.open_first;
    end else if (link_go && (qlink.first == qstate.writing_first)) begin
      qstate.writing_valid <= 1'b0;
    end
  end

  // Packets being read, up to two
  always_ff @(posedge clk) begin
    logic [1:0] reading_next;
    if (!rst_n) begin
      qstate.reading_valid <= '0;
      qstate.reading_first[0] <= '0;
      qstate.reading_first[1] <= '0;
    end else begin
      reading_next = qstate.reading_valid;
      if (pkt.released) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (qstate.reading_valid[slot] && (qstate.reading_first[slot] == pkt.released_first)) begin
            reading_next[slot] = 1'b0;
          end
        end
      end
      if (stage_pop_done) begin
        if (!reading_next[0]) begin
          reading_next[0] = 1'b1;
          qstate.reading_first[0] <= stage_first;
        end else begin
          reading_next[1] = 1'b1;
          qstate.reading_first[1] <= stage_first;
        end
      end
      qstate.reading_valid <= reading_next;
    end
  end

  // The write queue holds its oldest write while either candidate read wants
  // that cell. Every queue's ends are compared with it ahead of the request,
  // so the late queue numbers pick a flag and not an address.
  cell_t oldest_addr;
  logic [1:0] read_at_oldest;
  logic [NumQueues-1:0] head_at_oldest;
  logic [NumQueues-1:0] tail_at_oldest;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      head_at_oldest[q] = head[q] == oldest_addr;
      tail_at_oldest[q] = tail[q] == oldest_addr;
    end
  end

  assign read_at_oldest[0] = unlink.valid && tail_at_oldest[unlink_queue];
  assign read_at_oldest[1] = pop.valid && head_at_oldest[pop_queue];

  // Forwarding to the unlink's read. Pushout's queue comes late, so every
  // queue's tail is compared with each pending write from flops, and the
  // queue picks the flags.
  cell_t slot_addr[WriteDepth];
  logic [WriteDepth-1:0] read_hit[2];
  logic [WriteDepth-1:0] tail_hit[NumQueues];

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      for (int slot = 0; slot < WriteDepth; slot++) begin
        tail_hit[q][slot] = tail[q] == slot_addr[slot];
      end
    end
    read_hit[0] = tail_hit[unlink_queue];
    for (int slot = 0; slot < WriteDepth; slot++) begin
      read_hit[1][slot] = candidate_addr[1] == slot_addr[slot];
    end
  end

  // Descriptor storage. Pending writes are forwarded to the reads, so every
  // operation sees the lists as the previous one left them.
  utm_qmgr_wbuf #(
      .Depth    (WriteDepth),
      .AddrWidth(CellWidth),
      .Width    (DescWidth)
  ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (write_valid),
      .push_addr     (write_addr),
      .push_data     (write_data),
      .push_mask     (write_mask),
      .room_for_two  (write_room),
      .slot_addr     (slot_addr),
      .read_hit      (read_hit),
      .read_at_oldest(read_at_oldest),
      .oldest_addr   (oldest_addr),
      .forward_data  (forward_data),
      .forward_mask  (forward_mask),
      .ram_wr_en     (ram_wr_en),
      .ram_wr_addr   (ram_wr_addr),
      .ram_wr_data   (ram_wr_data),
      .ram_wr_mask   (ram_wr_mask)
  );

  utm_ram_1r1w #(
      .Depth(NumCells),
      .Width(DescWidth)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en  (read_valid),
      .rd_addr(read_addr),
      .rd_data(ram_rd_data)
  );

endmodule
