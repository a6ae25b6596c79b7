`verilator_config

// The record's d(n), y(n) and max |x| fields feed the double-talk detector and the
// nonlinear processor, which this release does not contain
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_lec.v" -match "*'rec_sin'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_lec.v" -match "*'rec_y'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_lec.v" -match "*'rec_max_abs'*"

// The detector, tone and NLP configuration has no reader until those units are
// instantiated
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_lec.v" -match "*'cfg_*"

// The low-priority reciprocal port serves the comfort-noise refit, which this release
// does not contain, so its results have no reader yet
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_lec.v" -match "*'lp_recip_*"

// The synthesis body pads the address and data to the macro's 11-bit address and
// 39-bit word, so the padding bits are never read
lint_off -rule UNUSEDSIGNAL -file "rtl/asap7/mh_ram_sp.v" -match "*'addr_wide'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/asap7/mh_ram_sp.v" -match "*'selected'*"
