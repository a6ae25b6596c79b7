# Mahina-LEC build, lint and test

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

RTL_F := rtl/mh_lec.f
SYN_F := rtl/mh_lec_asap7.f
MACRO_MODEL := dv/gate/fakeram7_2048x39.v
RTL_SRC := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F))
WAIVERS := dv/lint/waivers.vlt

.PHONY: all lint elab test clean

all: lint elab test

# Lint the simulation and ASAP7 builds with Verilator and slang
lint: $(RTL_SRC) $(WAIVERS)
	@echo "lint: verilator -Wall, simulation build"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(RTL_F) $(WAIVERS)
	@echo "lint: verilator -Wall, ASAP7 build"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(SYN_F) $(MACRO_MODEL) $(WAIVERS)
	@echo "lint: slang, simulation build"
	slang --top mh_lec -f $(RTL_F) -Wextra -Werror
	@echo "lint: slang, ASAP7 build"
	slang --top mh_lec -f $(SYN_F) $(MACRO_MODEL) -Wextra -Werror
	@echo "lint: passed"

# Elaborate with Yosys and check latches, loops and drivers
elab: $(RTL_SRC)
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log dv/lint/elab.ys
	@echo "elab: passed"

clean:
	rm -rf $(BUILD)
