+define+LUG_BUILD_LARGE
+incdir+rtl/common
rtl/pkg/lug_cfg_pkg.sv
rtl/pkg/lug_pkg.sv
rtl/pkg/lug_rx_pkg.sv
rtl/pkg/lug_deliver_pkg.sv
rtl/pkg/lug_ctrl_pkg.sv
rtl/pkg/lug_work_pkg.sv
rtl/pkg/lug_sched_pkg.sv
rtl/pkg/lug_cc_pkg.sv
rtl/pkg/lug_tracker_pkg.sv
rtl/pkg/lug_fetch_pkg.sv
rtl/pkg/lug_framer_pkg.sv
rtl/pkg/lug_path_pkg.sv
rtl/pkg/lug_feedback_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/ctrl/ctrl.f
-f rtl/work/work.f
-f rtl/sched/sched.f
-f rtl/cc/cc.f
-f rtl/tracker/tracker.f
-f rtl/fetch/fetch.f
-f rtl/framer/framer.f
-f rtl/path/path.f
-f rtl/feedback/feedback.f
-f rtl/rx/rx.f
-f rtl/deliver/deliver.f
rtl/top/lug_top.sv
