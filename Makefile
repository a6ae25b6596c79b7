# Mahina-LEC build, lint and test

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

RTL_F := rtl/mh_lec.f
SYN_F := rtl/mh_lec_asap7.f
MACRO_MODEL := dv/gate/fakeram7_2048x39.v dv/gate/fakeram_256x64.v
RTL_SRC := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F))
WAIVERS := dv/lint/waivers.vlt

RTL_DIR ?= rtl
TB_SRC := dv/tb/mh_ref_det_pkg.sv dv/tb/mh_ref_nlp_pkg.sv dv/tb/mh_ref_pkg.sv dv/tb/mh_plant_pkg.sv \
	dv/tb/mh_tb_pkg.sv dv/tb/mh_tb_tests_pkg.sv dv/tb/mh_tb_det_tests_pkg.sv dv/tb/mh_tb_nlp_tests_pkg.sv \
	dv/tb/mh_tb_meet_tests_pkg.sv dv/tb/mh_lec_tb.sv dv/tb/mh_tb_header.cpp
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
UNIT_RTL := $(addprefix $(RTL_DIR)/,mh_ram_sp.v mh_mem.v mh_filt_lane.v mh_filt_acc.v mh_filt.v)
UNIT_CHECKERS := dv/checkers/mh_filt_sva.sv dv/checkers/mh_mem_sva.sv
NLP_RTL := $(addprefix $(RTL_DIR)/,mh_ram_sp.v mh_nlp_path.v mh_nlp_refit_shape.v mh_nlp_refit_gain.v mh_nlp_refit_recip.v mh_nlp_refit_coef.v mh_nlp_refit.v mh_nlp.v)
NLP_TB := dv/tb/mh_ref_det_pkg.sv dv/tb/mh_ref_nlp_pkg.sv dv/tb/mh_ref_pkg.sv dv/unit/mh_nlp_tb.sv
NLP_CHECKERS := $(filter-out dv/checkers/mh_nlp_recip_sva.sv,$(sort $(wildcard dv/checkers/mh_nlp*_sva.sv)))
# Compile the Verilator library at -O3. It takes about 6% off the CPU time of slot_2000.
SIM_OPT ?= -O2
SIM_MODE ?= --binary
# Link the -O1 builds with link-time optimization and the library at -O1, so that GCC inlines
# the assertion-control query. On the instrumented mid build it cut the build from 161 s to
# 122 s of CPU, and dtd_epc from 169 s to 166 s. At -O2 it added 15 s to the ship and
# cover-point builds and saved nothing in their runs (slot_2000 5% slower, tone_threshold
# 1% faster), because the query takes only about 2% of their CPU.
# The mutant script replaces SIM_ARGS, so that a mutant relinks without it.
SIM_LTO := -CFLAGS -flto=2 -CFLAGS --param=inline-unit-growth=400 -LDFLAGS -flto=2 -MAKEFLAGS OPT_GLOBAL=$(SIM_OPT) \
	$(addprefix -CFLAGS ,-fipa-cp -finline-functions -finline-small-functions -fpeel-loops)
SIM_ARGS ?= $(if $(filter -O1,$(SIM_OPT)),$(SIM_LTO))
SIM_FLAGS := $(SIM_MODE) --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 2 -MAKEFLAGS OPT_FAST=$(SIM_OPT) -MAKEFLAGS OPT_GLOBAL=-O3 $(SIM_ARGS)
RUN_FLAGS := +verilator+rand+reset+2

# Compile through ccache when it is installed, with one cache for every build folder
# Verilator's makefiles put OBJCACHE in front of each compile. The cache key covers the
# precompiled header and every included file, so an object is reused only for the same
# generated source, flags and parameter set.
CCACHE := $(shell command -v ccache)
export OBJCACHE ?= $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

COV_FLAGS :=
COV_VLT = $(filter %.vlt,$(COV_FLAGS))
COV_BUILD := $(BUILD)/cov
COV_USER_BUILD := $(BUILD)/cov_user
COV_TARGET := 90

# COVERAGE=1 runs the tests on instrumented binaries in $(COV_BUILD) and $(COV_USER_BUILD)
COVERAGE ?=
RUN_BUILD := $(if $(COVERAGE),$(COV_BUILD),$(BUILD))
COV_RUN_FLAGS := --coverage-line --coverage-user dv/coverage/exclusions.vlt
COV_USER_FLAGS := --coverage-user

# Compile the line-coverage binaries at -O1
# It takes about 40% off their compile, and their runs were no slower than at -O2.
COV_OPT := -O1

# Parameter sets of the top-level testbench
CONFIG_ship :=
CONFIG_mid := -GNUM_CHANNELS=8 -GMAX_TAPS=64 -GSLOT_FIRST=32 -GSLOT_PITCH=64
CONFIG_small := -GNUM_CHANNELS=2 -GMAX_TAPS=8 -GSLOT_FIRST=4 -GSLOT_PITCH=2
CONFIG_odd := -GNUM_CHANNELS=5 -GMAX_TAPS=64 -GSLOT_FIRST=37 -GSLOT_PITCH=61
CONFIG_erle := -GNUM_CHANNELS=4 -GMAX_TAPS=1024 -GSLOT_FIRST=64 -GSLOT_PITCH=16
CONFIG_unit := -GNUM_CHANNELS=32 -GMAX_TAPS=1024
CONFIG_unitsmall := -GNUM_CHANNELS=2 -GMAX_TAPS=8
CONFIG_nlp := -GNUM_CHANNELS=4 -GMAX_TAPS=16
CONFIG_nlpwide := -GNUM_CHANNELS=32 -GMAX_TAPS=8

# Tests as name@config, each run with seed 1 unless a seed follows
TESTS := \
	slot_2000@ship erle@erle erle_low@erle:3 pulse_far_end@erle \
	selftest@model \
	filt_mem@unit filt_mem@unitsmall refit@unitrefit refit@unitrefit:2 \
	nlp@nlp nlp@nlp:2 nlp@nlpwide cng_level_low@nlpwide \
	cng_level@erle nlp_gating@mid nlp_reversal@mid cng_refit_timing@mid cng_tone_background@mid cng_restart@mid cng_refit_phase@mid cng_after_silence@small cng_after_speech@small cng_loud_speech@small cng_soft_speech@small \
	cng_turn_after_speech@small cng_soft_seed@small cng_syllables@small cng_long_speech@small \
	cng_background_rise@small \
	basic@mid random_traffic@mid random_traffic@mid:2 random_traffic@mid:3 \
	reset_mid_traffic@mid reset_mid_traffic@mid:2 reset_mid_traffic@mid:3 enable_disable@mid \
	reset_after_faults@mid stall_slot_edges@mid input_burst@mid \
	strobe_edge_beats@mid strobe_edge_beats@mid:2 \
	port_errors@mid port_errors@mid:2 event_timing@mid strobe_errors@mid long_stall@mid long_stall@mid:2 \
	clipped_near_silent_far@mid clear_while_frozen@mid clear_against_diverge@mid meet_channel@mid \
	dtd_double_talk@mid dtd_echo_jump@mid dtd_epc@mid dtd_diverge@mid dtd_fine@mid dtd_fine_config@mid dtd_clipped_silent_far@mid \
	dtd_sin_gap@mid dtd_fresh_delay@erle \
	tone_detect@mid tone_reject@mid tone_release@mid tone_threshold@mid dtd_boundary@mid tone_boundary@mid \
	reset_in_t0@mid clear_in_double_talk@mid reversal_in_comfort_noise@mid register_map@mid status_timing@mid \
	counter_wrap@mid detector_posting@mid \
	small_wideband@small busy_strobe@small busy_strobe@small:2 \
	basic@odd random_traffic@odd reset_mid_traffic@odd mode_mix@odd \
	basic@ship mode_switch_all@ship frame_load_wb@ship

# Dumps that the float checks must find: four channels of each ERLE run and one refit file per nlp run
ERLE_DUMPS := $(if $(filter erle@erle,$(TESTS)),4,0)
ERLE_LOW_DUMPS := $(if $(filter erle_low@erle%,$(TESTS)),4,0)
REFIT_DUMPS := $(words $(filter nlp@%,$(TESTS)))

# Tests that fail for a reason given in the README's known issues
# The summary still prints their failures and fails if one of them passes.
KNOWN_FAIL :=

# Cover points that no test reaches yet, listed in the README's known issues
# make coverage prints them, and notes a listed point that a run has hit.
KNOWN_UNHIT :=

.PHONY: all lint elab test coverage formal mutants synth pnr gate clean

all: lint elab test

# Size with a channel count that is not a power of two, linted beside the shipped one
LINT_ODD := -GNUM_CHANNELS=5 -GMAX_TAPS=64 -GSLOT_FIRST=37 -GSLOT_PITCH=61

# Lint the simulation and ASAP7 builds with Verilator and slang
lint: $(RTL_SRC) $(WAIVERS)
	@echo "lint: verilator -Wall, simulation build"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(RTL_F) $(WAIVERS)
	@echo "lint: verilator -Wall, ASAP7 build"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(SYN_F) $(MACRO_MODEL) $(WAIVERS)
	@echo "lint: verilator -Wall, simulation build at 5 channels"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(RTL_F) $(WAIVERS) $(LINT_ODD)
	@echo "lint: verilator -Wall, ASAP7 build at 5 channels"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(SYN_F) $(MACRO_MODEL) $(WAIVERS) $(LINT_ODD)
	@echo "lint: slang, simulation build"
	slang --top mh_lec -f $(RTL_F) -Wextra -Werror
	@echo "lint: slang, ASAP7 build"
	slang --top mh_lec -f $(SYN_F) $(MACRO_MODEL) -Wextra -Werror
	@echo "lint: slang, simulation build at 5 channels"
	slang --top mh_lec -f $(RTL_F) -Wextra -Werror $(LINT_ODD)
	@echo "lint: slang, ASAP7 build at 5 channels"
	slang --top mh_lec -f $(SYN_F) $(MACRO_MODEL) -Wextra -Werror $(LINT_ODD)
	@echo "lint: passed"

# Elaborate with Yosys and check latches, loops and drivers
elab: $(RTL_SRC)
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log dv/lint/elab.ys
	@echo "elab: passed"

# Build one testbench binary per parameter set
# Write it under a temporary name, because two builds of the test step may make it at once
$(BUILD)/rtl.f: $(RTL_F)
	@mkdir -p $(BUILD)
	@sed 's|rtl/|$(RTL_DIR)/|' $(RTL_F) > $@.$$$$ && mv $@.$$$$ $@

$(BUILD)/sim_%/sim: $(BUILD)/rtl.f $(RTL_SRC) $(TB_SRC) $(CHECKERS) $(COV_VLT)
	@echo "build: testbench $*$(if $(COV_FLAGS), with coverage)"
	@mkdir -p $(BUILD)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module mh_lec_tb -f $(BUILD)/rtl.f $(TB_SRC) $(CHECKERS) \
		$(CONFIG_$*) --Mdir $(BUILD)/sim_$* -o sim > $(BUILD)/sim_$*.build.log 2>&1 \
		|| { tail -30 $(BUILD)/sim_$*.build.log; exit 1; }

$(BUILD)/unit_%/sim: $(UNIT_RTL) dv/unit/mh_filt_mem_tb.sv $(UNIT_CHECKERS) $(COV_VLT)
	@echo "build: unit testbench $*"
	@mkdir -p $(BUILD)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module mh_filt_mem_tb -I$(RTL_DIR) dv/unit/mh_filt_mem_tb.sv \
		$(UNIT_RTL) $(UNIT_CHECKERS) $(CONFIG_$*) --Mdir $(BUILD)/unit_$* -o sim \
		> $(BUILD)/unit_$*.build.log 2>&1 || { tail -30 $(BUILD)/unit_$*.build.log; exit 1; }

$(BUILD)/unitrefit/sim: $(wildcard $(RTL_DIR)/mh_nlp_refit*.v) dv/unit/mh_nlp_refit_tb.sv \
		dv/checkers/mh_nlp_refit_sva.sv $(COV_VLT)
	@echo "build: refit unit testbench"
	@mkdir -p $(BUILD)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module mh_nlp_refit_tb -I$(RTL_DIR) dv/unit/mh_nlp_refit_tb.sv \
		$(wildcard $(RTL_DIR)/mh_nlp_refit*.v) dv/checkers/mh_nlp_refit_sva.sv --Mdir $(BUILD)/unitrefit -o sim \
		> $(BUILD)/unitrefit.build.log 2>&1 || { tail -30 $(BUILD)/unitrefit.build.log; exit 1; }

$(BUILD)/nlpunit_%/sim: $(NLP_RTL) $(NLP_TB) $(NLP_CHECKERS) $(COV_VLT)
	@echo "build: NLP unit testbench $*"
	@mkdir -p $(BUILD)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module mh_nlp_tb -I$(RTL_DIR) $(NLP_TB) \
		$(NLP_RTL) $(NLP_CHECKERS) $(CONFIG_$*) --Mdir $(BUILD)/nlpunit_$* -o sim \
		> $(BUILD)/nlpunit_$*.build.log 2>&1 || { tail -30 $(BUILD)/nlpunit_$*.build.log; exit 1; }

$(BUILD)/model_selftest/sim: dv/tb/mh_ref_det_pkg.sv dv/tb/mh_ref_nlp_pkg.sv dv/tb/mh_ref_pkg.sv dv/tb/mh_plant_pkg.sv \
		dv/tb/mh_ref_selftest.sv rtl/mh_defs.vh
	@echo "build: reference model self-test"
	@mkdir -p $(BUILD)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module mh_ref_selftest -Irtl dv/tb/mh_ref_det_pkg.sv dv/tb/mh_ref_nlp_pkg.sv dv/tb/mh_ref_pkg.sv \
		dv/tb/mh_plant_pkg.sv dv/tb/mh_ref_selftest.sv --Mdir $(BUILD)/model_selftest -o sim \
		> $(BUILD)/model_selftest.build.log 2>&1 || { tail -30 $(BUILD)/model_selftest.build.log; exit 1; }

# Map each test to its binary and coverage file
binary = $(if $(filter model,$(2)),$(BUILD)/model_selftest/sim,$(if $(filter unitrefit,$(2)),$(BUILD)/unitrefit/sim,$(if $(filter unit unitsmall,$(2)),$(BUILD)/unit_$(2)/sim,$(if $(filter nlp nlpwide,$(2)),$(BUILD)/nlpunit_$(2)/sim,$(BUILD)/sim_$(2)/sim))))
test_name = $(word 1,$(subst @, ,$(1)))
test_config = $(word 1,$(subst :, ,$(word 2,$(subst @, ,$(1)))))
test_seed = $(or $(word 2,$(subst :, ,$(1))),1)
test_binary = $(call binary,$(call test_name,$(1)),$(call test_config,$(1)))

# Tests that run on the plain binary under COVERAGE=1 too, and so add no coverage data
# Even the cover points alone double the CPU of slot_2000, and it would set the length
# of the whole CI run on two cores.
COV_PLAIN := slot_2000@ship

# Long tests that run with their cover points alone under COVERAGE=1
# Every line and branch point that they reach is reached by the other runs too, as the
# test plan shows. dtd_epc and nlp_reversal keep their line data, and dtd_epc reaches a
# branch that the other runs with line data miss. erle_low repeats erle at a lower level
# and joined without that check, and so did the five comfort-noise runs of
# scenes, which repeat the processor lines of cng_after_speech.
COV_USER := erle@erle erle_low@erle:3 pulse_far_end@erle cng_level@erle dtd_fresh_delay@erle \
	nlp_gating@mid cng_tone_background@mid clear_while_frozen@mid dtd_fine@mid \
	tone_detect@mid tone_reject@mid tone_release@mid tone_threshold@mid \
	cng_turn_after_speech@small cng_soft_seed@small cng_syllables@small cng_long_speech@small \
	cng_background_rise@small

# Binary of a test under COVERAGE=1, given the plain and the line-coverage build folders
cov_folder = $(if $(filter $(1),$(COV_PLAIN)),$(2),$(if $(filter $(1),$(COV_USER)),$(COV_USER_BUILD),$(3)))
cov_binary = $(patsubst $(BUILD)/%,$(call cov_folder,$(1),$(2),$(3))/%,$(call test_binary,$(1)))
PLAIN_BUILD ?= $(BUILD)
is_plain = $(and $(COV_FLAGS),$(filter $(1),$(COV_PLAIN)))
log_binary = $(if $(COV_FLAGS),$(call cov_binary,$(1),$(PLAIN_BUILD),$(BUILD)),$(call test_binary,$(1)))
coverage_args = $(if $(COV_FLAGS),$(if $(call is_plain,$(1)),,+verilator+coverage+file+$(BUILD)/dat/$(subst :,_,$(1)).dat))

TEST_LOGS := $(foreach t,$(TESTS),$(BUILD)/logs/$(subst :,_,$(t)).log)
RUN_LOGS := $(patsubst $(BUILD)/%,$(RUN_BUILD)/%,$(TEST_LOGS))
COV_TESTS := $(filter-out $(COV_PLAIN),$(TESTS))
COV_DATA := $(foreach t,$(COV_TESTS),$(COV_BUILD)/dat/$(subst :,_,$(t)).dat)
COV_BINARIES := $(sort $(foreach t,$(filter-out $(COV_PLAIN) $(COV_USER),$(TESTS)),$(call cov_binary,$(t),$(BUILD),$(COV_BUILD))))
USER_BINARIES := $(sort $(foreach t,$(filter $(COV_USER),$(TESTS)),$(call cov_binary,$(t),$(BUILD),$(COV_BUILD))))
PLAIN_BINARIES := $(sort $(foreach t,$(filter $(COV_PLAIN),$(TESTS)),$(call test_binary,$(t))))
PLAIN_MAKE = $(MAKE) --no-print-directory -k -j $(or $(1),$(JOBS)) BUILD=$(BUILD)
USER_MAKE = $(MAKE) --no-print-directory -k -j $(or $(1),$(JOBS)) BUILD=$(COV_USER_BUILD) COV_FLAGS="$(COV_USER_FLAGS)"
RUN_MAKE = $(MAKE) --no-print-directory -k -j $(or $(2),$(JOBS)) BUILD=$(1) PLAIN_BUILD=$(BUILD) \
	COV_USER_BUILD=$(COV_USER_BUILD) $(if $(COVERAGE),COV_FLAGS="$(COV_RUN_FLAGS)" SIM_OPT=$(COV_OPT))

# The head of the test list and the rest, each with the binaries that its runs need
run_binary = $(if $(COVERAGE),$(call cov_binary,$(1),$(BUILD),$(COV_BUILD)),$(call test_binary,$(1)))
run_make = $(if $(filter $(1),$(PLAIN_BINARIES)),$(call PLAIN_MAKE,$(2)),$(if $(filter $(1),$(USER_BINARIES)),$(call USER_MAKE,$(2)),$(call RUN_MAKE,$(RUN_BUILD),$(2))))
HEAD := $(firstword $(TESTS))
HEAD_BINARY := $(call run_binary,$(HEAD))
HEAD_LOG := $(firstword $(RUN_LOGS))
REST := $(wordlist 2,$(words $(TESTS)),$(TESTS))
REST_LOGS := $(wordlist 2,$(words $(RUN_LOGS)),$(RUN_LOGS))
REST_BINARIES := $(filter-out $(HEAD_BINARY),$(sort $(foreach t,$(REST),$(call run_binary,$(t)))))
REST_PLAIN := $(filter $(PLAIN_BINARIES),$(REST_BINARIES))
REST_USER := $(filter $(USER_BINARIES),$(REST_BINARIES))
REST_LINE := $(filter-out $(REST_PLAIN) $(REST_USER),$(REST_BINARIES))

define test_rule
$(BUILD)/logs/$(subst :,_,$(1)).log: $(call log_binary,$(1))
	@mkdir -p $(BUILD)/logs $(BUILD)/dump
	@scripts/run_test.sh $$@ $$< +TEST=$(call test_name,$(1)) +SEED=$(call test_seed,$(1)) \
		+seed=$(call test_seed,$(1)) +verilator+seed+$(call test_seed,$(1)) $(RUN_FLAGS) \
		+DUMPDIR=$(BUILD)/dump $(call coverage_args,$(1))
endef
$(foreach t,$(TESTS),$(eval $(call test_rule,$(t))))

# Run every test, the float reference on the ERLE dumps, and summarize
# The head of the list is the longest run, so it starts as soon as its own binary is built,
# in one job beside the JOBS of the rest. The other binaries are all built before their
# first run, so that their runs start in list order. The rest waits for the head's binary,
# because the two may share it.
test:
	@rm -rf $(RUN_BUILD)/logs $(RUN_BUILD)/dump $(RUN_BUILD)/dat
	@mkdir -p $(RUN_BUILD)/dat $(RUN_BUILD)/logs
	@{ $(call run_make,$(HEAD_BINARY),1) $(HEAD_BINARY) || true; touch $(RUN_BUILD)/logs/.head_built; \
		$(call RUN_MAKE,$(RUN_BUILD),1) $(HEAD_LOG) || true; } & \
	$(if $(REST_PLAIN),$(PLAIN_MAKE) $(REST_PLAIN) || true;) \
	$(if $(REST_USER),$(USER_MAKE) $(REST_USER) || true;) \
	$(if $(REST_LINE),$(call RUN_MAKE,$(RUN_BUILD)) $(REST_LINE) || true;) \
	while [ ! -e $(RUN_BUILD)/logs/.head_built ]; do sleep 5; done; \
	$(if $(REST_LOGS),$(call RUN_MAKE,$(RUN_BUILD)) $(REST_LOGS) || true;) \
	wait
	@$(PYTHON) dv/model/ipnlms_float.py --summary --expect $(ERLE_DUMPS) $(RUN_BUILD)/dump/erle_ch*.txt > $(RUN_BUILD)/logs/ipnlms_float.log 2>&1; \
		echo "EXIT $$?" >> $(RUN_BUILD)/logs/ipnlms_float.log
	@$(PYTHON) dv/model/ipnlms_float.py --summary --expect $(ERLE_LOW_DUMPS) $(RUN_BUILD)/dump/erle_low_ch*.txt > $(RUN_BUILD)/logs/ipnlms_float_low.log 2>&1; \
		echo "EXIT $$?" >> $(RUN_BUILD)/logs/ipnlms_float_low.log
	@$(PYTHON) dv/model/cng_check.py --expect $(REFIT_DUMPS) $(RUN_BUILD)/dump/nlp_refit_*.txt > $(RUN_BUILD)/logs/cng_check.log 2>&1; \
		echo "EXIT $$?" >> $(RUN_BUILD)/logs/cng_check.log
	@KNOWN_FAIL="$(KNOWN_FAIL)" scripts/summarize.sh $(RUN_BUILD)/logs $(TESTS) ipnlms_float ipnlms_float_low cng_check

# Measure line, branch and cover-point coverage over the test list
# The runs of `make test COVERAGE=1` are reused while their binaries are current,
# so CI simulates every test once. The tests of COV_PLAIN run but add no data, and
# those of COV_USER add their cover points only.
coverage: COVERAGE := 1
coverage:
	@mkdir -p $(COV_BUILD)/dat
	@$(if $(PLAIN_BINARIES),$(PLAIN_MAKE) $(PLAIN_BINARIES) || true)
	@$(if $(USER_BINARIES),$(USER_MAKE) $(USER_BINARIES) || true)
	@$(call RUN_MAKE,$(COV_BUILD)) $(COV_BINARIES) || true
	@$(call RUN_MAKE,$(COV_BUILD)) $(patsubst $(BUILD)/%,$(COV_BUILD)/%,$(TEST_LOGS)) || true
	@rm -rf $(COV_BUILD)/annotate
	@KNOWN_FAIL="$(KNOWN_FAIL)" scripts/summarize.sh $(COV_BUILD)/logs $(TESTS); tests=$$?; \
		$(PYTHON) scripts/coverage_report.py --target $(COV_TARGET) --merged $(COV_BUILD)/merged.dat \
		--annotate $(COV_BUILD)/annotate --cover-points dv/checkers/mh_cover_sva.sv --known-unhit "$(KNOWN_UNHIT)" $(COV_DATA); report=$$?; \
		if [ $$tests -ne 0 ]; then echo "coverage: FAILED, a test failed"; fi; \
		[ $$tests -eq 0 ] && [ $$report -eq 0 ]

# Prove the three invariants at two channels with SymbiYosys
formal:
	@mkdir -p $(BUILD)/formal
	TMPDIR=/tmp sby -f --sequential --prefix $(BUILD)/formal/invariants dv/formal/invariants.sby

# Run the mutant table against its tests
mutants:
	BUILD=$(BUILD) JOBS=$(JOBS) scripts/run_mutants.sh

# Synthesize and time the full-size design on ASAP7 (outside CI)
SYN_BUILD := $(abspath $(BUILD))/syn
synth:
	@mkdir -p $(SYN_BUILD)
	cd $(SYN_BUILD) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(JOBS) synth
	cd $(SYN_BUILD) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
		RUN_LOG_NAME_STEM=1_3_timing run
	$(PYTHON) syn/report.py $(SYN_BUILD)

# Lay out the block or one unit on ASAP7 (outside CI)
# A unit runs alone with UNIT and its size (make pnr UNIT=mh_frame
# NUM_CHANNELS=16). Without UNIT every run of PNR_RUNS goes in turn.
UNIT ?=
NUM_CHANNELS ?=
MAX_TAPS ?=
SLOT_FIRST ?=
SLOT_PITCH ?=
PNR_CORES ?= 4
PNR_RUNS := mh_filt mh_mem mh_norm mh_frame:NUM_CHANNELS=16 mh_dtd mh_tone mh_nlp mh_regs:NUM_CHANNELS=16
PNR_SIZE = $(strip $(foreach name,NUM_CHANNELS MAX_TAPS SLOT_FIRST SLOT_PITCH,$(if $($(name)),$(name)=$($(name)))))
space := $(eval) $(eval)
comma := ,
pnr_folder = $(abspath $(BUILD))/pnr/$(1)$(subst $(space),,$(patsubst NUM_CHANNELS=%,_c%,$(patsubst \
	MAX_TAPS=%,_t%,$(patsubst SLOT_FIRST=%,_f%,$(patsubst SLOT_PITCH=%,_p%,$(2))))))
run_unit = $(word 1,$(subst :, ,$(1)))
run_size = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
PNR_FOLDER = $(call pnr_folder,$(UNIT),$(PNR_SIZE))
FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) $(PNR_SIZE)

pnr:
ifeq ($(UNIT),)
	@failed=""; \
	$(foreach run,$(PNR_RUNS),$(MAKE) --no-print-directory pnr UNIT=$(call run_unit,$(run)) \
		$(call run_size,$(run)) || failed="$$failed $(run)";) \
	$(PYTHON) syn/pnr_report.py $(foreach run,$(PNR_RUNS),$(call pnr_folder,$(call run_unit,$(run)),$(call run_size,$(run)))); \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi
else
	@echo "pnr: $(UNIT) $(PNR_SIZE) in $(PNR_FOLDER)"
	@mkdir -p $(PNR_FOLDER)
	cd $(PNR_FOLDER) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile $(FLOW_ARGS) NUM_CORES=$(PNR_CORES) finish
	cd $(PNR_FOLDER) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile $(FLOW_ARGS) \
		RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=6_signoff run
	$(PYTHON) syn/pnr_report.py $(PNR_FOLDER)
endif

# Run the synthesized netlist at a small size (outside CI)
# The testbench binds no checkers here, because they look into RTL modules
# that synthesis renames or dissolves.
GATE_CONFIG ?= small
GATE_TEST ?= basic
GATE_BUILD := $(abspath $(BUILD))/gate
GATE_SIZE = $(subst -G,,$(CONFIG_$(GATE_CONFIG)))
GATE_NETLIST = $(GATE_BUILD)/syn/results/asap7/mh_lec/base/1_2_yosys.v
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
	$(CELL_DIR)/empty.v dv/gate/DFFHQx4_ASAP7_75t_R.v
GATE_RESET_TB := dv/gate/mh_gate_reset_tb.v

# Compile the netlist model without optimization, because GCC had not finished
# the straight-line netlist code at -O2 after half an hour.
GATE_FLAGS := -Wno-PINNOTFOUND -Wno-SPECIFYIGN -MAKEFLAGS OPT_FAST=-O0

gate:
	@echo "gate: synthesizing mh_lec at $(GATE_SIZE)"
	@mkdir -p $(GATE_BUILD)/syn
	cd $(GATE_BUILD)/syn && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=mh_lec $(GATE_SIZE) NUM_CORES=$(JOBS) synth \
		> $(GATE_BUILD)/synth.log 2>&1 || { tail -30 $(GATE_BUILD)/synth.log; exit 1; }
	@echo "gate: building the testbench on the netlist"
	@$(VERILATOR) $(SIM_FLAGS) $(GATE_FLAGS) --top-module mh_lec_tb -Irtl \
		$(GATE_NETLIST) $(CELL_MODELS) $(MACRO_MODEL) $(TB_SRC) $(CONFIG_$(GATE_CONFIG)) \
		--Mdir $(GATE_BUILD)/sim -o sim \
		> $(GATE_BUILD)/sim.build.log 2>&1 || { tail -30 $(GATE_BUILD)/sim.build.log; exit 1; }
	@scripts/run_test.sh $(GATE_BUILD)/$(GATE_TEST)@$(GATE_CONFIG).log $(GATE_BUILD)/sim/sim \
		+TEST=$(GATE_TEST) +SEED=1 +seed=1 +verilator+seed+1 $(RUN_FLAGS) +DUMPDIR=$(GATE_BUILD)
	@echo "gate: running the reset testbench in Icarus from unknown state"
	iverilog -g2005 -o $(GATE_BUILD)/reset.vvp -s mh_gate_reset_tb \
		$(patsubst %,-Pmh_gate_reset_tb.%,$(filter NUM_CHANNELS=% MAX_TAPS=%,$(GATE_SIZE))) \
		$(GATE_RESET_TB) $(GATE_NETLIST) $(CELL_MODELS) $(MACRO_MODEL)
	vvp -n $(GATE_BUILD)/reset.vvp > $(GATE_BUILD)/reset.log 2>&1; tail -4 $(GATE_BUILD)/reset.log
	@grep -q "RESULT PASSED" $(GATE_BUILD)/$(GATE_TEST)@$(GATE_CONFIG).log && \
		grep -q "^TEST gate_reset PASSED" $(GATE_BUILD)/reset.log && echo "gate: passed" || \
		{ echo "gate: FAILED"; exit 1; }

clean:
	rm -rf $(BUILD)
