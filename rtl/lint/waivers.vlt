`verilator_config

// The macro model is a simulation stand-in whose file name follows the macro
lint_off -rule DECLFILENAME -file "*rtl/models/fakeregfile_128x64.sv"

// Every build's configuration package has the same name and lives in a file named after its build
lint_off -rule DECLFILENAME -file "*rtl/pkg/rwz_cfg_*_pkg.sv"
