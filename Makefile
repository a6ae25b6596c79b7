# Mahina-LEC build, lint and test

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
PYTHON ?= python3

RTL_F := rtl/mh_lec.f
RTL_SRC := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F))
WAIVERS := dv/lint/waivers.vlt

.PHONY: all lint elab test clean

all: lint elab test

# Lint with Verilator and slang
lint: $(RTL_SRC) $(WAIVERS)
	@echo "lint: verilator -Wall"
	$(VERILATOR) --lint-only -Wall --top-module mh_lec -f $(RTL_F) $(WAIVERS)
	@echo "lint: slang"
	slang --top mh_lec -f $(RTL_F) -Weverything -Wno-unused-but-set-net
	@echo "lint: passed"

# Elaborate with Yosys and check latches, loops and drivers
elab: $(RTL_SRC)
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log dv/lint/elab.ys
	@echo "elab: passed"

clean:
	rm -rf $(BUILD)
