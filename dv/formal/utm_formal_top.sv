// Formal harness: the units wired as in utm_top, with free configuration and data
module utm_formal_top
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Switch ingress
    input logic                   s_axis_tvalid,
    input logic [  KeepWidth-1:0] s_axis_tkeep,
    input logic                   s_axis_tlast,
    input logic [InUserWidth-1:0] s_axis_tuser,

    // Port egress and pause
    input logic                  m_axis_tready,
    input logic [PauseWidth-1:0] pause_rx,

    // COMMIT of the free configuration
    input logic commit,

    // Data buffer read data
    input logic [DataWidth-1:0] ram_rd_data,

    // Choices of the stand-ins
    input logic                         sched_want,
    input queue_t                       sched_queue,
    input logic                         admit_ready,
    input logic                         admit_answer,
    input logic                         admit_admit,
    input logic        [NumClasses-1:0] admit_link_hold,
    input logic                         admit_slack_active,
    input class_t                       admit_slack_class,
    input logic signed [  CountWidth:0] admit_slack_cells,
    input count_t      [NumClasses-1:0] admit_occupancy,
    input count_t      [NumClasses-1:0] admit_in_flight,
    input count_t                       admit_total,
    input logic                         pushout_want,
    input queue_t                       pushout_queue,
    input cell_t                        pushout_victim,
    input logic                         pushout_confirm,
    input logic                         deq_ask,
    input logic                         deq_finish,
    input logic                         source_start,
    input queue_t                       source_queue,
    input class_t                       source_class,
    input len_t                         source_length,
    input logic                         source_open,
    input cell_t                        source_first,
    input cell_t                        source_last,
    input logic                         source_finish,
    input logic                         source_spoil,
    input logic                         writer_grow,
    input logic                         writer_finish,
    input logic                         writer_spoil,
    input queue_t                       writer_queue,
    input len_t                         writer_length,
    input logic        [           2:0] splice_ready,
    input cell_t                        link_next,
    input logic                         queue_link,
    input queue_t                       queue_link_queue,
    input len_t                         queue_link_length,
    input logic                         queue_evict,
    input queue_t                       queue_evict_queue,
    input logic                         queue_grant,
    input logic                         queue_refuse,
    input len_t                         queue_next_length,
    input logic                         lists_take_link,
    input logic                         lists_take_pop,
    input cell_t                        lists_next_first,
    input len_t                         lists_next_length,
    input cell_t                        lists_prev_first,
    input len_t                         lists_prev_length
);

  // Outputs are kept inside, so the data path drops out of the model.
  logic s_axis_tready;
  logic m_axis_tvalid;
  logic [DataWidth-1:0] m_axis_tdata;
  logic [KeepWidth-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [OutUserWidth-1:0] m_axis_tuser;
  logic [PauseWidth-1:0] pause_tx;

  // Free configuration, steady for the whole run
  class_t [NumQueues-1:0] any_map;
  class_pool_cfg_t [NumClasses-1:0] any_pool;
  class_sched_cfg_t [NumClasses-1:0] any_class_sched;
  logic [NumQueues-1:0][QuantumWidth-1:0] any_queue_quantum;
  port_sched_cfg_t any_port;

  logic started = 1'b0;
  logic committed;
  logic ing_pending;
  logic s_axis_hold;
  logic [KeepWidth-1:0] s_axis_tkeep_q;
  logic s_axis_tlast_q;
  logic [InUserWidth-1:0] s_axis_tuser_q;
  int unsigned reserved;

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

  // Registers without reset start at any value, and these keep theirs.
  always_ff @(posedge clk) begin
    any_map           <= any_map;
    any_pool          <= any_pool;
    any_class_sched   <= any_class_sched;
    any_queue_quantum <= any_queue_quantum;
    any_port          <= any_port;
  end

  // Reset in the first cycle
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Ingress source holds a beat until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axis_hold <= 1'b0;
    end else begin
      s_axis_hold <= s_axis_tvalid && !s_axis_tready;
    end
    s_axis_tkeep_q <= s_axis_tkeep;
    s_axis_tlast_q <= s_axis_tlast;
    s_axis_tuser_q <= s_axis_tuser;
  end

  always_comb begin
    if (rst_n && s_axis_hold) begin
      assume (s_axis_tvalid);
      assume (s_axis_tkeep == s_axis_tkeep_q);
      assume (s_axis_tlast == s_axis_tlast_q);
      assume (s_axis_tuser == s_axis_tuser_q);
    end
  end

  // Only configurations that COMMIT accepts
  always_comb begin
    reserved = '0;
    for (int k = 0; k < NumClasses; k++) begin
      reserved += int'(any_pool[k].reserve) + (any_pool[k].lossless ? int'(any_pool[k].headroom) : 0);
    end
    assume (reserved <= NumCells);
    for (int k = 0; k < NumClasses; k++) begin
      assume (any_pool[k].reserve <= count_t'(NumCells));
      assume (any_pool[k].headroom <= count_t'(NumCells));
    end
  end

  // Registers: the reset profile until COMMIT, the free configuration after
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed   <= 1'b0;
      ing_pending <= 1'b0;
    end else begin
      if (commit) begin
        committed <= 1'b1;
      end
      if (commit) begin
        ing_pending <= 1'b1;
      end else if (cfg.ing_applied || cfg.ing_refused) begin
        ing_pending <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      cfg.shadow_map[q] = (rst_n && committed) ? any_map[q] : class_t'(q >> 1);
`ifdef UTM_FORMAL_QUANTUM
      // One constant quantum for every queue, so the bound's divisions fold away
      cfg.queue_quantum[q] = QuantumWidth'(`UTM_FORMAL_QUANTUM);
`else
      cfg.queue_quantum[q] = any_queue_quantum[q];
`endif
    end
    for (int k = 0; k < NumClasses; k++) begin
      cfg.class_sched[k] = any_class_sched[k];
      if (rst_n && committed) begin
        cfg.shadow_pool[k] = any_pool[k];
      end else if (k == NumClasses - 1) begin
        cfg.shadow_pool[k] = '{
            lossless: 1'b1,
            pushout: 1'b0,
            alpha: AlphaWidth'(AlphaUnity),
            reserve: count_t'(4),
            headroom: count_t'(4),
            xoff: count_t'(4),
            xon: count_t'(3)
        };
      end else begin
        cfg.shadow_pool[k] = '{
            lossless: 1'b0,
            pushout: 1'b0,
            alpha: AlphaWidth'(AlphaUnity),
            reserve: count_t'(1),
            headroom: '0,
            xoff: '0,
            xon: '0
        };
      end
    end
    cfg.port = any_port;
    cfg.ing_pending = ing_pending;
    cfg.egr_pending = 1'b0;
  end

  // Units as in utm_top, without the registers and the data buffer. Each
  // property group swaps the units outside its proof for free stand-ins that
  // keep only their interface rules.
`ifdef UTM_FORMAL_PACKET_SOURCE
  utm_env_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (source_start),
      .fresh_queue   (source_queue),
      .fresh_class   (source_class),
      .fresh_length  (source_length),
      .open_now      (source_open),
      .open_cell     (source_first),
      .open_last     (source_last),
      .finish        (source_finish),
      .spoil         (source_spoil),
      .adm           (adm),
      .qlink         (qlink),
      .discard_splice(discard_splice),
      .discard_credit(discard_credit),
      .release_splice(release_splice),
      .pushout_splice(pushout_splice),
      .stat          (stat)
  );

  // No buffer manager behind a packet-level source
  assign discard_splice.ready = splice_ready[0];
  assign release_splice.ready = splice_ready[1];
  assign pushout_splice.ready = splice_ready[2];
  assign linkrd.rd_next = link_next;
  assign s_axis_tready = 1'b0;
`elsif UTM_FORMAL_CELL_SOURCE
  utm_env_writer u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .grow          (writer_grow),
      .finish        (writer_finish),
      .spoil         (writer_spoil),
      .queue         (writer_queue),
      .length        (writer_length),
      .cells         (cells),
      .qlink         (qlink),
      .discard_splice(discard_splice),
      .discard_credit(discard_credit),
      .cls           (cls)
  );

  assign adm.req_valid  = 1'b0;
  assign adm.req_queue  = '0;
  assign adm.req_class  = '0;
  assign adm.req_length = '0;
  assign adm.req_cells  = '0;
  assign s_axis_tready  = 1'b0;

  utm_bufmgr u_bufmgr (
      .clk           (clk),
      .rst_n         (rst_n),
      .cells         (cells.bufmgr),
      .linkrd        (linkrd.bufmgr),
      .discard_splice(discard_splice.bufmgr),
      .release_splice(release_splice.bufmgr),
      .pushout_splice(pushout_splice.bufmgr)
  );
`else
  utm_ingress u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  ('0),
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
`endif

`ifdef UTM_FORMAL_FREE_QMGR
  utm_env_qmgr u_qmgr (
      .clk        (clk),
      .rst_n      (rst_n),
      .link       (queue_link),
      .link_queue (queue_link_queue),
      .link_length(queue_link_length),
      .evict      (queue_evict),
      .evict_queue(queue_evict_queue),
      .grant      (queue_grant),
      .refuse     (queue_refuse),
      .next_length(queue_next_length),
      .qlink      (qlink),
      .pop        (pop),
      .unlink     (unlink),
      .pkt        (pkt),
      .cls        (cls),
      .qstate     (qstate)
  );
`elsif UTM_FORMAL_LIST_QMGR
  utm_env_lists u_qmgr (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_link  (lists_take_link),
      .take_pop   (lists_take_pop),
      .next_first (lists_next_first),
      .next_length(lists_next_length),
      .prev_first (lists_prev_first),
      .prev_length(lists_prev_length),
      .qlink      (qlink),
      .pop        (pop),
      .unlink     (unlink),
      .pkt        (pkt),
      .cls        (cls),
      .qstate     (qstate)
  );
`else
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
`endif

`ifdef UTM_FORMAL_FREE_ADMIT
  utm_env_admit u_admit (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (admit_ready),
      .answer      (admit_answer),
      .admit       (admit_admit),
      .link_hold   (admit_link_hold),
      .slack_active(admit_slack_active),
      .slack_class (admit_slack_class),
      .slack_cells (admit_slack_cells),
      .occupancy   (admit_occupancy),
      .in_flight   (admit_in_flight),
      .total       (admit_total),
      .adm         (adm),
      .po          (po),
      .cfg         (cfg),
      .cls         (cls),
      .stat        (stat),
      .pause_tx    (pause_tx)
  );

  utm_env_pushout #(
`ifdef UTM_FORMAL_PROGRESS
      .SpareTop(1'b1)
`else
      .SpareTop(1'b0)
`endif
  ) u_pushout (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (pushout_want),
      .queue  (pushout_queue),
      .victim (pushout_victim),
      .confirm(pushout_confirm),
      .po     (po),
      .unlink (unlink),
      .splice (pushout_splice),
      .cls    (cls)
  );
`else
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
`endif

`ifdef UTM_FORMAL_FREE_SCHED
  utm_env_sched u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .want (sched_want),
      .queue(sched_queue),
      .next (next),
      .pop  (pop),
      .cfg  (cfg)
  );
`else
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
`endif

`ifdef UTM_FORMAL_FREE_DEQ
  utm_env_deq u_deq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ask           (deq_ask),
      .finish        (deq_finish),
      .next          (next),
      .pkt           (pkt),
      .release_splice(release_splice),
      .release_credit(release_credit)
  );

  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata  = '0;
  assign m_axis_tkeep  = '0;
  assign m_axis_tlast  = 1'b0;
  assign m_axis_tuser  = '0;
`else
  utm_deq u_deq (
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
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser)
  );
`endif

  // The data buffer carries no control, so its read data is left free.
  assign data_rd.data = ram_rd_data;

  utm_formal_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .adm           (adm),
      .cells         (cells),
      .qlink         (qlink),
      .pop           (pop),
      .pkt           (pkt),
      .unlink        (unlink),
      .qstate        (qstate),
      .cls           (cls),
      .po            (po),
      .cfg           (cfg),
      .discard_splice(discard_splice),
      .release_splice(release_splice),
      .pushout_splice(pushout_splice),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .pause_rx      (pause_rx)
  );

endmodule
