rtl/tracker/lug_tracker_pool.sv
rtl/tracker/lug_tracker_ift.sv
rtl/tracker/lug_tracker_wheel.sv
rtl/tracker/lug_tracker_walk.sv
rtl/tracker/lug_tracker_retx.sv
rtl/tracker/lug_tracker_terms.sv
rtl/tracker/lug_tracker_exec_window.sv
rtl/tracker/lug_tracker_exec_loss.sv
rtl/tracker/lug_tracker_exec.sv
rtl/tracker/lug_tracker_issue.sv
rtl/tracker/lug_tracker_outq.sv
rtl/tracker/lug_tracker_rows.sv
rtl/tracker/lug_tracker_stats.sv
rtl/tracker/lug_tracker_engine.sv
rtl/tracker/lug_tracker.sv
