# =============================================================================
# test.mk : gy_time unit tests
# =============================================================================

TIME_TESTS   := time_stamps time_bases time_bases_fast time_bases_change
TIME_DIR     := $(BUILD_DIR)/dv_unit_time
TIME_SIM     := $(TIME_DIR)/tb_time
TIME_SEED    ?= 5
TIME_SOURCES := rtl/gy_pkg.sv rtl/gy_time.sv rtl/chk/gy_time_chk.sv dv/unit/time/tb_time.sv

TEST_TARGETS += $(TIME_TESTS)

# A failed build leaves no simulator, so every test of the fragment fails.
$(TIME_SIM): $(TIME_SOURCES) dv/unit/time/tb_time.vlt dv/unit/time/test.mk
	@mkdir -p $(TIME_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_time \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(TIME_DIR)/obj \
	  -CFLAGS -O1 $(WAIVERS) dv/unit/time/tb_time.vlt $(TIME_SOURCES) \
	  > $(TIME_DIR)/build.log 2>&1 \
	  && cp $(TIME_DIR)/obj/Vtb_time $@ \
	  || echo "FAIL: dv/unit/time build, see $(TIME_DIR)/build.log"

$(TIME_TESTS): $(TIME_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(TIME_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(TIME_SEED)
