# =============================================================================
# config.mk : OpenROAD flow setup for gy_toe on ASAP7
# =============================================================================

GY_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GY_SMALL ?= 0

# ---- Design -----------------------------------------------------------------
export PLATFORM    = asap7
export DESIGN_NAME = gy_toe

ifeq ($(GY_SMALL),1)
export DESIGN_NICKNAME = gy_toe_small
GY_FLIST              ?= $(GY_ROOT)/rtl/gy_toe_small.f
else
export DESIGN_NICKNAME = gy_toe_large
GY_FLIST              ?= $(GY_ROOT)/rtl/gy_toe_large.f
endif

# The slang frontend needs the macro models to resolve the instances, and
# turns every cell of ADDITIONAL_LIBS into a black box.
GY_SOURCES = $(filter-out -% +%,$(shell sed -e 's|//.*||' $(1)))

export VERILOG_FILES        = $(foreach file,$(call GY_SOURCES,$(GY_FLIST)) \
                                $(call GY_SOURCES,$(GY_ROOT)/rtl/macro/gy_macro.f), \
                                $(abspath $(if $(filter /%,$(file)),$(file),$(GY_ROOT)/$(file))))
export VERILOG_INCLUDE_DIRS = $(GY_ROOT)/rtl
export VERILOG_TOP_PARAMS   = SMALL $(GY_SMALL)
export SDC_FILE             = $(GY_ROOT)/syn/constraints.sdc

# ---- Synthesis --------------------------------------------------------------
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE       :=

# ---- Macros -----------------------------------------------------------------
GY_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 \
            fakeram7_2048x39 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 \
            fakeram7_64x28 fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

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
