// Ghost order of handed-off packets on their way to the egress port
module utm_ghost_egress
  import utm_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
           utm_pkt_if                    pkt,
    input  logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    input  logic                         m_axis_tlast,
    input  logic      [   KeepWidth-1:0] m_axis_tkeep,
    input  logic      [OutUserWidth-1:0] m_axis_tuser,
    output logic                         empty,
    output logic                         full,
    output logic                         beat,
    output logic                         first_beat,
    output logic                         user_match,
    output logic                         last_match,
    output logic                         keep_match
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  pkt_desc_t entry[Depth];
  logic [PtrWidth-1:0] rd_ptr;
  logic [PtrWidth-1:0] wr_ptr;
  logic [PtrWidth:0] used;
  logic [PktBeatsWidth-1:0] sent;
  pkt_desc_t oldest;
  logic [PktBeatsWidth-1:0] beats;
  logic [$clog2(BeatBytes)-1:0] tail_bytes;
  logic [KeepWidth-1:0] tail_keep;
  logic done;

  assign oldest = entry[rd_ptr];
  assign empty = (used == '0);
  assign full = (used == (PtrWidth + 1)'(Depth));
  assign beat = m_axis_tvalid && m_axis_tready;
  assign first_beat = (sent == '0);
  assign done = beat && m_axis_tlast;

  // Expected shape of the beat on the port
  assign beats = beats_of(oldest.length);
  assign tail_bytes = oldest.length[$clog2(BeatBytes)-1:0];
  assign tail_keep = (tail_bytes == '0) ? '1 : ((KeepWidth'(1) << tail_bytes) - 1'b1);
  assign user_match = (m_axis_tuser[PortQueueWidth-1:0] == PortQueueWidth'(oldest.queue)) &&
      (m_axis_tuser[OutUserWidth-1:PortQueueWidth] == PortClassWidth'(oldest.klass));
  assign last_match = (m_axis_tlast == ((sent + 1'b1) == beats));
  assign keep_match = m_axis_tkeep == (m_axis_tlast ? tail_keep : '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      used   <= '0;
      sent   <= '0;
    end else begin
      if (pkt.valid) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (done) begin
        rd_ptr <= rd_ptr + 1'b1;
        sent   <= '0;
      end else if (beat) begin
        sent <= sent + 1'b1;
      end
      used <= used + (PtrWidth + 1)'(pkt.valid) - (PtrWidth + 1)'(done);
    end
  end

  always_ff @(posedge clk) begin
    if (pkt.valid) begin
      entry[wr_ptr] <= pkt.desc;
    end
  end

endmodule
