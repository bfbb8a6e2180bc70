rtl/work/lug_work_sq.sv
rtl/work/lug_work_rd.sv
rtl/work/lug_work_msg.sv
rtl/work/lug_work_rmw.sv
rtl/work/lug_work_link.sv
rtl/work/lug_work_cpl.sv
rtl/work/lug_work_fill.sv
rtl/work/lug_work_cq_write.sv
rtl/work/lug_work_cq.sv
rtl/work/lug_work_list.sv
rtl/work/lug_work_in.sv
rtl/work/lug_work_cfg.sv
rtl/work/lug_work_err.sv
rtl/work/lug_work_stats.sv
rtl/work/lug_work_qpctl.sv
rtl/work/lug_work.sv
