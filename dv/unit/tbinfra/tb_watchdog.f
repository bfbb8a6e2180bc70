-f dv/tb/lug_tb.f
dv/unit/tbinfra/tb_watchdog.sv
