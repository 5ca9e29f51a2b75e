// AXI4-Stream ingress: length checks, admission requests and the buffer writer.
// Beats are checked as they enter and wait in a 16-beat FIFO, while each
// packet's header goes to admission from a small ring. The writer drops refused
// packets and writes admitted ones cell by cell, then links them, or splices
// them back when their length was wrong.
module utm_ingress
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [  DataWidth-1:0] s_axis_tdata,
    input  logic [  KeepWidth-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [InUserWidth-1:0] s_axis_tuser,

    utm_adm_if.ingress    adm,
    utm_cell_if.writer    cells,
    utm_qlink_if.writer   qlink,
    utm_splice_if.source  discard_splice,
    utm_credit_if.source  discard_credit,
    utm_data_wr_if.writer data_wr,
    utm_stat_if.ingress   stat
);

  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FillWidth = $clog2(FifoDepth + 3);
  localparam int unsigned LevelWidth = $clog2(FifoDepth + 1);
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned KeepIndexWidth = $clog2(KeepWidth);

  // Headers never outnumber the beats in the FIFO
  localparam int unsigned RingDepth = FifoDepth;
  localparam int unsigned RingIndexWidth = $clog2(RingDepth);
  localparam int unsigned RingPtrWidth = RingIndexWidth + 1;

  typedef logic [PktBeatsWidth-1:0] beat_count_t;
  typedef logic [RingPtrWidth-1:0] ring_ptr_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;

  typedef struct packed {
    logic first;
    logic last;
    logic error;
    logic [DataWidth-1:0] data;
  } fifo_beat_t;

  // Input register
  logic tready_q;
  logic tready_next;
  logic packet_start_q;
  logic beat_accept;

  logic in_valid;
  logic in_first;
  logic in_last;
  logic [DataWidth-1:0] in_data;
  logic [KeepWidth-1:0] in_keep;
  // At the formal size the high queue and class bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [InUserWidth-1:0] in_user;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axis_tready = tready_q && rst_n;
  assign beat_accept   = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tready_q       <= 1'b0;
      packet_start_q <= 1'b1;
      in_valid       <= 1'b0;
      in_first       <= 1'b0;
      in_last        <= 1'b0;
    end else begin
      tready_q <= tready_next;
      in_valid <= beat_accept;
      if (beat_accept) begin
        packet_start_q <= s_axis_tlast;
        in_first       <= packet_start_q;
        in_last        <= s_axis_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      in_data <= s_axis_tdata;
      in_keep <= s_axis_tkeep;
      in_user <= s_axis_tuser;
    end
  end

  // TUSER fields
  queue_t in_queue;
  class_t in_class;
  len_t   in_length;

  assign in_queue  = in_user[QueueWidth-1:0];
  assign in_class  = in_user[PortQueueWidth+:ClassWidth];
  assign in_length = in_user[PortQueueWidth+PortClassWidth+:LenWidth];

  // Declared length of a first beat
  logic length_ok;
  len_t length_less_one;
  beat_count_t first_last_beat;
  logic [KeepWidth-1:0] first_keep_mask;
  pkt_cells_t in_cells;

  assign length_ok = (in_length >= len_t'(MinLenBytes)) && (in_length <= len_t'(MaxLenBytes));
  assign length_less_one = in_length - len_t'(1);
  assign first_last_beat = beat_count_t'(length_less_one >> BeatShift);
  assign in_cells = cells_of(in_length);

  always_comb begin
    for (int i = 0; i < KeepWidth; i++) begin
      first_keep_mask[i] = (in_length[KeepIndexWidth-1:0] == '0) ||
          (KeepIndexWidth'(i) < in_length[KeepIndexWidth-1:0]);
    end
  end

  // Beat checks
  logic swallow_q;
  beat_count_t beat_index_q;
  beat_count_t last_beat_q;
  logic [KeepWidth-1:0] keep_mask_q;

  logic at_last_beat;
  logic beat_store;
  logic header_store;
  logic beat_end;
  logic beat_error;

  assign at_last_beat = (beat_index_q == last_beat_q);

  // A legal first beat is never the last one, since the shortest packet has
  // four beats, so TLAST there is always early.
  always_comb begin
    if (in_first) begin
      beat_store   = in_valid && length_ok;
      header_store = in_valid && length_ok;
      beat_end     = in_last;
      beat_error   = in_last;
    end else begin
      beat_store   = in_valid && !swallow_q;
      header_store = 1'b0;
      beat_end     = in_last || at_last_beat;
      beat_error   = (in_last != at_last_beat) || (at_last_beat && (in_keep != keep_mask_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swallow_q    <= 1'b0;
      beat_index_q <= '0;
      last_beat_q  <= '0;
      keep_mask_q  <= '0;
    end else if (in_valid) begin
      if (in_first) begin
        swallow_q    <= !length_ok;
        beat_index_q <= beat_count_t'(1);
        last_beat_q  <= first_last_beat;
        keep_mask_q  <= first_keep_mask;
      end else begin
        // A missing TLAST swallows the rest of the packet up to its TLAST
        if (beat_store && at_last_beat && !in_last) begin
          swallow_q <= 1'b1;
        end
        beat_index_q <= beat_index_q + 1'b1;
      end
    end
  end

  // Length drop count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.len_drop <= 1'b0;
    end else begin
      stat.len_drop <= in_valid && in_first && !length_ok;
    end
  end

  always_ff @(posedge clk) begin
    stat.len_drop_queue <= in_queue;
  end

  // Beat FIFO
  fifo_beat_t fifo_in;
  fifo_beat_t fifo_head;
  logic fifo_head_valid;
  logic fifo_pop;
  logic [LevelWidth-1:0] fifo_count;

  assign fifo_in = '{first: in_first, last: beat_end, error: beat_error, data: in_data};

  utm_sync_fifo #(
      .Width($bits(fifo_beat_t)),
      .Depth(FifoDepth)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_store),
      .push_data(fifo_in),
      .pop      (fifo_pop),
      .out_valid(fifo_head_valid),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  // TREADY from the beats in the input register and the FIFO
  assign tready_next = (FillWidth'(fifo_count) + FillWidth'(beat_store) + FillWidth'(beat_accept) -
      FillWidth'(fifo_pop)) < FillWidth'(FifoDepth);

  // Header ring
  queue_t ring_queue[RingDepth];
  class_t ring_class[RingDepth];
  len_t ring_length[RingDepth];
  pkt_cells_t ring_cells[RingDepth];
  logic [RingDepth-1:0] ring_done;
  logic [RingDepth-1:0] ring_bad;
  logic [RingDepth-1:0] ring_admit;

  ring_ptr_t write_ptr;
  ring_ptr_t request_ptr;
  ring_ptr_t answer_ptr;
  ring_ptr_t read_ptr;
  ring_index_t newest_index;

  always_ff @(posedge clk) begin
    if (header_store) begin
      ring_queue[write_ptr[RingIndexWidth-1:0]]  <= in_queue;
      ring_class[write_ptr[RingIndexWidth-1:0]]  <= in_class;
      ring_length[write_ptr[RingIndexWidth-1:0]] <= in_length;
      ring_cells[write_ptr[RingIndexWidth-1:0]]  <= in_cells;
    end
  end

  // Status is final once the packet's end beat is stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      newest_index <= '0;
      ring_done    <= '0;
      ring_bad     <= '0;
    end else begin
      if (header_store) begin
        write_ptr                                <= write_ptr + 1'b1;
        newest_index                             <= write_ptr[RingIndexWidth-1:0];
        ring_done[write_ptr[RingIndexWidth-1:0]] <= beat_end;
        ring_bad[write_ptr[RingIndexWidth-1:0]]  <= beat_error;
      end else if (beat_store && beat_end) begin
        ring_done[newest_index] <= 1'b1;
        ring_bad[newest_index]  <= beat_error;
      end
    end
  end

  // Admission must see a discard credit before its next decision, so we return
  // it from the input checks once the answer is in, not from the writer.
  logic check_valid_q;
  ring_index_t check_index_q;
  class_t check_class_q;
  logic credit_hold_q;

  logic status_active;
  ring_index_t status_index;
  class_t status_class;
  logic status_done;
  logic status_bad;
  logic credit_fire;
  logic status_clear;

  always_comb begin
    if (adm.resp_valid) begin
      status_active = adm.resp_admit;
      status_index  = answer_ptr[RingIndexWidth-1:0];
      status_class  = adm.resp_class;
    end else begin
      status_active = check_valid_q;
      status_index  = check_index_q;
      status_class  = check_class_q;
    end
  end

  assign status_done  = ring_done[status_index];
  assign status_bad   = ring_bad[status_index];
  assign credit_fire  = status_active && status_done && status_bad;
  assign status_clear = !status_active || (status_done && !status_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_index_q <= '0;
      check_class_q <= '0;
      credit_hold_q <= 1'b0;
    end else begin
      check_valid_q <= status_active && !status_done;
      check_index_q <= status_index;
      check_class_q <= status_class;
      credit_hold_q <= credit_fire;
    end
  end

  // Admission request
  logic req_valid_q;
  logic waiting_q;
  queue_t req_queue_q;
  class_t req_class_q;
  len_t req_length_q;
  pkt_cells_t req_cells_q;

  logic unrequested;
  logic request_load;

  assign unrequested = (request_ptr != write_ptr);

  // The next request waits for the previous answer and, after a discard
  // credit, two more cycles so that admission has applied the credit.
  assign request_load = (unrequested || header_store) && !req_valid_q &&
      (!waiting_q || adm.resp_valid) && status_clear && !credit_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      waiting_q   <= 1'b0;
      request_ptr <= '0;
    end else begin
      if (request_load) begin
        req_valid_q <= 1'b1;
        request_ptr <= request_ptr + 1'b1;
      end else if (adm.req_ready) begin
        req_valid_q <= 1'b0;
      end
      if (req_valid_q && adm.req_ready) begin
        waiting_q <= 1'b1;
      end else if (adm.resp_valid) begin
        waiting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      if (unrequested) begin
        req_queue_q  <= ring_queue[request_ptr[RingIndexWidth-1:0]];
        req_class_q  <= ring_class[request_ptr[RingIndexWidth-1:0]];
        req_length_q <= ring_length[request_ptr[RingIndexWidth-1:0]];
        req_cells_q  <= ring_cells[request_ptr[RingIndexWidth-1:0]];
      end else begin
        req_queue_q  <= in_queue;
        req_class_q  <= in_class;
        req_length_q <= in_length;
        req_cells_q  <= in_cells;
      end
    end
  end

  assign adm.req_valid  = req_valid_q;
  assign adm.req_queue  = req_queue_q;
  assign adm.req_class  = req_class_q;
  assign adm.req_length = req_length_q;
  assign adm.req_cells  = req_cells_q;

  // Discard credit and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_credit.valid <= 1'b0;
      stat.discard         <= 1'b0;
    end else begin
      discard_credit.valid <= credit_fire;
      stat.discard         <= credit_fire;
    end
  end

  always_ff @(posedge clk) begin
    discard_credit.klass <= status_class;
    discard_credit.cells <= req_cells_q;
    stat.discard_queue   <= req_queue_q;
  end

  // Answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_ptr <= '0;
      ring_admit <= '0;
    end else if (adm.resp_valid) begin
      answer_ptr                                 <= answer_ptr + 1'b1;
      ring_admit[answer_ptr[RingIndexWidth-1:0]] <= adm.resp_admit;
    end
  end

  // Next packet for the writer
  logic   next_valid_q;
  logic   next_admit_q;
  queue_t next_queue_q;
  len_t   next_length_q;

  logic   decided;
  logic   next_taken;
  logic   next_load;

  assign decided   = (answer_ptr != read_ptr);
  assign next_load = (!next_valid_q || next_taken) && (decided || adm.resp_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_admit_q <= 1'b0;
      read_ptr     <= '0;
    end else if (next_load) begin
      next_valid_q <= 1'b1;
      next_admit_q <= decided ? ring_admit[read_ptr[RingIndexWidth-1:0]] : adm.resp_admit;
      read_ptr     <= read_ptr + 1'b1;
    end else if (next_taken) begin
      next_valid_q <= 1'b0;
    end
  end

  // With nothing decided, the answer belongs to the request still held
  always_ff @(posedge clk) begin
    if (next_load) begin
      if (decided) begin
        next_queue_q  <= ring_queue[read_ptr[RingIndexWidth-1:0]];
        next_length_q <= ring_length[read_ptr[RingIndexWidth-1:0]];
      end else begin
        next_queue_q  <= req_queue_q;
        next_length_q <= req_length_q;
      end
    end
  end

  // Writer state
  logic write_mode_q;
  logic [BeatWidth-1:0] slot_q;
  cell_t cell_q;
  cell_t first_cell_q;
  queue_t queue_q;
  len_t length_q;

  logic head_admit;
  logic head_ready;
  logic [BeatWidth-1:0] slot;
  logic need_cell;
  cell_t beat_cell;
  cell_t packet_first_cell;
  queue_t packet_queue;
  len_t packet_length;
  logic link_blocked;
  logic splice_blocked;
  logic fire;
  logic write;

  // Link and splice slots
  logic link_pending_q;
  logic link_valid_q;
  queue_t link_queue_q;
  cell_t link_first_q;
  cell_t link_last_q;
  len_t link_length_q;
  logic splice_pending_q;
  logic splice_valid_q;
  cell_t splice_first_q;
  cell_t splice_last_q;

  assign head_admit = fifo_head.first ? next_admit_q : write_mode_q;
  assign head_ready = !fifo_head.first || next_valid_q;
  assign slot = fifo_head.first ? '0 : slot_q;
  assign need_cell = head_admit && (slot == '0);
  assign beat_cell = need_cell ? cells.free_cell : cell_q;
  assign packet_first_cell = fifo_head.first ? cells.free_cell : first_cell_q;
  assign packet_queue = fifo_head.first ? next_queue_q : queue_q;
  assign packet_length = fifo_head.first ? next_length_q : length_q;

  // A packet end waits while the previous link or splice is still on its way
  assign link_blocked = fifo_head.last && !fifo_head.error && (link_pending_q || link_valid_q);
  assign splice_blocked = fifo_head.last && fifo_head.error && (splice_pending_q || splice_valid_q);

  assign fire = fifo_head_valid && head_ready &&
      (!head_admit || ((!need_cell || cells.free_valid) && !link_blocked && !splice_blocked));
  assign write = fire && head_admit;
  assign fifo_pop = fire;
  assign next_taken = fire && fifo_head.first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_mode_q <= 1'b0;
      slot_q       <= '0;
    end else if (fire) begin
      write_mode_q <= head_admit;
      slot_q       <= slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      cell_q       <= beat_cell;
      first_cell_q <= packet_first_cell;
    end
    if (next_taken) begin
      queue_q  <= next_queue_q;
      length_q <= next_length_q;
    end
  end

  assign cells.free_take = write && need_cell;

  // Data, chain and open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_wr.en        <= 1'b0;
      cells.chain_valid <= 1'b0;
      qlink.open_valid  <= 1'b0;
    end else begin
      data_wr.en        <= write;
      cells.chain_valid <= write && need_cell && !fifo_head.first;
      qlink.open_valid  <= write && fifo_head.first;
    end
  end

  always_ff @(posedge clk) begin
    data_wr.addr     <= {beat_cell, slot};
    data_wr.data     <= fifo_head.data;
    cells.chain_cell <= cell_q;
    cells.chain_next <= cells.free_cell;
    qlink.open_first <= cells.free_cell;
  end

  // Link and splice, one cycle after the last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_pending_q   <= 1'b0;
      link_valid_q     <= 1'b0;
      splice_pending_q <= 1'b0;
      splice_valid_q   <= 1'b0;
    end else begin
      link_pending_q   <= write && fifo_head.last && !fifo_head.error;
      splice_pending_q <= write && fifo_head.last && fifo_head.error;
      if (link_pending_q) begin
        link_valid_q <= 1'b1;
      end else if (qlink.ready) begin
        link_valid_q <= 1'b0;
      end
      if (splice_pending_q) begin
        splice_valid_q <= 1'b1;
      end else if (discard_splice.ready) begin
        splice_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write && fifo_head.last && !fifo_head.error) begin
      link_queue_q  <= packet_queue;
      link_first_q  <= packet_first_cell;
      link_last_q   <= beat_cell;
      link_length_q <= packet_length;
    end
    if (write && fifo_head.last && fifo_head.error) begin
      splice_first_q <= packet_first_cell;
      splice_last_q  <= beat_cell;
    end
  end

  assign qlink.valid = link_valid_q;
  assign qlink.queue = link_queue_q;
  assign qlink.first = link_first_q;
  assign qlink.last = link_last_q;
  assign qlink.length = link_length_q;

  assign discard_splice.valid = splice_valid_q;
  assign discard_splice.first = splice_first_q;
  assign discard_splice.last = splice_last_q;

endmodule
