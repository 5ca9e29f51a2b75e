// Synthesis sources of utm_top, one a line, paths relative to this list (read with -F)

// Package and interfaces
utm_pkg.sv
utm_adm_if.sv
utm_cell_if.sv
utm_cfg_if.sv
utm_class_if.sv
utm_credit_if.sv
utm_data_rd_if.sv
utm_data_wr_if.sv
utm_linkrd_if.sv
utm_next_if.sv
utm_pkt_if.sv
utm_po_if.sv
utm_pop_if.sv
utm_qlink_if.sv
utm_qstate_if.sv
utm_splice_if.sv
utm_stat_if.sv
utm_unlink_if.sv

// Shared blocks
utm_ram_1r1w.sv
utm_sync_fifo.sv
utm_data_buf.sv

// Units, each unit's own sub-modules ahead of it
utm_ingress.sv
utm_bufmgr.sv
utm_qmgr_wbuf.sv
utm_qmgr.sv
utm_admit_counters.sv
utm_admit.sv
utm_pushout.sv
utm_sched_rr.sv
utm_sched_bucket.sv
utm_sched_queues.sv
utm_sched.sv
utm_deq_fifo.sv
utm_deq.sv
utm_stat_counter.sv
utm_regs_config.sv
utm_regs_counters.sv
utm_regs.sv

// Top
utm_top.sv
