# Engine invariant proofs

[tasks]
slots proof induction
writes proof pdr
writes_wide proof pdr
banks proof pdr
banks_wide proof pdr
progress proof pdr
cover reach
cover_wide reach

[options]
proof: mode prove
induction: depth 4
reach: mode cover
cover: depth 50
cover_wide: depth 24

[engines]
# Keep the state in bit vectors (--stbv). make formal took 270 s of CPU with them
# and 445 s without, and every cover was reached in the same step.
induction: smtbmc --stbv yices
pdr: abc pdr
reach: smtbmc --stbv yices

[script]
# A pass of 8 taps ends its reads before the first write-back, so the wide
# tasks repeat the write and bank proofs at 32 taps, where the two overlap.
slots: read_slang -D CHECK_SLOTS -D SLOT_LEMMAS -f files.f
writes: read_slang -D CHECK_WRITES -f files.f
writes_wide: read_slang -D CHECK_WRITES -G MAX_TAPS=32 -f files.f
banks: read_slang -D CHECK_BANKS -f files.f
banks_wide: read_slang -D CHECK_BANKS -G MAX_TAPS=32 -f files.f
progress: read_slang -D CHECK_PROGRESS -G RECORD_WAIT=4 -G STEP_WAIT=8 -G SOUT_WAIT=4 -G BUSY_WAIT=4 -f files.f
cover: read_slang -D CHECK_SLOTS -D CHECK_WRITES -D CHECK_PROGRESS -G RECORD_WAIT=4 -G STEP_WAIT=8 -G SOUT_WAIT=4 -G BUSY_WAIT=4 -f files.f
cover_wide: read_slang -D CHECK_BANKS -D COVER_OVERLAP -G MAX_TAPS=32 -f files.f
prep -top mh_formal_top

[file files.f]
--top mh_formal_top
mh_ram_sp.v
mh_mem.v
mh_filt_lane.v
mh_filt_acc.v
mh_filt.v
mh_frame_in.v
mh_frame_seq.v
mh_frame_out.v
mh_frame.v
mh_invariants_formal.sv
mh_formal_top.sv

[files]
rtl/mh_defs.vh
rtl/mh_ram_sp.v
rtl/mh_mem.v
rtl/mh_filt_lane.v
rtl/mh_filt_acc.v
rtl/mh_filt.v
rtl/mh_frame_in.v
rtl/mh_frame_seq.v
rtl/mh_frame_out.v
rtl/mh_frame.v
dv/formal/mh_invariants_formal.sv
dv/formal/mh_formal_top.sv
