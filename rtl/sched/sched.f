rtl/sched/lug_sched_gate.sv
rtl/sched/lug_sched_tags.sv
rtl/sched/lug_sched_ctrl.sv
rtl/sched/lug_sched_tq.sv
rtl/sched/lug_sched_stats.sv
rtl/sched/lug_sched_cfg.sv
rtl/sched/lug_sched_commit.sv
rtl/sched/lug_sched.sv
