`verilator_config

// Every one of the 32,768 normalized mantissas leaves both Newton sums below
// 2^16, so the two clamps cannot fire
coverage_off -file "rtl/mh_recip.v" -lines 175
coverage_off -file "rtl/mh_recip.v" -lines 199

// A strobe is accepted only after the last step_done of the frame and the
// restart pulse follows the accept by one cycle, so the step unit of mh_norm is
// never busy then
coverage_off -file "rtl/mh_norm.v" -lines 266-267

// E(n) sums at most L squares of at most 2^30, so E >> lg stays below 2^31 and
// the power clamp at 2^32 cannot fire
coverage_off -file "rtl/mh_norm_step.v" -lines 410-411
