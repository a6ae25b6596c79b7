`verilator_config

// Every one of the 32,768 normalized mantissas leaves both Newton sums below
// 2^16, so the two clamps cannot fire
coverage_off -file "rtl/mh_recip.v" -lines 175
coverage_off -file "rtl/mh_recip.v" -lines 199
