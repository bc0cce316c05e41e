# =============================================================================
# test.mk : gy_ordtab unit tests
# =============================================================================

ORDTAB_CASES   := new dup unknown full_set replace cancel cancel_dup fill overfill sweep rate banks random
ORDTAB_DIR     := $(BUILD_DIR)/dv_ordtab
ORDTAB_SEED    ?= 1
ORDTAB_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
                  rtl/gy_pkg.sv rtl/gy_ram_1r1w.sv rtl/gy_ram_1r1w_chk.sv rtl/gy_ordtab_pkg.sv \
                  rtl/gy_ordtab_arm.sv rtl/gy_ordtab_pipe.sv rtl/gy_ordtab_disp.sv rtl/gy_ordtab.sv \
                  rtl/chk/gy_ordtab_chk.sv dv/unit/ordtab/tb_gy_ordtab.sv

ORDTAB_LARGE   := $(foreach case,$(ORDTAB_CASES),ordtab_$(case)_large)
ORDTAB_SMALL   := $(foreach case,$(ORDTAB_CASES),ordtab_$(case)_small)
ORDTAB_TESTS   := $(ORDTAB_LARGE) $(ORDTAB_SMALL)

TEST_TARGETS += $(ORDTAB_TESTS)

# A failed build leaves no simulator, so every test of that build fails.
$(ORDTAB_DIR)/%/tb_gy_ordtab: $(ORDTAB_SOURCES) dv/unit/ordtab/test.mk
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_gy_ordtab -GSMALL=$(small_$*) --x-assign unique --x-initial unique \
	  --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(@D)/obj $(WAIVERS) $(ORDTAB_SOURCES) > $(@D)/build.log 2>&1 \
	  && cp $(@D)/obj/Vtb_gy_ordtab $@ \
	  || echo "FAIL: dv/unit/ordtab $* build, see $(@D)/build.log"

$(ORDTAB_LARGE): ordtab_%_large: $(ORDTAB_DIR)/large/tb_gy_ordtab
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +case=$* +seed=$(ORDTAB_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(ORDTAB_SEED)

$(ORDTAB_SMALL): ordtab_%_small: $(ORDTAB_DIR)/small/tb_gy_ordtab
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $< +test=$@ +case=$* +seed=$(ORDTAB_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(ORDTAB_SEED)
