// AXI4-Stream master, request and release checks of dequeue
module utm_deq_sva
  import utm_pkg::*;
#(
    parameter int unsigned OutDepth = 8,
    parameter int unsigned ReadLatency = 4,
    parameter int unsigned ReleaseDepth = 3,
    localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1),
    localparam int unsigned FlightWidth = $clog2(ReadLatency + 1),
    localparam int unsigned ReleaseLevelWidth = $clog2(ReleaseDepth + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          req,
    input logic                          pkt_valid,
    input len_t                          pkt_length,
    input logic                          released,
    input cell_t                         released_first,
    input logic                          splice_valid,
    input logic                          splice_ready,
    input cell_t                         splice_first,
    input cell_t                         splice_last,
    input logic                          credit_valid,
    input logic                          tvalid,
    input logic                          tready,
    input logic  [        DataWidth-1:0] tdata,
    input logic  [        KeepWidth-1:0] tkeep,
    input logic                          tlast,
    input logic  [     OutUserWidth-1:0] tuser,
    input logic                          waiting,
    input logic                          start,
    input logic  [                  1:0] unreleased,
    input logic                          out_push,
    input logic                          out_pop,
    input logic                          out_valid,
    input logic  [    OutLevelWidth-1:0] out_count,
    input logic  [      FlightWidth-1:0] reads_in_flight,
    input logic                          release_push,
    input logic                          release_pop,
    input logic                          release_valid,
    input logic  [ReleaseLevelWidth-1:0] release_count
);

  // AXI4-Stream master
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ));

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !(tready && tlast) |=> tvalid);

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tlast |->
      (tkeep != '0) && ((tkeep & (tkeep + 1'b1)) == '0));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

  // Output and release FIFOs
  a_out_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> (out_count < OutLevelWidth'(OutDepth)) || out_pop);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_in_flight <= FlightWidth'(ReadLatency));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(out_count) + 32'(reads_in_flight) <= OutDepth);

  a_out_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid);

  a_release_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) release_push |->
      (release_count < ReleaseLevelWidth'(ReleaseDepth)) || release_pop);

  a_release_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) release_pop |-> release_valid);

  // Next-packet request
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !pkt_valid |=> req);

  a_packet_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> req);

  a_req_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |=> !req);

  a_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && waiting |-> start);

  a_two_unreleased :
  assert property (@(posedge clk) disable iff (!rst_n) unreleased <= 2'd2);

  // Release
  a_splice_held :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid && !splice_ready |=>
      splice_valid && $stable(
      {splice_first, splice_last}
  ));

  a_release_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (released == (splice_valid && splice_ready)) && (credit_valid == released) &&
      (!released || (released_first == splice_first)));

  // Release window of the Timing relations. Beats at the egress are numbered
  // from one after each reset, and every packet handed over is given the number
  // of its last beat. Packets leave and are released in the order handed over.
  localparam int unsigned ReleaseAhead = 8;
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned TrackLevelWidth = $clog2(TrackDepth + 1);

  typedef logic [31:0] beat_number_t;
  typedef logic signed [31:0] beat_gap_t;

  beat_number_t handed_beats;
  beat_number_t packet_beats;
  beat_number_t accepted;
  beat_number_t accepted_one_ago;
  beat_number_t accepted_two_ago;
  beat_number_t track_last[TrackDepth];
  logic [TrackLevelWidth-1:0] track_count;
  logic [TrackLevelWidth-1:0] track_slot;
  beat_number_t oldest_last;
  beat_gap_t left_one_ago;
  beat_gap_t left_two_ago;

  assign packet_beats = (beat_number_t'(pkt_length) + beat_number_t'(BeatBytes - 1)) /
      beat_number_t'(BeatBytes);
  assign track_slot = track_count - TrackLevelWidth'(released);
  assign oldest_last = track_last[0];

  // Beats up to the oldest packet's last one still to leave two and three
  // cycles back, signed so that the counts may wrap
  assign left_one_ago = beat_gap_t'(oldest_last - accepted_one_ago);
  assign left_two_ago = beat_gap_t'(oldest_last - accepted_two_ago);

  // Beats accepted before this cycle, the cycle before and the one before that
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted         <= '0;
      accepted_one_ago <= '0;
      accepted_two_ago <= '0;
    end else begin
      accepted         <= accepted + beat_number_t'(tvalid && tready);
      accepted_one_ago <= accepted;
      accepted_two_ago <= accepted_one_ago;
    end
  end

  // Last beat of every packet handed over and not yet released, oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_beats <= '0;
      track_count  <= '0;
    end else begin
      handed_beats <= handed_beats + (pkt_valid ? packet_beats : '0);
      track_count  <= track_count + TrackLevelWidth'(pkt_valid) - TrackLevelWidth'(released);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TrackDepth; i++) begin
      if (pkt_valid && (TrackLevelWidth'(i) == track_slot)) begin
        track_last[i] <= handed_beats + packet_beats;
      end else if (released && (i + 1 < TrackDepth)) begin
        track_last[i] <= track_last[i+1];
      end
    end
  end

  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> track_slot < TrackLevelWidth'(TrackDepth));

  // Released in a cycle after the handover, so after the packet was chosen
  a_release_after_choice :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> track_count != '0);

  // Not before 2 cycles after the beat ReleaseAhead beats ahead of the last one
  a_release_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      released |-> left_one_ago <= beat_gap_t'(ReleaseAhead));

  // Not later than 2 cycles after the last beat
  a_release_late :
  assert property (@(posedge clk) disable iff (!rst_n) track_count != '0 |-> left_two_ago > 0);

endmodule

bind utm_deq utm_deq_sva #(
    .OutDepth    (OutDepth),
    .ReadLatency (ReadLatency),
    .ReleaseDepth(ReleaseDepth)
) u_deq_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .req            (next.req),
    .pkt_valid      (pkt.valid),
    .pkt_length     (pkt.desc.length),
    .released       (pkt.released),
    .released_first (pkt.released_first),
    .splice_valid   (release_splice.valid),
    .splice_ready   (release_splice.ready),
    .splice_first   (release_splice.first),
    .splice_last    (release_splice.last),
    .credit_valid   (release_credit.valid),
    .tvalid         (m_axis_tvalid),
    .tready         (m_axis_tready),
    .tdata          (m_axis_tdata),
    .tkeep          (m_axis_tkeep),
    .tlast          (m_axis_tlast),
    .tuser          (m_axis_tuser),
    .waiting        (waiting),
    .start          (start),
    .unreleased     (unreleased),
    .out_push       (read_pending),
    .out_pop        (drain),
    .out_valid      (out_valid),
    .out_count      (out_count),
    .reads_in_flight(reads_in_flight),
    .release_push   (release_push),
    .release_pop    (release_done),
    .release_valid  (release_valid),
    .release_count  (unused_release_count)
);
