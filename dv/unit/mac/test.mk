# =============================================================================
# test.mk : gy_mac unit tests
# =============================================================================

MAC_TESTS   := mac_rx_random mac_rx_errors mac_rx_min_ipg mac_rx_ready \
               mac_tx_random mac_tx_kill mac_tx_dic
MAC_DIR     := $(BUILD_DIR)/dv_unit_mac
MAC_SIM     := $(MAC_DIR)/tb_mac
MAC_SEED    ?= 7
MAC_SOURCES := rtl/gy_pkg.sv rtl/gy_crc_pkg.sv rtl/gy_mac_rx.sv rtl/gy_mac_tx.sv \
               rtl/gy_mac.sv rtl/chk/gy_mac_chk.sv dv/unit/mac/tb_mac.sv
MAC_C       := dv/unit/mac/tb_mac_crc.c

TEST_TARGETS += $(MAC_TESTS)

# A failed build leaves no simulator, so every test of the fragment fails.
$(MAC_SIM): $(MAC_SOURCES) $(MAC_C) dv/unit/mac/tb_mac.vlt dv/unit/mac/test.mk
	@mkdir -p $(MAC_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_mac \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(MAC_DIR)/obj \
	  -CFLAGS -O1 -LDFLAGS -lz \
	  $(WAIVERS) dv/unit/mac/tb_mac.vlt $(MAC_SOURCES) $(abspath $(MAC_C)) \
	  > $(MAC_DIR)/build.log 2>&1 \
	  && cp $(MAC_DIR)/obj/Vtb_mac $@ \
	  || echo "FAIL: dv/unit/mac build, see $(MAC_DIR)/build.log"

$(MAC_TESTS): $(MAC_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(MAC_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(MAC_SEED)
