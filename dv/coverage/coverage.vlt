`verilator_config

// line and branch points in the testbench, models and cover modules are not wanted
coverage_off -file "*.svh"
coverage_off -file "*/bfm/*"
coverage_off -file "*/model/*"
coverage_off -file "*/tb_*.sv"
coverage_off -file "*/gen_pkg.sv"
coverage_off -file "*/coverage/*"
