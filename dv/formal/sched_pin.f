+define+LUG_BUILD_SMALL
+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_sched_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/sched/lug_sched_tags.sv
rtl/sched/lug_sched_stats.sv
rtl/sched/lug_sched_prep.sv
rtl/sched/lug_sched_credits.sv
rtl/sched/lug_sched_half.sv
rtl/sched/lug_sched_commit.sv
rtl/sched/lug_sched_back.sv
dv/formal/lug_sched_commit_props.sv
dv/formal/lug_sched_pin_props.sv
dv/formal/lug_sched_commit_formal.sv
