// Free stand-in for the queue manager: packet counts and head lengths, pops answered two cycles later
module utm_env_qmgr
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         link,
    input queue_t       link_queue,
    input len_t         link_length,
    input logic         evict,
    input queue_t       evict_queue,
    input logic         grant,
    input logic         refuse,
    input len_t         next_length,
          utm_qlink_if  qlink,
          utm_pop_if    pop,
          utm_unlink_if unlink,
          utm_pkt_if    pkt,
          utm_class_if  cls,
          utm_qstate_if qstate
);

  count_t count[NumQueues];
  len_t head_length[NumQueues];

  logic pop_go;
  logic evict_go;
  logic link_go;
  logic stage_valid;
  logic stage_pop;
  queue_t stage_queue;
  len_t stage_length;
  logic stage_limited;
  logic stage_accepted;

  // Lengths of packets behind a head and of new packets
  always_comb begin
    if (rst_n) begin
      assume ((next_length >= len_t'(MinLenBytes)) && (next_length <= len_t'(MaxLenBytes)));
      assume ((link_length >= len_t'(MinLenBytes)) && (link_length <= len_t'(MaxLenBytes)));
    end
  end

  // One operation per cycle. A pop waits only for a pop of its queue in its
  // descriptor cycle, and one behind an eviction sees the count it left.
  assign pop_go = rst_n && pop.valid && grant && !(stage_valid && stage_pop && (stage_queue == pop.queue));
  assign evict_go = rst_n && evict && !pop_go && (count[evict_queue] != '0) &&
      !(stage_valid && (stage_queue == evict_queue));
  assign link_go = rst_n && link && !pop_go && !evict_go &&
      (count[link_queue] != count_t'(NumCells)) && !(stage_valid && (stage_queue == link_queue));

  assign pop.ready = pop_go;

  // A pop is refused for an empty queue, or when the pop slack of a run turns it away
  assign stage_limited = cls.slack_active && (cls.queue_class[stage_queue] < cls.slack_class);
  assign stage_accepted = stage_valid && (count[stage_queue] != '0) &&
      !(stage_pop && stage_limited && refuse);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= pop_go || evict_go;
    end
    if (pop_go || evict_go) begin
      stage_pop    <= pop_go;
      stage_queue  <= pop_go ? pop.queue : evict_queue;
      stage_length <= head_length[pop.queue];
    end
  end

  // Queue registers
  always_ff @(posedge clk) begin
    for (int q = 0; q < NumQueues; q++) begin
      if (!rst_n) begin
        count[q]       <= '0;
        head_length[q] <= len_t'(MinLenBytes);
      end else if (link_go && (link_queue == queue_t'(q))) begin
        count[q] <= count[q] + 1'b1;
        if (count[q] == '0) begin
          head_length[q] <= link_length;
        end
      end else if (stage_accepted && (stage_queue == queue_t'(q))) begin
        count[q] <= count[q] - 1'b1;
        if (stage_pop) begin
          head_length[q] <= next_length;
        end
      end
    end
  end

  // Outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop.done           <= 1'b0;
      pop.accepted       <= 1'b0;
      pkt.valid          <= 1'b0;
      qstate.pop_done    <= 1'b0;
      qstate.unlink_done <= 1'b0;
      qstate.link_done   <= 1'b0;
    end else begin
      pop.done           <= stage_valid && stage_pop;
      pop.accepted       <= stage_accepted && stage_pop;
      pkt.valid          <= stage_accepted && stage_pop;
      qstate.pop_done    <= stage_accepted && stage_pop;
      qstate.unlink_done <= stage_accepted && !stage_pop;
      qstate.link_done   <= link_go;
    end
    pkt.desc <= '{
        first: '0,
        last: '0,
        length: stage_length,
        queue: stage_queue,
        klass: cls.queue_class[stage_queue]
    };
    qstate.pop_queue <= stage_queue;
    qstate.pop_cells <= cells_of(stage_length);
    qstate.unlink_queue <= stage_queue;
    qstate.unlink_cells <= '0;
    qstate.link_queue <= link_queue;
    qstate.link_cells <= cells_of(link_length);
  end

  // Published queue state
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      qstate.nonempty[q]    = (count[q] != '0);
      qstate.head[q]        = '0;
      qstate.head_length[q] = head_length[q];
      qstate.tail[q]        = '0;
      qstate.tail_length[q] = '0;
      qstate.pkt_count[q]   = count[q];
      qstate.cell_count[q]  = '0;
    end
  end

  assign qstate.writing_valid = 1'b0;
  assign qstate.writing_first = '0;
  assign qstate.reading_valid = '0;
  assign qstate.reading_first[0] = '0;
  assign qstate.reading_first[1] = '0;

  // Links and evictions of the other stand-ins are never taken
  assign qlink.ready = 1'b0;
  assign unlink.ready = 1'b0;
  assign unlink.done = 1'b0;
  assign unlink.accepted = 1'b0;
  assign unlink.victim_first = '0;
  assign unlink.victim_last = '0;
  assign unlink.victim_length = '0;

endmodule
