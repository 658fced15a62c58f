`verilator_config

// Every build's configuration package has the same name and lives in a file named after its build
lint_off -rule DECLFILENAME -file "*rtl/pkg/rwz_cfg_*_pkg.sv"

// The package holds the constants of units that land later (windows, sweep BIs, bypass responses)
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/rwz_pkg.sv"

// The bypass unit and the register block land later; their top-level ports are final and unread until then
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rwz_top.sv" -match "*'byp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rwz_top.sv" -match "*'apb_*"

// Error events, idle status and the active domain set are read by the register block, which lands later
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rwz_top.sv" -match "*_err*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rwz_top.sv" -match "*_idle'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rwz_top.sv" -match "*'dec_reg_active_dmask'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rwz_top.sv" -match "*'dec_core_domain'"

// The synchronizer's last stage is the reset of the node, so it is both a flop output and an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/lib/rwz_reset_sync.sv"
