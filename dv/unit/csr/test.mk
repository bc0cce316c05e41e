# =============================================================================
# test.mk : gy_csr unit tests
# =============================================================================

CSR_CASES   := regs shadow pulses counters host_rx host_tx reset
CSR_DIR     := $(BUILD_DIR)/dv_csr
CSR_SEED    ?= 7
CSR_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
               rtl/gy_pkg.sv rtl/gy_csr_pkg.sv rtl/gy_ram_1r1w.sv rtl/gy_fifo.sv \
               rtl/gy_ram_1r1w_chk.sv rtl/gy_fifo_chk.sv rtl/gy_csr_cnt.sv \
               rtl/gy_csr_rxcap.sv rtl/gy_csr_rxq.sv rtl/gy_csr_txq.sv rtl/gy_csr_regs.sv \
               rtl/gy_csr.sv \
               rtl/chk/gy_csr_chk.sv dv/unit/csr/tb_gy_csr.sv

# The shared package holds constants and names that this unit does not use
CSR_WNO     := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

CSR_LARGE   := $(foreach case,$(CSR_CASES),csr_$(case)_large)
CSR_SMALL   := $(foreach case,$(CSR_CASES),csr_$(case)_small)
CSR_TESTS   := $(CSR_LARGE) $(CSR_SMALL)

TEST_TARGETS += $(CSR_TESTS)

# A failed build leaves no simulator, so every test of that build fails.
$(CSR_DIR)/%/tb_gy_csr: $(CSR_SOURCES) dv/unit/csr/test.mk
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall $(CSR_WNO) --top-module tb_gy_csr \
	  -GSMALL=$(small_$*) --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) \
	  -Mdir $(@D)/obj $(WAIVERS) $(CSR_SOURCES) > $(@D)/build.log 2>&1 \
	  && cp $(@D)/obj/Vtb_gy_csr $@ \
	  || echo "FAIL: dv/unit/csr $* build, see $(@D)/build.log"

$(CSR_LARGE): csr_%_large: $(CSR_DIR)/large/tb_gy_csr
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +case=$* +seed=$(CSR_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(CSR_SEED)

$(CSR_SMALL): csr_%_small: $(CSR_DIR)/small/tb_gy_csr
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +case=$* +seed=$(CSR_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(CSR_SEED)
