// Queue manager stand-in that keeps each queue as counts and its two end packets
module utm_env_lists
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         take_link,
    input logic         take_pop,
    input cell_t        next_first,
    input len_t         next_length,
    input cell_t        prev_first,
    input len_t         prev_length,
          utm_qlink_if  qlink,
          utm_pop_if    pop,
          utm_unlink_if unlink,
          utm_pkt_if    pkt,
          utm_class_if  cls,
          utm_qstate_if qstate
);

  // A queue is its packet and cell counts and its head and tail packets. The
  // packets between them are not kept. A removal that leaves two or more
  // packets names any new end packet that the shape of the queue still allows.
  count_t count[NumQueues];
  count_t cells[NumQueues];
  cell_t head_first[NumQueues];
  len_t head_length[NumQueues];
  cell_t tail_first[NumQueues];
  len_t tail_length[NumQueues];

  logic stage_valid;
  logic stage_unlink;
  queue_t stage_queue;
  class_t stage_class;
  cell_t stage_victim;
  logic stage_allowed;
  logic stage_accepted;
  pkt_cells_t stage_cells;
  logic link_eligible;
  logic pop_eligible;
  logic unlink_eligible;
  count_t next_count[NumQueues];
  count_t next_cells[NumQueues];
  logic [NumQueues-1:0] head_known;
  cell_t next_head[NumQueues];
  len_t next_head_length[NumQueues];
  logic [NumQueues-1:0] tail_known;
  cell_t next_tail[NumQueues];
  len_t next_tail_length[NumQueues];
  logic [NumQueues-1:0] shape_ok;
  logic next_pop_done;
  logic next_popped;
  logic next_unlink_done;
  logic next_unlinked;
  class_t next_class;
  cell_t out_first;
  len_t out_length;

  utm_qmgr_rules u_rules (
      .clk             (clk),
      .rst_n           (rst_n),
      .qlink           (qlink),
      .pop             (pop),
      .unlink          (unlink),
      .cls             (cls),
      .qstate          (qstate),
      .link_eligible   (link_eligible),
      .pop_eligible    (pop_eligible),
      .unlink_eligible (unlink_eligible),
      .stage_valid     (stage_valid),
      .stage_unlink    (stage_unlink),
      .stage_queue     (stage_queue),
      .stage_class     (stage_class),
      .stage_victim    (stage_victim),
      .stage_allowed   (stage_allowed),
      .stage_accepted  (stage_accepted),
      .stage_cells     (stage_cells),
      .next_count      (next_count),
      .next_cells      (next_cells),
      .head_known      (head_known),
      .next_head       (next_head),
      .next_head_length(next_head_length),
      .tail_known      (tail_known),
      .next_tail       (next_tail),
      .next_tail_length(next_tail_length),
      .shape_ok        (shape_ok),
      .next_pop_done   (next_pop_done),
      .next_popped     (next_popped),
      .next_unlink_done(next_unlink_done),
      .next_unlinked   (next_unlinked),
      .next_class      (next_class),
      .next_first      (out_first),
      .next_length     (out_length)
  );

  // Grant among the eligible requests, an unlink first
  logic link_go;
  logic pop_go;
  logic unlink_go;

  assign unlink_go = rst_n && unlink_eligible;
  assign pop_go = rst_n && pop_eligible && take_pop && !unlink_go;
  assign link_go = rst_n && link_eligible && take_link && !unlink_go && !pop_go;

  assign qlink.ready = link_go;
  assign pop.ready = pop_go;
  assign unlink.ready = unlink_go;

  // Queue registers, with a free end packet where the rules leave it unknown
  logic [NumQueues-1:0] chose;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (!rst_n) begin
        count[q] <= '0;
        cells[q] <= '0;
        chose[q] <= 1'b0;
      end else begin
        count[q] <= next_count[q];
        cells[q] <= next_cells[q];
        chose[q] <= !head_known[q] || !tail_known[q];
      end
      head_first[q]  <= head_known[q] ? next_head[q] : next_first;
      head_length[q] <= head_known[q] ? next_head_length[q] : next_length;
      tail_first[q]  <= tail_known[q] ? next_tail[q] : prev_first;
      tail_length[q] <= tail_known[q] ? next_tail_length[q] : prev_length;
    end
  end

  // A free end packet keeps the shape that the checker proves
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      if (rst_n && chose[q]) begin
        assume (shape_ok[q]);
      end
    end
  end

  // Outcomes, the cycle after the descriptor cycle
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
      pop.done           <= next_pop_done;
      pop.accepted       <= stage_accepted;
      unlink.done        <= next_unlink_done;
      unlink.accepted    <= next_unlinked;
      pkt.valid          <= next_popped;
      qstate.link_done   <= link_go;
      qstate.pop_done    <= next_popped;
      qstate.unlink_done <= next_unlinked;
    end
  end

  always_ff @(posedge clk) begin
    if (link_go) begin
      qstate.link_queue <= qlink.queue;
      qstate.link_cells <= cells_of(qlink.length);
    end
    if (next_popped) begin
      pkt.desc <= '{
          first: out_first,
          last: out_first,
          length: out_length,
          queue: stage_queue,
          klass: next_class
      };
      qstate.pop_queue <= stage_queue;
      qstate.pop_cells <= stage_cells;
    end
    if (next_unlinked) begin
      qstate.unlink_queue  <= stage_queue;
      qstate.unlink_cells  <= stage_cells;
      unlink.victim_first  <= out_first;
      unlink.victim_last   <= out_first;
      unlink.victim_length <= out_length;
    end
  end

  // Published queue state
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      qstate.nonempty[q]    = (count[q] != '0);
      qstate.head[q]        = head_first[q];
      qstate.head_length[q] = head_length[q];
      qstate.tail[q]        = tail_first[q];
      qstate.tail_length[q] = tail_length[q];
      qstate.pkt_count[q]   = count[q];
      qstate.cell_count[q]  = cells[q];
    end
  end

  assign qstate.writing_valid = 1'b0;
  assign qstate.writing_first = '0;
  assign qstate.reading_valid = '0;
  assign qstate.reading_first[0] = '0;
  assign qstate.reading_first[1] = '0;

endmodule
