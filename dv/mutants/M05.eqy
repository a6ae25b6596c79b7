# Equivalence of mutant M05 with the original input buffer
#
# Both designs start in their reset state, so the reset value of the staged
# data is the only difference. The staged data and valid registers are left
# unmatched, so each proof sees that the data is loaded with its valid bit.

[gold]
read_verilog -I@GOLD@ @GOLD@/mh_frame_in.v
prep -top mh_frame_in
memory_map
opt_dff
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE

[gate]
read_verilog -I@GATE@ @GATE@/mh_frame_in.v
prep -top mh_frame_in
memory_map
opt_dff
dffinit -ff $sdff Q SRST_VALUE -ff $sdffe Q SRST_VALUE -ff $sdffce Q SRST_VALUE

[match *]
gold-nomatch stage_data_reg
gate-nomatch stage_data_reg
gold-nomatch stage_valid_reg
gate-nomatch stage_valid_reg

# Try the SAT induction inside Yosys first, because it runs no solver process
# per partition. A partition that it leaves unproved falls through to sby.
# The proof took 51 s of CPU this way and 205 s with sby alone.
[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc yices
