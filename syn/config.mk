# ============================================================================
# config.mk : OpenROAD flow settings for every Malambo-RX top
# ============================================================================

MRX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design and build
# ----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME    ?= mrx_top
export BUILD          ?= large

# SIZE picks the parameter set: full (the build's own) or reduced (the small
# build's NUM_ANT, NUM_LAYER and FFT_LOG2_MAX), which lays out a unit too big
# for one run at the build's clock. A reduced run works in its own directory.
export SIZE           ?= full
ifeq ($(SIZE),full)
  export DESIGN_NICKNAME = $(DESIGN_NAME)_$(BUILD)
else ifeq ($(SIZE),reduced)
  export DESIGN_NICKNAME = $(DESIGN_NAME)_$(BUILD)_reduced
else
  $(error SIZE must be full or reduced, not '$(SIZE)')
endif

ifeq ($(BUILD),large)
  export MRX_CLK_PERIOD = 2034
else ifeq ($(BUILD),small)
  export MRX_CLK_PERIOD = 4069
else
  $(error BUILD must be large or small, not '$(BUILD)')
endif

# First line of design_files.sh holds -GNAME=VALUE flags, the rest are files
MRX_DESIGN_LIST := $(shell $(MRX_ROOT)/scripts/design_files.sh $(DESIGN_NAME) $(BUILD) $(SIZE))
MRX_FLAGS       := $(filter -G%,$(MRX_DESIGN_LIST))

ifeq ($(filter %.v,$(MRX_DESIGN_LIST)),)
  $(error no source files found for $(DESIGN_NAME) ($(BUILD)))
endif

export VERILOG_FILES        = $(filter-out -G%,$(MRX_DESIGN_LIST))
export VERILOG_INCLUDE_DIRS = $(MRX_ROOT)/rtl/common
export VERILOG_DEFINES      = -DMRX_SRAM_MACROS
export VERILOG_TOP_PARAMS   = $(subst =, ,$(patsubst -G%,%,$(MRX_FLAGS)))
export SDC_FILE             = $(MRX_ROOT)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ABC_CLOCK_PERIOD_IN_PS = $(MRX_CLK_PERIOD)

# Modules above the platform's keep size (1,000 NAND2 equivalents) keep their
# hierarchy, so the clean-up passes and ABC work on one module at a time.
# Flattened, the small mrx_top was still in the register clean-up after
# techmap at 36 minutes and 5.9 GB, and ABC had not started.
export SYNTH_HIERARCHICAL    ?= 1

# The timing-driven speed script spends about 20 minutes in ABC on mrx_eq
# alone, so the whole block is mapped with the platform's area script, one
# delay-aware mapping followed by buffering and sizing.
ifeq ($(DESIGN_NAME),mrx_top)
  export ABC_AREA = 1
endif

# Constant tables such as the FFT twiddles are inferred as ROMs and become
# logic, and the RAM wrappers put every writable array over 4,096 bits into
# macros, so the flow's memory limit is raised only to admit the ROMs
export SYNTH_MEMORY_MAX_BITS ?= 32768

# Left empty so adders keep the flow's Kogge-Stone carry map instead of
# chains of the platform's full-adder cells
export ADDER_MAP_FILE :=

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------
MRX_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(MRX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MRX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= 4 4

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# The platform's arguments, plus two. By default the tree builder gives the
# macro clock pins and the clock gates a tree of their own and pads the other
# branch with chains of delay buffers to balance them, as if the macros had
# an internal insertion delay to make up. The fakeram models have none, and on
# mrx_cp the chains (49 buffers) pushed the flops' clock up to 998 ps at WC,
# against the 450 ps of the port clock, and left macro clock pins later than
# the wrapper registers that drive them. -no_insertion_delay puts every sink of a
# clock net in one balanced tree without the chains. Clock nets from the tree
# to the macro clock pins, which sit at the far end of the tall fakeram7
# macros, ran as single wires of up to 170 um with 750 ps of slew;
# -distance_between_buffers 30 keeps a buffer every 30 um of tree wire.
# Hold is still checked at both corners and repaired (sign-off section 1).
export CTS_ARGS ?= -sink_clustering_enable -repair_clock_nets -no_insertion_delay \
  -distance_between_buffers 30

# Port delays follow the unit's own tree from CTS on (sign-off section 2.2).
# syn/post_cts.tcl references them to a flop with the median clock arrival
# and then runs the CTS repair that the flow would otherwise run before it.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(MRX_ROOT)/syn/post_cts.tcl

export TMPDIR = /tmp
