// Rules of the queue manager stand-in, checked one cycle at a time on the queue manager
module utm_ghost_lists
  import utm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           utm_qlink_if        qlink,
           utm_pop_if          pop,
           utm_unlink_if       unlink,
           utm_pkt_if          pkt,
           utm_class_if        cls,
           utm_qstate_if       qstate,
    output logic         [4:0] rules_ok
);

  // Each rule bit: grants, queue registers after each operation, shape of
  // every queue, outcomes and their fields. Every queue register is predicted
  // from the published state of the cycle before, so the stand-in can follow
  // any sequence that this checker accepts.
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
  cell_t next_first;
  len_t next_length;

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
      .next_first      (next_first),
      .next_length     (next_length)
  );

  // Grants
  logic grants_ok;

  assign grants_ok = (!qlink.ready || link_eligible) && (!pop.ready || pop_eligible) &&
      (unlink.ready == unlink_eligible) &&
      (2'(qlink.ready) + 2'(pop.ready) + 2'(unlink.ready) <= 2'd1);

  // Queue registers one cycle on
  count_t expect_count[NumQueues];
  count_t expect_cells[NumQueues];
  logic [NumQueues-1:0] keep_head;
  logic [NumQueues-1:0] keep_tail;
  cell_t expect_head[NumQueues];
  len_t expect_head_length[NumQueues];
  cell_t expect_tail[NumQueues];
  len_t expect_tail_length[NumQueues];
  logic primed;
  logic registers_ok;

  always_ff @(posedge clk) begin
    primed <= rst_n;
    expect_count <= next_count;
    expect_cells <= next_cells;
    keep_head <= head_known;
    keep_tail <= tail_known;
    expect_head <= next_head;
    expect_head_length <= next_head_length;
    expect_tail <= next_tail;
    expect_tail_length <= next_tail_length;
  end

  always_comb begin
    registers_ok = 1'b1;
    for (int q = 0; q < NumQueues; q++) begin
      if (primed) begin
        registers_ok &= (qstate.pkt_count[q] == expect_count[q]) &&
            (qstate.cell_count[q] == expect_cells[q]);
        if (keep_head[q]) begin
          registers_ok &= (qstate.head[q] == expect_head[q]) &&
              (qstate.head_length[q] == expect_head_length[q]);
        end
        if (keep_tail[q]) begin
          registers_ok &= (qstate.tail[q] == expect_tail[q]) &&
              (qstate.tail_length[q] == expect_tail_length[q]);
        end
      end
    end
  end

  // Outcomes a cycle after the descriptor cycle
  logic expect_link_done;
  logic expect_pop_done;
  logic expect_popped;
  logic expect_unlink_done;
  logic expect_unlinked;
  queue_t expect_link_queue;
  pkt_cells_t expect_link_cells;
  queue_t expect_queue;
  class_t expect_class;
  cell_t expect_first;
  len_t expect_length;
  pkt_cells_t expect_moved;
  logic outcomes_ok;
  logic fields_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_link_done   <= 1'b0;
      expect_pop_done    <= 1'b0;
      expect_popped      <= 1'b0;
      expect_unlink_done <= 1'b0;
      expect_unlinked    <= 1'b0;
    end else begin
      expect_link_done   <= qlink.ready;
      expect_pop_done    <= next_pop_done;
      expect_popped      <= next_popped;
      expect_unlink_done <= next_unlink_done;
      expect_unlinked    <= next_unlinked;
    end
    expect_link_queue <= qlink.queue;
    expect_link_cells <= cells_of(qlink.length);
    expect_queue <= stage_queue;
    expect_class <= next_class;
    expect_first <= next_first;
    expect_length <= next_length;
    expect_moved <= stage_cells;
  end

  assign outcomes_ok = (qstate.link_done == expect_link_done) &&
      (pop.done == expect_pop_done) && (!pop.done || (pop.accepted == expect_popped)) &&
      (pkt.valid == expect_popped) && (qstate.pop_done == expect_popped) &&
      (unlink.done == expect_unlink_done) && (!unlink.done || (unlink.accepted == expect_unlinked)) &&
      (qstate.unlink_done == expect_unlinked);

  assign fields_ok = (!qstate.link_done || ((qstate.link_queue == expect_link_queue) &&
                                            (qstate.link_cells == expect_link_cells))) &&
      (!pkt.valid || ((pkt.desc.first == expect_first) && (pkt.desc.length == expect_length) &&
                      (pkt.desc.queue == expect_queue) && (pkt.desc.klass == expect_class) &&
                      (qstate.pop_queue == expect_queue) && (qstate.pop_cells == expect_moved))) &&
      (!qstate.unlink_done || ((unlink.victim_first == expect_first) &&
                               (unlink.victim_length == expect_length) &&
                               (qstate.unlink_queue == expect_queue) &&
                               (qstate.unlink_cells == expect_moved)));

  assign rules_ok = {fields_ok, outcomes_ok, &shape_ok, registers_ok, grants_ok};

endmodule
