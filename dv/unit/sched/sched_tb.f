rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_sched_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/sched/sched.f
dv/unit/sched/lug_sched_tb.sv
