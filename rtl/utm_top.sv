// Egress traffic manager: 64 queues in eight classes over a 2,048-cell shared buffer
//
// Packets enter on the AXI4-Stream slave, are admitted against per-class pools
// (with pushout for video), are written cell by cell into the shared buffer and
// linked into their queue at the last beat. The scheduler picks the next packet
// when dequeue asks, and dequeue streams it out on the master without a gap.
module utm_top
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Switch ingress
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [  DataWidth-1:0] s_axis_tdata,
    input  logic [  KeepWidth-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [InUserWidth-1:0] s_axis_tuser,

    // Port egress
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic [   DataWidth-1:0] m_axis_tdata,
    output logic [   KeepWidth-1:0] m_axis_tkeep,
    output logic                    m_axis_tlast,
    output logic [OutUserWidth-1:0] m_axis_tuser,

    // Pause vectors
    output logic [PauseWidth-1:0] pause_tx,
    input  logic [PauseWidth-1:0] pause_rx,

    // Registers
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  // Cycles from a data buffer read to its data
  localparam int unsigned DataReadLatency = 4;

  // Unit links
  utm_adm_if adm ();
  utm_cell_if cells ();
  utm_qlink_if qlink ();
  utm_pop_if pop ();
  utm_pkt_if pkt ();
  utm_unlink_if unlink ();
  utm_qstate_if qstate ();
  utm_class_if cls ();
  utm_po_if po ();
  utm_next_if next ();
  utm_cfg_if cfg ();
  utm_stat_if stat ();
  utm_linkrd_if linkrd ();
  utm_splice_if discard_splice ();
  utm_splice_if release_splice ();
  utm_splice_if pushout_splice ();
  utm_credit_if discard_credit ();
  utm_credit_if release_credit ();
  utm_data_wr_if data_wr ();
  utm_data_rd_if data_rd ();

  utm_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tuser  (s_axis_tuser),
      .adm           (adm.ingress),
      .cells         (cells.writer),
      .qlink         (qlink.writer),
      .discard_splice(discard_splice.source),
      .discard_credit(discard_credit.source),
      .data_wr       (data_wr.writer),
      .stat          (stat.ingress)
  );

  utm_bufmgr u_bufmgr (
      .clk           (clk),
      .rst_n         (rst_n),
      .cells         (cells.bufmgr),
      .linkrd        (linkrd.bufmgr),
      .discard_splice(discard_splice.bufmgr),
      .release_splice(release_splice.bufmgr),
      .pushout_splice(pushout_splice.bufmgr)
  );

  utm_qmgr u_qmgr (
      .clk   (clk),
      .rst_n (rst_n),
      .qlink (qlink.qmgr),
      .pop   (pop.qmgr),
      .unlink(unlink.qmgr),
      .pkt   (pkt.qmgr),
      .cls   (cls.user),
      .qstate(qstate.qmgr)
  );

  utm_admit u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm           (adm.admit),
      .qstate        (qstate.user),
      .release_credit(release_credit.admit),
      .discard_credit(discard_credit.admit),
      .po            (po.admit),
      .cfg           (cfg.admit),
      .cls           (cls.admit),
      .stat          (stat.admit),
      .pause_tx      (pause_tx)
  );

  utm_pushout u_pushout (
      .clk   (clk),
      .rst_n (rst_n),
      .po    (po.pushout),
      .unlink(unlink.pushout),
      .splice(pushout_splice.source),
      .qstate(qstate.user),
      .cls   (cls.user)
  );

  utm_sched u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .next    (next.sched),
      .pop     (pop.sched),
      .qstate  (qstate.user),
      .cls     (cls.user),
      .cfg     (cfg.sched),
      .pause_rx(pause_rx)
  );

  // TLAST comes from dequeue's output FIFO, whose entries have no reset, so it
  // is held low while TVALID is low and is known from the end of reset on
  logic deq_tlast;

  assign m_axis_tlast = m_axis_tvalid && deq_tlast;

  utm_deq #(
      .ReadLatency(DataReadLatency)
  ) u_deq (
      .clk           (clk),
      .rst_n         (rst_n),
      .next          (next.deq),
      .pkt           (pkt.deq),
      .linkrd        (linkrd.reader),
      .data_rd       (data_rd.reader),
      .release_splice(release_splice.source),
      .release_credit(release_credit.source),
      .cfg           (cfg.deq),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (deq_tlast),
      .m_axis_tuser  (m_axis_tuser)
  );

  utm_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq),
      .cfg     (cfg.regs),
      .stat    (stat.regs),
      .qstate  (qstate.user),
      .cls     (cls.user),
      .pause_tx(pause_tx),
      .pause_rx(pause_rx)
  );

  // Data buffer, written by the ingress and read by dequeue
  utm_data_buf u_data_buf (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (data_wr.en),
      .wr_addr(data_wr.addr),
      .wr_data(data_wr.data),
      .rd_en  (data_rd.en),
      .rd_addr(data_rd.addr),
      .rd_data(data_rd.data)
  );

endmodule
