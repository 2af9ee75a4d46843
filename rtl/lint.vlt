`verilator_config
// Package constants and types are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "rtl/common/ura_pkg.sv"
