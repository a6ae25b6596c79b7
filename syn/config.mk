# Mahina-LEC OpenROAD flow configuration for ASAP7

# Locate the repository from this file, so the flow runs from any build folder
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)..)

# Choose the top and its size
# UNIT names mh_lec or one of its units. A size variable left empty keeps the
# RTL default, and a unit only takes the parameters it declares.
UNIT ?= mh_lec
NUM_CHANNELS ?=
MAX_TAPS ?=
SLOT_FIRST ?=
SLOT_PITCH ?=

UNIT_PARAMS_mh_lec := NUM_CHANNELS MAX_TAPS SLOT_FIRST SLOT_PITCH
UNIT_PARAMS_mh_frame := NUM_CHANNELS MAX_TAPS SLOT_FIRST SLOT_PITCH
UNIT_PARAMS_mh_mem := NUM_CHANNELS MAX_TAPS
UNIT_PARAMS_mh_filt := MAX_TAPS
UNIT_PARAMS_mh_norm := NUM_CHANNELS MAX_TAPS
UNIT_PARAMS_mh_dtd := NUM_CHANNELS
UNIT_PARAMS_mh_tone := NUM_CHANNELS
UNIT_PARAMS_mh_nlp := NUM_CHANNELS MAX_TAPS
UNIT_PARAMS_mh_regs := NUM_CHANNELS MAX_TAPS

ifeq ($(origin UNIT_PARAMS_$(UNIT)),undefined)
$(error UNIT=$(UNIT) is not mh_lec or one of its units)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_TOP_PARAMS = $(foreach name,$(UNIT_PARAMS_$(UNIT)),$(if $($(name)),$(name) $($(name))))

# Take the sources from the RTL file list and swap in the macro body of the RAM wrapper
RTL_LIST := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(REPO_DIR)/rtl/mh_lec.f)
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out rtl/mh_ram_sp.v,$(RTL_LIST)) rtl/asap7/mh_ram_sp.v)
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl
export SDC_FILE = $(SYN_DIR)constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Keep the unit boundaries of the whole block for the per-unit reports, and
# flatten a unit of its own so that ABC and repair work across its submodules.
ifeq ($(UNIT),mh_lec)
export SYNTH_HIERARCHICAL = 1
else
export SYNTH_HIERARCHICAL = 0
endif

# Keep every module, because the flow would otherwise dissolve units whose own
# logic is small (mh_frame and mh_filt) and lose their cell counts.
export SYNTH_MINIMUM_KEEP_SIZE = 0

# Leave out the platform's full-adder map. It places HAxp5 cells, which the
# platform otherwise keeps on its dont-use list.
export ADDER_MAP_FILE =

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef $(PLATFORM_DIR)/lef/fakeram_256x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold with a margin
# The routed parasitics lowered hold slack at BC by a few picoseconds against
# the estimates that the clock-tree and global-route repairs time with, and
# left mh_dtd at -5.1 ps on macro address pins, so the repairs aim 15 ps high.
export HOLD_SLACK_MARGIN = 15

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Pack the macros of mh_mem at the shipped size
# At 40 percent the macro placer spread the 32 macros over a core 522 um wide,
# and the clock reached some flops 650 ps after the macros at the slow corner.
# Two facing rows at 65 percent keep every macro clock pin on one channel and
# cut that skew. Other sizes keep the defaults, because the core shape is
# chosen for 32 macros.
ifeq ($(UNIT)$(NUM_CHANNELS)$(MAX_TAPS),mh_mem)
export CORE_UTILIZATION = 65
export CORE_ASPECT_RATIO = 0.8
export MACRO_PLACEMENT_TCL = $(SYN_DIR)mh_mem_macros.tcl

# Repair mh_mem with wide margins
# Against the global-route estimate, its routed clock reached the macros about
# 40 ps later than their driving flops and the port budgets' reference flop,
# so repairs that aimed 15 ps high left -52 ps of setup at WC and of hold at
# both corners once routed. A 100 ps setup margin still left -4.3 ps at WC on
# the job_channel input path, which lost 100 ps from global to detailed route.
export SETUP_SLACK_MARGIN = 150
export HOLD_SLACK_MARGIN = 80
endif
