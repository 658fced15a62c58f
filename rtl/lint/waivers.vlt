`verilator_config

// Every build's configuration package has the same name and lives in a file named after its build
lint_off -rule DECLFILENAME -file "*rtl/pkg/rwz_cfg_*_pkg.sv"

// The package holds constants that only some builds and units read
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rwz_pkg.sv"

// The synchronizer's last stage is the reset of the node, so it is both a flop output and an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/lib/rwz_reset_sync.sv"
