# =============================================================================
# config.mk
# OpenROAD flow settings for every unit on ASAP7
# =============================================================================

# =============================================================================
# Design
# =============================================================================

THB_UNIT ?= thb_top
THB_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# File lists of the unit, as shipped in rtl/builds.txt unless given
comma := ,
THB_LISTS ?= $(subst $(comma), ,$(word 1,$(shell grep -E ' $(THB_UNIT)$$' $(THB_ROOT)/rtl/builds.txt)))

export PLATFORM        = asap7
export DESIGN_NAME     = $(THB_UNIT)
export DESIGN_NICKNAME = $(THB_UNIT)

export VERILOG_FILES = $(addprefix $(THB_ROOT)/,$(shell cd $(THB_ROOT) && \
  awk '/^-f /{while ((getline line < $$2) > 0) if (line !~ /^[-+]/) print line; next} !/^[-+]/' \
  $(THB_LISTS) | awk '!seen[$$0]++'))
export VERILOG_INCLUDE_DIRS = $(THB_ROOT)/rtl
export VERILOG_DEFINES      = -D THB_SYNTH_MACROS
export SDC_FILE             = $(THB_ROOT)/syn/thb.sdc

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export TMPDIR             = /tmp
export NUM_CORES         ?= 3

# Register arrays (the tracker and wait-entry fields, for example)
# are kept as flops instead of being inferred as memories. Yosys spends tens of
# minutes on the many write ports of the tracker arrays otherwise, and the RAM
# wrappers already map every array over 4,096 bits to macros.
export SYNTH_SLANG_ARGS = --no-implicit-memories

# The crossbar is synthesized with its hierarchy kept, so ABC maps each
# request end and response channel once. Flat, its speed script ran past an
# hour and its area script ran out of memory. The L1 and the full block keep
# their hierarchy for the same reason.
ifneq ($(filter $(THB_UNIT),thb_xbar thb_l1 thb_top),)
ifeq ($(THB_BLACKBOXES),)
export SYNTH_HIERARCHICAL = 1
endif
endif

# The slice's codec units take the parameters the slice gives them, so
# their figures and timing models stand for the instances in the slice
THB_PARAMS_thb_zcomp   = TAG_WIDTH 1
THB_PARAMS_thb_zdecomp = TAG_WIDTH 7 WHOLE_VERDICT 1
# Layout runs (THB_PNR = 1) add the reduced sizes of syn/pnr_sizes.mk
THB_PNR ?= 0
ifeq ($(THB_PNR),1)
include $(THB_ROOT)/syn/pnr_sizes.mk
endif

THB_TOP_PARAMS = $(strip $(THB_PARAMS_$(THB_UNIT)) $(THB_PNR_PARAMS_$(THB_UNIT)))
ifneq ($(THB_TOP_PARAMS),)
export VERILOG_TOP_PARAMS = $(THB_TOP_PARAMS)
endif

# Runs of the tag pipeline and the memory interface core with ABC's speed
# script were stopped after 40 and 36 minutes in ABC on the shared host.
# Both are mapped with the area script, and so is the compressor, whose
# earlier figures were made with it.
ifneq ($(filter $(THB_UNIT),thb_l2_tag thb_mif_core thb_zcomp),)
export ABC_AREA = 1
endif

# Units synthesized on their own are black boxes here (syn/top.sh)
ifneq ($(THB_BLACKBOXES),)
export SYNTH_BLACKBOXES = $(THB_BLACKBOXES)
endif

# =============================================================================
# Corners
# =============================================================================

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# RAM macros
# =============================================================================

THB_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(THB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(THB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# =============================================================================
# Floorplan
# =============================================================================

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2

# The flow's own floorplan metrics take longer than the floorplan itself on
# the larger units, and syn/report.sh times the result instead.
export SKIP_REPORT_METRICS = 1

# =============================================================================
# Per-unit floorplan
# =============================================================================

# Unit lines, each in a block of its own:
#   ifeq ($(THB_UNIT),thb_l2_out)
#   export CORE_UTILIZATION = 30
#   endif

# Admission has 1,757 pins on 4,474 cells. At 40% its die perimeter holds
# 1,532 pin positions on M4 and M5, so the die is sized by the pins.
ifeq ($(THB_UNIT),thb_l2_adm)
export CORE_UTILIZATION = 20
endif

# The reduced trackers have 3,822 pins on about 25,000 cells, one die side
# of pins more than fit at 40%
ifeq ($(THB_UNIT),thb_l2_trk)
export CORE_UTILIZATION = 30
endif
