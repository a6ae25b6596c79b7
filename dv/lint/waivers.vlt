`verilator_config

// Each unit takes only its own fields of the shared detector registers: mh_norm
// reads MU_EPC of EPC_BOOST, mh_dtd reads its TIME, and DTD_NCC has no field
// above bit 23
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_norm.v" -match "*'cfg_epc_boost'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_dtd.v" -match "*'cfg_epc_boost'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_dtd.v" -match "*'cfg_dtd_ncc'*"

// mh_nlp forms Sout from e(n), d(n) and the disable flag, so the record's own Sout
// field, which the filter's unit testbench checks, has no reader at the top level
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_lec.v" -match "*'rec_sout'*"

// The synthesis body pads the address and data to the macro's 11-bit address and
// 39-bit word, so the padding bits are never read
lint_off -rule UNUSEDSIGNAL -file "rtl/asap7/mh_ram_sp.v" -match "*'addr_wide'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/asap7/mh_ram_sp.v" -match "*'selected'*"

// The tone disabler takes whole TONE_BLOCK, TONE_TIMING and TONE_RELEASE registers,
// whose upper bits hold no field
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_tone.v" -match "*'cfg_tone_block'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_tone.v" -match "*'cfg_tone_timing'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_tone.v" -match "*'cfg_tone_release'*"
