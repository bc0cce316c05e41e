# =============================================================================
# config.mk : OpenROAD flow setup for gy_toe on ASAP7
# =============================================================================

GY_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GY_SMALL ?= 0

# ---- Design -----------------------------------------------------------------
# GY_TOP names a unit to synthesize alone, with its parameters in GY_PARAMS
# (for example GY_TOP=gy_txspec GY_PARAMS="SESSIONS 64").
GY_TOP    ?= gy_toe
GY_PARAMS ?= SMALL $(GY_SMALL)

export PLATFORM    = asap7
export DESIGN_NAME = $(GY_TOP)

ifeq ($(GY_SMALL),1)
export DESIGN_NICKNAME = $(GY_TOP)_small
GY_FLIST              ?= $(GY_ROOT)/rtl/gy_toe_small.f
else
export DESIGN_NICKNAME = $(GY_TOP)_large
GY_FLIST              ?= $(GY_ROOT)/rtl/gy_toe_large.f
endif

# File lists name one file or one nested list (-f) per line, relative to the
# repository root. Checkers are bound for simulation only, so the checker list
# is left out. Macros resolve to the black boxes read from ADDITIONAL_LIBS, so
# their simulation models are not read either.
GY_LIST_ITEMS = $(shell sed -e 's|//.*||' -e 's|^[[:space:]]*-f[[:space:]]*|-f:|' $(1))
GY_EXPAND     = $(foreach item,$(call GY_LIST_ITEMS,$(1)), \
                  $(if $(filter -f:%,$(item)), \
                    $(call GY_EXPAND,$(GY_ROOT)/$(patsubst -f:%,%,$(item))), \
                    $(GY_ROOT)/$(item)))
GY_CHK_FILES  = $(call GY_EXPAND,$(GY_ROOT)/rtl/gy_chk.f)

export VERILOG_FILES        = $(filter-out $(GY_CHK_FILES),$(call GY_EXPAND,$(GY_FLIST)))
export VERILOG_INCLUDE_DIRS = $(GY_ROOT)/rtl
export VERILOG_TOP_PARAMS   = $(GY_PARAMS)
export SDC_FILE             = $(GY_ROOT)/syn/constraints.sdc

# ---- Synthesis --------------------------------------------------------------
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE       :=

# Every module is kept so that timing reports name the unit of each path.
export SYNTH_HIERARCHICAL    = 1

# ---- Macros -----------------------------------------------------------------
# The macros that gy_ram_1p and gy_ram_1r1w pick in either build. A size
# change that picks another kind fails in synthesis until it is added here.
GY_MACROS = fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(GY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(GY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ---- Corners ----------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Floorplan and placement ------------------------------------------------
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# gy_csr has 2,830 ports, 5.8 per um of die edge at 40%. Global routing at
# 40% overflowed in 267 routing cells, all within 20 um of the left edge,
# beside its densest pins. 30% gives 15% more edge and a third more tracks.
ifeq ($(GY_TOP),gy_csr)
export CORE_UTILIZATION = 30
endif

# Hold is repaired to 20 ps, in ps at both corners, because timing after
# extraction differs from the global-route estimate at which it is repaired.
export HOLD_SLACK_MARGIN = 20

# gy_txspec routed with -3.7 ps of hold at BC against the 20 ps margin
ifeq ($(GY_TOP),gy_txspec)
export HOLD_SLACK_MARGIN = 40
endif

# ---- Final report -----------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(GY_ROOT)/syn/signoff.tcl
