// Dequeue reads each chosen packet from the data buffer, one beat a cycle, into
// a short output FIFO that drives the AXI4-Stream master. The next cell's link
// is read at the first beat of every cell, seven beats before it is needed.
// Reads stall only while the FIFO and the reads in flight would fill it, so once
// a first beat is out the rest follow one per cycle whatever TREADY does.
module utm_deq
  import utm_pkg::*;
#(
    parameter int unsigned ReadLatency = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           utm_next_if.deq                          next,
           utm_pkt_if.deq                           pkt,
           utm_linkrd_if.reader                     linkrd,
           utm_data_rd_if.reader                    data_rd,
           utm_splice_if.source                     release_splice,
           utm_credit_if.source                     release_credit,
           utm_cfg_if.deq                           cfg,
    output logic                                    m_axis_tvalid,
    input  logic                                    m_axis_tready,
    output logic                 [   DataWidth-1:0] m_axis_tdata,
    output logic                 [   KeepWidth-1:0] m_axis_tkeep,
    output logic                                    m_axis_tlast,
    output logic                 [OutUserWidth-1:0] m_axis_tuser
);

  // ReadLatency + 2 keeps a packet gapless when the FIFO restarts full. We round
  // it up to a power of two, so no FIFO index can pass the end of its entries.
  localparam int unsigned OutDepth = 2 ** $clog2(ReadLatency + 2);
  localparam int unsigned FlightWidth = $clog2(ReadLatency + 1);
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);
  localparam int unsigned ReleaseDepth = 2;
  localparam int unsigned UnsentWidth = PktBeatsWidth + 2;
  localparam int unsigned OffsetWidth = $clog2(BeatBytes);

  typedef logic [PktBeatsWidth-1:0] beats_t;
  typedef logic [UnsentWidth-1:0] unsent_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [KeepWidth-1:0] keep;
    logic last;
    logic [OutUserWidth-1:0] user;
  } beat_t;

  typedef struct packed {
    logic [KeepWidth-1:0] keep;
    logic last;
    logic [OutUserWidth-1:0] user;
  } beat_info_t;

  typedef struct packed {
    cell_t first;
    cell_t last;
    class_t klass;
    pkt_cells_t cells;
  } release_t;

  // Waiting packet
  logic waiting;
  pkt_desc_t waiting_desc;
  logic source_valid;
  pkt_desc_t source;
  beats_t source_beats_after;

  // Reader
  logic active;
  cell_t read_cell;
  logic [BeatWidth-1:0] beat;
  beats_t beats_left;
  cell_t next_cell;
  logic link_pending;
  logic [KeepWidth-1:0] last_keep;
  logic [OutUserWidth-1:0] user;
  release_t packet_release;
  logic room;
  logic start;
  logic issue;
  logic final_beat;
  beat_info_t issue_info;
  logic [ReadLatency-1:0] read_stage;
  beat_info_t read_stage_info[ReadLatency];
  logic [FlightWidth-1:0] reads_in_flight;
  logic read_pending;
  beat_info_t read_info;

  // Output FIFO
  logic [OutLevelWidth-1:0] out_count;
  logic out_valid;
  beat_t out_beat;
  logic drain;

  // Release FIFO
  logic release_push;
  release_t release_entry;
  logic release_valid;
  logic release_done;
  logic [$clog2(ReleaseDepth+1)-1:0] unused_release_count;

  // Request
  unsent_t unsent;
  logic [1:0] unreleased;
  logic want;

  // Bytes of the last beat
  function automatic logic [KeepWidth-1:0] keep_of(logic [OffsetWidth-1:0] tail);
    return (tail == '0) ? '1 : KeepWidth'((KeepWidth'(1) << tail) - 1'b1);
  endfunction

  // Next packet to start
  assign source_valid = waiting || pkt.valid;
  assign source = waiting ? waiting_desc : pkt.desc;
  assign source_beats_after = beats_t'((source.length - 1'b1) >> OffsetWidth);

  // Beat reads
  assign room = (32'(out_count) + 32'(reads_in_flight)) < OutDepth;
  assign start = !active && source_valid && room;
  assign issue = active ? room : start;
  assign final_beat = active ? (beats_left == beats_t'(1)) : (source.length <= len_t'(BeatBytes));

  assign data_rd.en = issue;
  assign data_rd.addr = active ? {read_cell, beat} : {source.first, BeatWidth'(0)};

  assign linkrd.rd_valid = active ? (room && (beat == '0) && (beats_left > beats_t'(BeatsPerCell))) :
      (start && (source.length > len_t'(CellBytes)));
  assign linkrd.rd_cell = active ? read_cell : source.first;

  always_comb begin
    issue_info.last = final_beat;
    if (active) begin
      issue_info.keep = final_beat ? last_keep : '1;
      issue_info.user = user;
    end else begin
      issue_info.keep = final_beat ? keep_of(source.length[OffsetWidth-1:0]) : '1;
      issue_info.user = OutUserWidth'({
        PortClassWidth'(source.klass), PortQueueWidth'(source.queue)
      });
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      read_cell    <= '0;
      beat         <= '0;
      beats_left   <= '0;
      link_pending <= 1'b0;
      next_cell    <= '0;
      last_keep    <= '0;
      user         <= '0;
    end else begin
      link_pending <= linkrd.rd_valid;
      if (link_pending) begin
        next_cell <= linkrd.rd_next;
      end
      if (start) begin
        active     <= !final_beat;
        read_cell  <= source.first;
        beat       <= BeatWidth'(1);
        beats_left <= source_beats_after;
        last_keep  <= keep_of(source.length[OffsetWidth-1:0]);
        user       <= issue_info.user;
      end else if (issue) begin
        active     <= !final_beat;
        beat       <= beat + 1'b1;
        beats_left <= beats_left - 1'b1;
        if (beat == BeatWidth'(BeatsPerCell - 1)) begin
          read_cell <= next_cell;
        end
      end
    end
  end

  // Reads in flight through the data buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_stage      <= '0;
      reads_in_flight <= '0;
    end else begin
      read_stage      <= {read_stage[ReadLatency-2:0], issue};
      reads_in_flight <= reads_in_flight + FlightWidth'(issue) - FlightWidth'(read_pending);
    end
  end

  always_ff @(posedge clk) begin
    read_stage_info[0] <= issue_info;
    for (int stage = 1; stage < ReadLatency; stage++) begin
      read_stage_info[stage] <= read_stage_info[stage-1];
    end
  end

  assign read_pending = read_stage[ReadLatency-1];
  assign read_info = read_stage_info[ReadLatency-1];

  // Packet handed over while the reader is busy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting      <= 1'b0;
      waiting_desc <= '0;
    end else if (pkt.valid && (waiting || !start)) begin
      waiting      <= 1'b1;
      waiting_desc <= pkt.desc;
    end else if (start) begin
      waiting <= 1'b0;
    end
  end

  // Release of the packet being read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_release <= '0;
    end else if (start) begin
      packet_release <= '{
          first: source.first,
          last: source.last,
          klass: source.klass,
          cells: cells_of(source.length)
      };
    end
  end

  // We push the release in the cycle of the last read, so the splice goes out a
  // cycle later at the earliest and no cell is written again before its read.
  assign release_push = issue && final_beat;
  assign release_entry = active ? packet_release : '{
          first: source.first,
          last: source.last,
          klass: source.klass,
          cells: cells_of(source.length)
      };

  // Two entries are enough, because every entry is a packet handed over and not
  // yet released, and we never ask for a third while two are unreleased.
  utm_deq_fifo #(
      .Width($bits(release_t)),
      .Depth(ReleaseDepth)
  ) u_release_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(release_push),
      .push_data(release_entry),
      .pop(release_done),
      .out_valid(release_valid),
      .out_data({
        release_splice.first, release_splice.last, release_credit.klass, release_credit.cells
      }),
      .count(unused_release_count)
  );

  assign release_splice.valid = release_valid;
  assign release_done = release_valid && release_splice.ready;
  assign release_credit.valid = release_done;
  assign pkt.released = release_done;
  assign pkt.released_first = release_splice.first;

  // Output FIFO. The shared FIFO can leave its head empty while an entry waits
  // in its RAM, which would put a gap inside a packet, so we keep flops here.
  utm_deq_fifo #(
      .Width($bits(beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_pending),
      .push_data({data_rd.data, read_info.keep, read_info.last, read_info.user}),
      .pop      (drain),
      .out_valid(out_valid),
      .out_data (out_beat),
      .count    (out_count)
  );

  // Gated by the reset so that no beat leaves in the first cycle of a reset
  assign m_axis_tvalid = out_valid && rst_n;
  assign drain = m_axis_tvalid && m_axis_tready;
  assign m_axis_tdata = out_beat.data;
  assign m_axis_tkeep = out_beat.keep;
  assign m_axis_tlast = out_beat.last;
  assign m_axis_tuser = out_beat.user;

  // Beats handed over and not yet accepted, and packets not yet released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent     <= '0;
      unreleased <= '0;
    end else begin
      unsent <= unsent + (pkt.valid ? unsent_t'(pkt.desc.length >> OffsetWidth) : '0) +
          unsent_t'(pkt.valid && (pkt.desc.length[OffsetWidth-1:0] != '0)) - unsent_t'(drain);
      unreleased <= unreleased + 2'(pkt.valid) - 2'(release_done);
    end
  end

  // Ask when the beats left after this cycle are within the lookahead. The
  // queue manager tracks only two packets being read, so we never ask while
  // two are unreleased. Nor do we ask while a packet waits to start, because
  // the next handoff would overwrite it.
  assign want = (drain ? (unsent <= unsent_t'(cfg.port.lookahead) + 1'b1) :
                         (unsent <= unsent_t'(cfg.port.lookahead))) &&
      ((unreleased - 2'(release_done)) <= 2'd1) && !waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next.req <= 1'b0;
    end else if (pkt.valid) begin
      next.req <= 1'b0;
    end else if (want) begin
      next.req <= 1'b1;
    end
  end

endmodule
