# =============================================================================
# test.mk : gy_rtx unit tests
# =============================================================================

RTX_CASES   := append_merge ring_wrap free resegment stale abort append_race random rate \
               burst jobs cut_untagged cut_tagged queued_commit shrink \
               shrink_una
RTX_DIR     := $(BUILD_DIR)/dv_rtx
RTX_SEED    ?= 1
RTX_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
               rtl/gy_pkg.sv rtl/gy_ram_1p.sv rtl/gy_ram_1p_chk.sv rtl/gy_fifo.sv \
               rtl/gy_fifo_chk.sv rtl/gy_rtx_merge.sv rtl/gy_rtx_stage.sv rtl/gy_rtx.sv \
               rtl/chk/gy_rtx_chk.sv dv/unit/rtx/tb_gy_rtx.sv

RTX_LARGE   := $(foreach case,$(RTX_CASES),rtx_$(case)_large)
RTX_SMALL   := $(foreach case,$(RTX_CASES),rtx_$(case)_small)
RTX_TESTS   := $(RTX_LARGE) $(RTX_SMALL)

TEST_TARGETS += $(RTX_TESTS)

# A failed build leaves no simulator, so every test of that build fails.
$(RTX_DIR)/%/tb_gy_rtx: $(RTX_SOURCES) dv/unit/rtx/test.mk
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_gy_rtx -GSMALL=$(small_$*) --x-assign unique --x-initial unique \
	  --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(@D)/obj $(WAIVERS) $(RTX_SOURCES) > $(@D)/build.log 2>&1 \
	  && cp $(@D)/obj/Vtb_gy_rtx $@ \
	  || echo "FAIL: dv/unit/rtx $* build, see $(@D)/build.log"

$(RTX_LARGE): rtx_%_large: $(RTX_DIR)/large/tb_gy_rtx
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +case=$* +seed=$(RTX_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(RTX_SEED)

$(RTX_SMALL): rtx_%_small: $(RTX_DIR)/small/tb_gy_rtx
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +case=$* +seed=$(RTX_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(RTX_SEED)
