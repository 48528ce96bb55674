`verilator_config

// the testbench and the bound checkers are not part of the measured RTL
coverage_off -file "*dv/*"
coverage_off -file "*rtl/checkers/*"

// The constant functions of the CRC units build the xor masks of localparams and run only at
// elaboration, so their lines can never count in a simulation. Their results are checked by the
// crc24, lane_tx and lane_rx benches against bit-serial models and the worked examples.
coverage_off -file "*rtl/link/azd_crc24_beat.v" -lines 56-98
coverage_off -file "*rtl/lane/azd_crc32_64.v" -lines 24-58

// Files of rtl/ that have no line point left are listed here with their reason, and the coverage
// report fails on any other file of rtl/ without one.
// unmeasured rtl/lane/azd_crc32_64.v: its logic is continuous assignments of xor masks, which line
// coverage does not instrument
// unmeasured rtl/top/azd_d2d_top.v: it has no always block or function, so line coverage gives it no point
// unmeasured rtl/top/azd_c2c_top.v: it has no always block or function, so line coverage gives it no point
// unmeasured rtl/common/azd_clk_fwd.v: it has no always block or function, so line coverage gives it no point
