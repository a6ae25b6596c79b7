`verilator_config

// Each unit takes only its own fields of the shared detector register EPC_BOOST:
// mh_norm reads MU_EPC and mh_dtd reads TIME
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_norm.v" -match "*'cfg_epc_boost'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_dtd.v" -match "*'cfg_epc_boost'*"

// FINE_STEP is split the same way (mh_norm reads MU_FINE and mh_dtd reads TIME),
// and the upper half of FINE_RISE holds no field
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_norm.v" -match "*'cfg_fine_step'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_dtd.v" -match "*'cfg_fine_step'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_dtd.v" -match "*'cfg_fine_rise'*"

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

// Below 32 channels the context RAMs take fewer address bits than the channel field
// gives, and the channel event decode has no reader at or above NUM_CHANNELS
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_tone.v" -match "*'ram_addr_full'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_nlp.v" -match "*'ram_addr_full'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_nlp_refit_shape.v" -match "*'addr_full'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_regs.v" -match "*'overrun_rin_hits'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_regs.v" -match "*'overrun_sin_hits'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_regs.v" -match "*'drop_sout_hits'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/mh_regs.v" -match "*'drop_rout_hits'*"
