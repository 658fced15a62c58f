`verilator_config

// A unit top reads every package of its build and uses only some of their constants
lint_off -rule UNUSEDPARAM -file "*rtl/*/rwz_*_pkg.sv"
