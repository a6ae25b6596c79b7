# Elaboration checks on the whole design
read_slang -f rtl/mh_lec.f --top mh_lec
hierarchy -check -top mh_lec
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
