export PLATFORM        = asap7
export DESIGN_NAME    ?= mfh_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

SYN_DIR  := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# SOURCES
# make synth builds the full carrier, make synth-units and make pnr pass
# MAX_PRB=64. A unit laid out alone gets its own parameters in UNIT_PARAMS.
# make synth-ts passes the time-sync core's file list, which has no parameters.
export MAX_PRB     ?= 275
export UNIT_PARAMS ?=
export SYN_FILE_LIST ?= rtl/mfh_top.f

export VERILOG_FILES ?= $(addprefix $(REPO_DIR)/,$(shell sed -e 's://.*::' -e 's:#.*::' $(REPO_DIR)/$(SYN_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export VERILOG_TOP_PARAMS  ?= MAX_PRB_P $(MAX_PRB) $(UNIT_PARAMS)
export SDC_FILE             = $(SYN_DIR)/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/keep_units.tcl
export ADDER_MAP_FILE         =
export TMPDIR                 = /tmp

# MACROS
FAKERAMS = fakeram7_2048x39 fakeram7_256x32

export ADDITIONAL_LEFS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The fakeram libraries have a single corner, so both corners share them.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.55

# The fakeram clock pin sits on the macro's edge, and the platform starts the
# standard-cell rows 2 um from every macro. With a 2 um halo the banks were
# packed 4 um apart with no row between them, so the clock leaf buffers and
# hold buffers were legalized up to 180 um away and the clock reached some
# macros 600 ps after the flops that drive them. A 5 um halo leaves 6 um of
# rows in every channel between banks.
export MACRO_PLACE_HALO  = 5 5

# Hold is repaired to a 20 ps margin at clock tree synthesis and global route,
# because the routed parasitics move a repaired path by several ps. With the
# 30 ps minimum input delay, an input that drives an SRAM macro's data pin
# through one buffer passed the repair at global route and ended routing at
# -7.8 ps at BC in the section table, where a 5 ps margin had been asked for.
export HOLD_SLACK_MARGIN = 20

# The synchronized reset is timed from clock tree synthesis on, after
# placement has buffered it.
export PRE_CTS_TCL = $(SYN_DIR)/reset_timing.tcl
