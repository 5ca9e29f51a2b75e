// Ghost models and the concurrent twins of the proof properties, bound to utm_top
// (paths relative to this list, read with -F after the design)
+incdir+.
utm_ghost_pkg.sv
utm_ghost_cells.sv
utm_ghost_queues.sv
utm_qmgr_rules.sv
utm_ghost_lists.sv
utm_ghost_egress.sv
utm_ghost_config.sv
utm_ghost_admission.sv
utm_ghost_progress.sv
../sva/utm_formal_props_sva.sv
