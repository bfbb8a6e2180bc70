`verilator_config

// the packages are shared, and a top that is linted alone reads only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*_pkg.sv"

// the reset synchronizer's stages are reset asynchronously and clocked on purpose
lint_off -rule SYNCASYNCNET -file "*rtl/common/lug_rst_sync.sv"
