rtl/sched/lug_sched_gate.sv
rtl/sched/lug_sched_tags.sv
rtl/sched/lug_sched_ctrl.sv
rtl/sched/lug_sched_tq.sv
rtl/sched/lug_sched_stats.sv
rtl/sched/lug_sched_cfg.sv
rtl/sched/lug_sched_admit.sv
rtl/sched/lug_sched_read.sv
rtl/sched/lug_sched_prep.sv
rtl/sched/lug_sched_credits.sv
rtl/sched/lug_sched_half.sv
rtl/sched/lug_sched_commit.sv
rtl/sched/lug_sched_back.sv
rtl/sched/lug_sched.sv
