`verilator_config
// Line and branch points of the testbench code itself are never reported, and
// in the tests they are most of the instrumented build. Cover points and
// covergroups stay, and none of them is in these files.
coverage_off -file "dv/tb/tb_top.sv"
coverage_off -file "dv/tb/tests_*.svh"
coverage_off -file "dv/unit/*"
