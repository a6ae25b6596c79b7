# Equivalence of mutant M30 with the original refit engine
#
# The mutant only widens a sign extension that the function truncates to its
# own width. The refit's submodules are read as black boxes, because the
# mutant changes neither their source nor their connections.

[gold]
read_verilog -lib -I@GOLD@ @GOLD@/mh_nlp_refit_shape.v @GOLD@/mh_nlp_refit_gain.v @GOLD@/mh_nlp_refit_recip.v @GOLD@/mh_nlp_refit_coef.v
read_verilog -I@GOLD@ @GOLD@/mh_nlp_refit.v
prep -top mh_nlp_refit

[gate]
read_verilog -lib -I@GATE@ @GATE@/mh_nlp_refit_shape.v @GATE@/mh_nlp_refit_gain.v @GATE@/mh_nlp_refit_recip.v @GATE@/mh_nlp_refit_coef.v
read_verilog -I@GATE@ @GATE@/mh_nlp_refit.v
prep -top mh_nlp_refit

# Try the SAT induction inside Yosys first, because it runs no solver process
# per partition. A partition that it leaves unproved falls through to sby.
# The proof took 26 s of CPU this way and 231 s with sby alone.
[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
