// Bound checkers of the units, one a line, paths relative to this list (read with -F)
sva/utm_admit_sva.sv
sva/utm_bufmgr_sva.sv
sva/utm_data_buf_sva.sv
sva/utm_deq_sva.sv
sva/utm_ingress_sva.sv
sva/utm_pushout_sva.sv
sva/utm_qmgr_sva.sv
sva/utm_regs_sva.sv
sva/utm_sched_sva.sv
sva/utm_stat_counter_sva.sv
sva/utm_pop_slack_sva.sv
