+define+LUG_BUILD_SMALL
+incdir+rtl/common
+incdir+dv/formal
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_sched_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/sched/lug_sched_tags.sv
dv/formal/lug_sched_tags_props.sv
dv/formal/lug_sched_tags_bind.sv
dv/formal/lug_sched_tags_formal.sv
