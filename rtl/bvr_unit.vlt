`verilator_config
// A module linted as its own top leaves most package constants unused
lint_off -rule UNUSEDPARAM -file "*rtl/bvr_pkg.sv"
