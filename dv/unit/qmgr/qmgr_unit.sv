// Buffer manager and queue manager joined for the unit testbench
module qmgr_unit (
    input logic                clk,
    input logic                rst_n,
          utm_cell_if.bufmgr   cells,
          utm_linkrd_if.bufmgr linkrd,
          utm_splice_if.bufmgr discard_splice,
          utm_splice_if.bufmgr release_splice,
          utm_splice_if.bufmgr pushout_splice,
          utm_qlink_if.qmgr    qlink,
          utm_pop_if.qmgr      pop,
          utm_unlink_if.qmgr   unlink,
          utm_pkt_if.qmgr      pkt,
          utm_class_if.user    cls,
          utm_qstate_if.qmgr   qstate
);

  utm_bufmgr u_bufmgr (
      .clk           (clk),
      .rst_n         (rst_n),
      .cells         (cells),
      .linkrd        (linkrd),
      .discard_splice(discard_splice),
      .release_splice(release_splice),
      .pushout_splice(pushout_splice)
  );

  utm_qmgr u_qmgr (
      .clk   (clk),
      .rst_n (rst_n),
      .qlink (qlink),
      .pop   (pop),
      .unlink(unlink),
      .pkt   (pkt),
      .cls   (cls),
      .qstate(qstate)
  );

endmodule
