# Elaboration checks on the whole design

# Check the shipped size
read_slang -f rtl/mh_lec.f --top mh_lec
hierarchy -check -top mh_lec
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat

# Check a size with a channel count that is not a power of two
design -reset
read_slang -f rtl/mh_lec.f --top mh_lec -G NUM_CHANNELS=5 -G MAX_TAPS=64 -G SLOT_FIRST=37 -G SLOT_PITCH=61
hierarchy -check -top mh_lec
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
