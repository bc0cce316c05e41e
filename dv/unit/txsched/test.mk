# =============================================================================
# test.mk : Order start and status report tests
# =============================================================================

TXSCHED_TESTS   := txsched_report_offsets txsched_report_random txsched_report_random_small
TXSCHED_DIR     := $(BUILD_DIR)/dv_txsched
TXSCHED_SEED    ?= 1
TXSCHED_SOURCES := rtl/gy_pkg.sv rtl/gy_txsched_report.sv rtl/chk/gy_txsched_report_chk.sv \
                   dv/unit/txsched/tb_txsched_report.sv

TEST_TARGETS += $(TXSCHED_TESTS)

# Two ports, and one port as in the small build
txsched_ports_two := 2
txsched_ports_one := 1

# A failed build leaves no simulator, so every test of that build fails.
$(TXSCHED_DIR)/%/tb_txsched_report: $(TXSCHED_SOURCES) dv/unit/txsched/test.mk
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall -Wno-UNUSEDPARAM --top-module tb_txsched_report \
	  -GPORTS=$(txsched_ports_$*) --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) \
	  -Mdir $(@D)/obj $(WAIVERS) $(TXSCHED_SOURCES) > $(@D)/build.log 2>&1 \
	  && cp $(@D)/obj/Vtb_txsched_report $@ \
	  || echo "FAIL: dv/unit/txsched $* build, see $(@D)/build.log"

txsched_report_offsets txsched_report_random: $(TXSCHED_DIR)/two/tb_txsched_report
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +seed=$(TXSCHED_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(TXSCHED_SEED)

txsched_report_random_small: $(TXSCHED_DIR)/one/tb_txsched_report
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +seed=$(TXSCHED_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(TXSCHED_SEED)
