# =============================================================================
# test.mk : gy_rxparse unit tests
# =============================================================================

RXPARSE_TESTS   := rxparse_frames rxparse_frames_seed2
RXPARSE_DIR     := $(BUILD_DIR)/dv_unit_rxparse
RXPARSE_SIM     := $(RXPARSE_DIR)/tb_rxparse
RXPARSE_SEED    ?= 9
RXPARSE_FRAMES  ?= 3000
RXPARSE_SOURCES := rtl/gy_pkg.sv rtl/gy_rxparse_opt.sv rtl/gy_rxparse_csum.sv rtl/gy_rxparse_lane.sv \
                   rtl/gy_rxcam.sv rtl/gy_rxparse.sv rtl/chk/gy_rxparse_chk.sv \
                   dv/unit/rxparse/tb_rxparse.sv

# Generator seed of each test
rxparse_seed_rxparse_frames       := 1
rxparse_seed_rxparse_frames_seed2 := 2

TEST_TARGETS += $(RXPARSE_TESTS)

# A failed build leaves no simulator, so every test of the fragment fails.
$(RXPARSE_SIM): $(RXPARSE_SOURCES) dv/unit/rxparse/tb_rxparse.vlt dv/unit/rxparse/test.mk
	@mkdir -p $(RXPARSE_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_rxparse \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(RXPARSE_DIR)/obj \
	  -CFLAGS -O1 $(WAIVERS) dv/unit/rxparse/tb_rxparse.vlt $(RXPARSE_SOURCES) \
	  > $(RXPARSE_DIR)/build.log 2>&1 \
	  && cp $(RXPARSE_DIR)/obj/Vtb_rxparse $@ \
	  || echo "FAIL: dv/unit/rxparse build, see $(RXPARSE_DIR)/build.log"

# The frames are generated with scapy for each run. A generator failure leaves
# no vector file, and the testbench then fails.
$(RXPARSE_TESTS): $(RXPARSE_SIM)
	@rm -f $(RXPARSE_DIR)/$@.vec
	@$(PYTHON) dv/unit/rxparse/gen_rxparse.py --seed $(rxparse_seed_$@) \
	  --frames $(RXPARSE_FRAMES) --out $(RXPARSE_DIR)/$@.vec \
	  > $(RXPARSE_DIR)/$@.gen.log 2>&1 || true
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(RXPARSE_SIM) +test=$@ \
	  +vectors=$(RXPARSE_DIR)/$@.vec +verilator+rand+reset+2 +verilator+seed+$(RXPARSE_SEED)
