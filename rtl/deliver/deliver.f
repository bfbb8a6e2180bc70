rtl/deliver/lug_deliver_pool.sv
rtl/deliver/lug_deliver_class.sv
rtl/deliver/lug_deliver_advance.sv
rtl/deliver/lug_deliver_issue.sv
rtl/deliver/lug_deliver_out.sv
rtl/deliver/lug_deliver_pipe.sv
rtl/deliver/lug_deliver_placed.sv
rtl/deliver/lug_deliver_write.sv
rtl/deliver/lug_deliver.sv
