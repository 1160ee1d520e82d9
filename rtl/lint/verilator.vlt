`verilator_config

// the package carries the full parameter set, and each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/dfh_pkg.sv"
