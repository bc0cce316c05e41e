# =============================================================================
# Makefile : lint, elaboration, tests and the OpenROAD flow
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

# ---- Settings ---------------------------------------------------------------
BUILD_DIR    ?= build
TOP          ?= gy_toe
LARGE_F      ?= rtl/gy_toe_large.f
SMALL_F      ?= rtl/gy_toe_small.f
MACRO_F      := rtl/macro/gy_macro.f
WAIVERS      := rtl/lint_waivers.vlt
KNOWN_ISSUES := dv/known_issues.txt
RESULT_DIR   := $(BUILD_DIR)/results

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3

# Extra Verilator options of every test build, empty unless a coverage run
# instruments the simulators (for example COV_FLAGS=--coverage)
COV_FLAGS ?=

# C++ optimisation of the unit testbench models. Their tests run for seconds,
# so -O0, which halves a build, gives the shortest CI, and the mutant copies,
# built with the same options, find the unchanged files in the compiler cache.
UNIT_OPT  := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Verilator compiles through ccache where it is installed. Mutant copies keep
# the CCACHE_DIR of the tree that started them, so they share its cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE   := ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
endif

# Build name, file list and value of the top parameter SMALL
BUILDS      := large small
flist_large := $(LARGE_F)
flist_small := $(SMALL_F)
small_large := 0
small_small := 1

# ---- Tests ------------------------------------------------------------------
# Each fragment adds its CI tests to TEST_TARGETS and the tests that only
# make regress runs to REGRESS_TARGETS. A test recipe runs
# scripts/run_test.sh, which records PASS or FAIL under RESULT_DIR.
TEST_TARGETS    :=
REGRESS_TARGETS :=
RUN_TEST        := scripts/run_test.sh

include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
include dv/mutants/mutants.mk

.PHONY: all lint elab test regress model synth pnr gate clean $(TEST_TARGETS) $(REGRESS_TARGETS)

all: lint elab test

test: $(TEST_TARGETS)
	@scripts/test_summary.sh $(RESULT_DIR) $(KNOWN_ISSUES) $(TEST_TARGETS)

regress: $(TEST_TARGETS) $(REGRESS_TARGETS)
	@scripts/test_summary.sh $(RESULT_DIR) $(KNOWN_ISSUES) $(TEST_TARGETS) $(REGRESS_TARGETS)

# ---- Lint -------------------------------------------------------------------
lint: $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -GSMALL=$(small_$*) \
	  $(WAIVERS) -f $(MACRO_F) -f $(flist_$*)

lint-slang-%:
	$(SLANG) --quiet -Werror --top $(TOP) -G SMALL=$(small_$*) \
	  -f $(MACRO_F) -f $(flist_$*)

# ---- Elaboration ------------------------------------------------------------
# A run passes only when scripts/elab_check.py accepts every line of its
# output and check report and finds no undriven bit in the netlist.
ELAB_DIR := $(BUILD_DIR)/elab

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/$*.*
	@GY_TOP=$(TOP) GY_SMALL=$(small_$*) GY_FLISTS="$(MACRO_F) $(flist_$*)" \
	  GY_CHECK_LOG=$(ELAB_DIR)/$*.check GY_NETLIST=$(ELAB_DIR)/$*.json \
	  $(YOSYS) -q -l $(ELAB_DIR)/$*.log -c syn/elab.tcl > $(ELAB_DIR)/$*.quiet 2>&1 \
	  || echo "yosys exit status $$?" >> $(ELAB_DIR)/$*.quiet
	@$(PYTHON) scripts/elab_check.py $* $(ELAB_DIR)/$*.quiet $(ELAB_DIR)/$*.log \
	  $(ELAB_DIR)/$*.check $(ELAB_DIR)/$*.json

# ---- Formal -----------------------------------------------------------------
# Each dv/formal/*/formal.mk adds its proofs to FORMAL_TARGETS, and those
# too long for CI to FORMAL_REGRESS_TARGETS. A proof runs sby through
# scripts/run_test.sh, so an undecided or timed-out proof fails.
FORMAL_TARGETS         :=
FORMAL_REGRESS_TARGETS :=
include $(sort $(wildcard dv/formal/*/formal.mk))

.PHONY: formal formal-regress $(FORMAL_TARGETS) $(FORMAL_REGRESS_TARGETS)

formal: $(FORMAL_TARGETS)
	@test -n "$(FORMAL_TARGETS)" || { echo "FAIL: no proof is defined"; exit 1; }
	@scripts/test_summary.sh $(RESULT_DIR) $(KNOWN_ISSUES) $(FORMAL_TARGETS)

formal-regress: $(FORMAL_REGRESS_TARGETS)
	@scripts/test_summary.sh $(RESULT_DIR) $(KNOWN_ISSUES) $(FORMAL_REGRESS_TARGETS)

# make regress runs every proof as well
REGRESS_TARGETS += $(FORMAL_TARGETS) $(FORMAL_REGRESS_TARGETS)
regress: $(FORMAL_TARGETS) $(FORMAL_REGRESS_TARGETS)

# ---- Coverage ---------------------------------------------------------------
# COVERAGE=1 builds the top-level simulators with line, branch and user
# coverage and the cover points of dv/cover, so the CI tests run once and also
# write their coverage files. coverage merges the files of every top-level CI
# test per build and checks the figures. A simulator built without coverage
# must be removed before a COVERAGE=1 run.
COV_ON      := --coverage-line --coverage-user -f dv/cover/gy_cover.f
COV_DIR     := $(BUILD_DIR)/coverage
COV_EXCLUDE := dv/cover/gy_cover_exclude.vlt
COV_SMALL   = $(patsubst top_small_%,%,$(filter top_small_%,$(TEST_TARGETS)))
COV_LARGE   = $(patsubst top_large_%,%,$(filter top_large_%,$(TEST_TARGETS)))

ifeq ($(COVERAGE),1)
TOP_COV_FLAGS := $(COV_ON)
endif

cov_files = $(foreach test,$(COV_$(1)),$(RESULT_DIR)/top_$(2)_$(test).cov)

.PHONY: coverage coverage-flags coverage_small coverage_large coverage_points

coverage-flags:
	@test -n "$(TOP_COV_FLAGS)" || { echo "FAIL: coverage needs the instrumented build, make COVERAGE=1"; exit 1; }

coverage_small: coverage-flags $(addprefix top_small_,$(COV_SMALL))
	@$(RUN_TEST) $@ $(RESULT_DIR) 600 scripts/coverage.sh small $(COV_DIR) $(COV_EXCLUDE) \
	  $(call cov_files,SMALL,small)

coverage_large: coverage-flags $(addprefix top_large_,$(COV_LARGE))
	@$(RUN_TEST) $@ $(RESULT_DIR) 600 scripts/coverage.sh large $(COV_DIR) $(COV_EXCLUDE) \
	  $(call cov_files,LARGE,large)

# Cover points are test-plan items, so each must be hit in one build or the
# other, while lines and branches are counted per build.
coverage_points: coverage-flags $(addprefix top_small_,$(COV_SMALL)) $(addprefix top_large_,$(COV_LARGE))
	@$(RUN_TEST) $@ $(RESULT_DIR) 600 scripts/coverage.sh points $(COV_DIR) $(COV_EXCLUDE) \
	  $(call cov_files,SMALL,small) $(call cov_files,LARGE,large)

coverage: coverage_small coverage_large coverage_points
	@scripts/test_summary.sh $(RESULT_DIR) $(KNOWN_ISSUES) coverage_small coverage_large coverage_points

# ---- Models -----------------------------------------------------------------
model:
	bash model/run.sh

# ---- OpenROAD flow ----------------------------------------------------------
# synth synthesizes the large build and synth-small the small one. Each run is
# timed at the slow corner by syn/sta.tcl and summarized by
# scripts/synth_report.sh. SYNTH_TOP and SYNTH_PARAMS synthesize one unit
# alone from the same configuration and constraints, for example
# make synth SYNTH_TOP=gy_txspec SYNTH_PARAMS="SESSIONS 64".
ORFS_DIR     = $(abspath $(BUILD_DIR))/orfs
ORFS_CORES   ?= 2
STA          ?= sta
SYNTH_TOP    ?= gy_toe
SYNTH_PARAMS ?=

orfs_make   = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(ORFS_DIR)/$(1) \
              GY_SMALL=$(small_$(1)) GY_TOP=$(SYNTH_TOP) NUM_CORES=$(ORFS_CORES) \
              $(if $(SYNTH_PARAMS),GY_PARAMS="$(SYNTH_PARAMS)")
orfs_stage  = $(ORFS_DIR)/$(1)/$(2)/asap7/$(SYNTH_TOP)_$(1)/base

.PHONY: synth-large synth-small

synth: synth-large

synth-large synth-small: synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call orfs_make,$*) synth
	GY_LIBS="$$($(call orfs_make,$*) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	GY_TOP=$(SYNTH_TOP) GY_NETLIST=$(call orfs_stage,$*,results)/1_2_yosys.v \
	GY_SDC=$(CURDIR)/syn/constraints.sdc \
	GY_UNITS=$(call orfs_stage,$*,reports)/gy_units.txt \
	GY_SIZES=$(call orfs_stage,$*,reports)/gy_unit_sizes.txt \
	GY_PATHS=$(call orfs_stage,$*,reports)/gy_paths.txt \
	  $(STA) -no_splash -exit syn/sta.tcl > $(call orfs_stage,$*,logs)/gy_sta.log 2>&1
	scripts/synth_report.sh $(call orfs_stage,$*,reports) $(call orfs_stage,$*,logs)

# synth-paths-small and synth-paths-large time the named paths between units
# of a whole-build netlist left by synth-small or synth-large.
.PHONY: synth-paths-large synth-paths-small

synth-paths-large synth-paths-small: synth-paths-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(ORFS_DIR)/$*/results/asap7/gy_toe_$*/base/1_2_yosys.v \
	  || { echo "no gy_toe netlist, run make synth-$* first"; exit 1; }
	GY_LIBS="$$($(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(ORFS_DIR)/$* GY_SMALL=$(small_$*) \
	  print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	GY_NETLIST=$(ORFS_DIR)/$*/results/asap7/gy_toe_$*/base/1_2_yosys.v \
	GY_SDC=$(CURDIR)/syn/constraints.sdc \
	GY_CHIP_PATHS=$(ORFS_DIR)/$*/reports/asap7/gy_toe_$*/base/gy_chip_paths.txt \
	GY_CHIP_DETAIL=$(ORFS_DIR)/$*/reports/asap7/gy_toe_$*/base/gy_chip_detail.txt \
	  $(STA) -no_splash -exit syn/chip_paths.tcl \
	  > $(ORFS_DIR)/$*/logs/asap7/gy_toe_$*/base/gy_chip_paths.log 2>&1 \
	  || { cat $(ORFS_DIR)/$*/logs/asap7/gy_toe_$*/base/gy_chip_paths.log; exit 1; }
	@! grep -n "Error" $(ORFS_DIR)/$*/logs/asap7/gy_toe_$*/base/gy_chip_paths.log
	cat $(ORFS_DIR)/$*/reports/asap7/gy_toe_$*/base/gy_chip_paths.txt

# pnr lays out the small build unit by unit, each unit with its small-build
# parameters, from the same configuration and constraints. The whole block is
# over ten times the size that the flow is run on whole. pnr-UNIT lays out
# one unit and checks its reports with scripts/pnr_check.sh, and
# pnr-synth-UNIT stops after synthesis so that its size can be read first.
# gy_txspec is past 40,000 cells at the small size, so it is laid out with 2
# sessions and a 128-word append buffer, which the RAM wrapper builds as a
# fakeregfile macro instead of 64 words of flops (30,848 standard cells).
# gy_session and gy_tcprx stay past 40,000 cells at the smallest sizes that
# their parameters allow (make pnr-synth-UNIT): 50,865 cells at PORTS 1
# SESSIONS 2, and 48,173 at PORTS 1 SESSIONS 2 OOO_BYTES 1024, whose store
# needs fakeregfile_32x46 in GY_MACROS. Their event pipeline and their receive
# lane, write queue and merge do not shrink with sessions or store size, so
# they keep their small-build parameters here and are not laid out.
PNR_UNITS := gy_time gy_mac gy_txsched gy_rtx gy_frame gy_rxparse gy_session \
             gy_txspec gy_ordtab gy_tcprx gy_csr

pnr_params_gy_time     := PORTS 1
pnr_params_gy_mac      :=
pnr_params_gy_rxparse  := PORTS 1 SESSIONS 8
pnr_params_gy_frame    := SESSIONS 8
pnr_params_gy_tcprx    := PORTS 1 SESSIONS 8 OOO_BYTES 4096
pnr_params_gy_session  := PORTS 1 SESSIONS 8
pnr_params_gy_txsched  := PORTS 1 SESSIONS 8
pnr_params_gy_txspec   := SESSIONS 2 PORT 0 APPEND_DEPTH 128
pnr_params_gy_rtx      := PORTS 1 SESSIONS 8
pnr_params_gy_ordtab   := PORTS 1 SESSIONS 8 ORDERS 512
pnr_params_gy_csr      := PORTS 1 SESSIONS 8 ORDERS 512

pnr_make  = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(ORFS_DIR)/pnr \
            GY_SMALL=1 GY_TOP=$(1) GY_PARAMS="$(pnr_params_$(1))" NUM_CORES=$(ORFS_CORES)
pnr_stage = $(ORFS_DIR)/pnr/$(1)/asap7/$(2)_small/base

.PHONY: $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call pnr_make,$*) finish
	scripts/pnr_check.sh $(call pnr_stage,reports,$*) $(call pnr_stage,logs,$*)

$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(call pnr_make,$*) synth
	awk '/=== design hierarchy ===/ { found = 1 } found && / cells$$/ { print; exit }' \
	  $(call pnr_stage,reports,$*)/synth_stat.txt

# gate runs each unit netlist of GATE_UNITS, synthesized by pnr-synth-UNIT,
# in Icarus with the ASAP7 cell models from unknown state, and fails when a
# control output is unknown after reset is asserted.
GATE_DIR     = $(abspath $(BUILD_DIR))/gate
GATE_UNITS  := gy_mac gy_txsched gy_csr gy_frame gy_ordtab
IVERILOG    ?= iverilog
VVP         ?= vvp
STDCELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
MACRO_MODELS = $(shell sed -e 's|//.*||' $(MACRO_F))

.PHONY: gate $(addprefix gate-,$(GATE_UNITS))

gate: $(addprefix gate-,$(GATE_UNITS))

$(addprefix gate-,$(GATE_UNITS)): gate-%: pnr-synth-%
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/$*.vvp -s tb_gate_$(*:gy_%=%) \
	  dv/gate/tb_gate_$(*:gy_%=%).sv $(call pnr_stage,results,$*)/1_2_yosys.v \
	  $(MACRO_MODELS) $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v \
	  2> $(GATE_DIR)/$*.compile.log || { cat $(GATE_DIR)/$*.compile.log; exit 1; }
	$(VVP) -n $(GATE_DIR)/$*.vvp > $(GATE_DIR)/$*.log
	@tail -n 2 $(GATE_DIR)/$*.log
	@grep -q "^PASS" $(GATE_DIR)/$*.log && ! grep -q "FAIL" $(GATE_DIR)/$*.log

# gate-gy_toe_small runs the same check on the whole small build, from the
# netlist left by synth-small. It is not part of gate, because that netlist
# takes far longer to synthesize and simulate than the units.
GATE_TOE_NETLIST = $(ORFS_DIR)/small/results/asap7/gy_toe_small/base/1_2_yosys.v

.PHONY: gate-gy_toe_small

gate-gy_toe_small:
	@test -s $(GATE_TOE_NETLIST) || { echo "no gy_toe netlist, run make synth-small first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -o $(GATE_DIR)/gy_toe_small.vvp -s tb_gate_toe_small \
	  dv/gate/tb_gate_toe_small.sv $(GATE_TOE_NETLIST) \
	  $(MACRO_MODELS) $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v \
	  2> $(GATE_DIR)/gy_toe_small.compile.log \
	  || { cat $(GATE_DIR)/gy_toe_small.compile.log; exit 1; }
	$(VVP) -n $(GATE_DIR)/gy_toe_small.vvp > $(GATE_DIR)/gy_toe_small.log
	@tail -n 2 $(GATE_DIR)/gy_toe_small.log
	@grep -q "^PASS" $(GATE_DIR)/gy_toe_small.log && ! grep -q "FAIL" $(GATE_DIR)/gy_toe_small.log

# gate-top_small_TEST runs one top-level test on the same netlist in
# Verilator. With the ASAP7 cell models Verilator did not finish translating
# this netlist in 39 minutes, so gate-flat-small first has syn/gate_flat.tcl
# replace every cell by the gates of its liberty function and flatten the
# netlist. The macros stay instances and take their simulation models. Every
# flop starts from a random value, so reset has to bring the design up. The
# netlist has no SMALL parameter, so the testbench's override of it is let
# pass. GATE_TOE_NETLIST=FILE runs another netlist of the small build.
#
# Verilator only translates, and its C++ is compiled file by file in a second
# step. With --build-jobs it would group the C++ into two units of about 70
# files each and hold its own memory while gcc runs.
GATE_TOP_TESTS  := order_idle rx_deframe
GATE_FLAT       := $(GATE_DIR)/gy_toe_small_flat.v
GATE_TOP_SIM    := $(GATE_DIR)/sim_top_small
GATE_TOP_VFLAGS := $(subst --binary,--main --exe,$(subst --build-jobs 2,,$(subst \
                   --x-assign fast,--x-assign unique,$(TOP_VFLAGS))))

.PHONY: gate-flat-small

gate-flat-small: $(GATE_FLAT)

$(GATE_FLAT): $(GATE_TOE_NETLIST) syn/gate_flat.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(GATE_TOE_NETLIST) || { echo "no gy_toe netlist, run make synth-small first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@rm -f $@ $(GATE_DIR)/gy_toe_small_flat.*
	GY_LIBS="$$($(call orfs_make,small) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	GY_MACRO_LIBS="$$($(call orfs_make,small) print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')" \
	GY_TOP=gy_toe GY_NETLIST=$(abspath $(GATE_TOE_NETLIST)) GY_FLAT=$@.tmp \
	GY_COUNTS=$(GATE_DIR)/gy_toe_small_flat.counts \
	  $(YOSYS) -q -l $(GATE_DIR)/gy_toe_small_flat.log -c syn/gate_flat.tcl \
	  > $(GATE_DIR)/gy_toe_small_flat.quiet 2>&1 \
	  || { tail -n 5 $(GATE_DIR)/gy_toe_small_flat.log; exit 1; }
	mv $@.tmp $@
	@cat $(GATE_DIR)/gy_toe_small_flat.counts

$(GATE_TOP_SIM): $(TOP_LIB) $(TOP_SV) $(GATE_FLAT) $(MACRO_MODELS)
	@mkdir -p $(GATE_DIR) $(TOP_DIR)/pcap
	@rm -f $@ $(GATE_DIR)/obj_top_small/Vtb_top
	$(VERILATOR) $(GATE_TOP_VFLAGS) -Wno-PINNOTFOUND \
	  --top-module tb_top -GSMALL=1 -Idv/top -Mdir $(GATE_DIR)/obj_top_small \
	  -LDFLAGS "$(abspath $(TOP_LIB)) -lz" \
	  rtl/gy_pkg.sv $(MACRO_MODELS) $(GATE_FLAT) dv/top/tb_top.sv \
	  > $(GATE_DIR)/build_top_small.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/build_top_small.log; exit 1; }
	$(MAKE) --no-print-directory -C $(GATE_DIR)/obj_top_small -f Vtb_top.mk -j2 \
	  OPT_FAST=$(TOP_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2 \
	  >> $(GATE_DIR)/build_top_small.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/build_top_small.log; exit 1; }
	cp $(GATE_DIR)/obj_top_small/Vtb_top $@

.PHONY: $(addprefix gate-top_small_,$(GATE_TOP_TESTS))

$(addprefix gate-top_small_,$(GATE_TOP_TESTS)): gate-top_small_%: $(GATE_TOP_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) $(TOP_TIME) $(GATE_TOP_SIM) +TEST=$* +NAME=$@ $(TOP_RUN_ARGS)

# ---- Clean ------------------------------------------------------------------
clean:
	rm -rf $(BUILD_DIR)
