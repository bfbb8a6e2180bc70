rtl/feedback/lug_feedback_update.sv
rtl/feedback/lug_feedback_out.sv
rtl/feedback/lug_feedback.sv
