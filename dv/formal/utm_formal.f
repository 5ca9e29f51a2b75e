// Sources of the formal harness, paths relative to this list (read with -F)

// The design as synthesized
-F ../../rtl/utm_top.f

// Stand-ins, ghost models and properties
utm_env_sched.sv
utm_env_admit.sv
utm_env_pushout.sv
utm_env_deq.sv
utm_env_ingress.sv
utm_env_writer.sv
utm_env_qmgr.sv
utm_qmgr_rules.sv
utm_env_lists.sv
+incdir+.
utm_ghost_pkg.sv
utm_ghost_cells.sv
utm_ghost_queues.sv
utm_ghost_lists.sv
utm_ghost_egress.sv
utm_ghost_config.sv
utm_ghost_admission.sv
utm_ghost_progress.sv
utm_formal_props.sv
utm_formal_top.sv
utm_formal_qmgr.sv
