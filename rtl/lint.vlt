`verilator_config

// the packages are shared, and a top that is linted alone reads only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*_pkg.sv"
