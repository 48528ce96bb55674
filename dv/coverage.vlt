`verilator_config

// the testbench and the bound checkers are not part of the measured RTL
coverage_off -file "*dv/*"
coverage_off -file "*rtl/checkers/*"
