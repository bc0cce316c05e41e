# =============================================================================
# test.mk : Transmit scheduler and assembler unit tests
# =============================================================================

TX_TESTS   := tx_order_idle tx_order_idle_ack tx_order_busy tx_late_deadline \
              tx_go_deadline_lane0 tx_go_deadline_lane4 tx_refuse_release \
              tx_send_limit_go tx_exempt tx_checksums tx_throttle tx_rtx \
              tx_arm_checks tx_host tx_host_short tx_append_timing tx_ord_start_fields \
              tx_back_to_back tx_reset_traffic tx_arm_send_limit \
              tx_recent_rtx tx_rtx_tag_cut tx_tpl_write_live tx_mtpl_write_undecided \
              tx_close_pending
TX_DIR     := $(BUILD_DIR)/dv_unit_tx
TX_SIM     := $(TX_DIR)/tb_tx
TX_SEED    ?= 5
TX_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
              rtl/gy_pkg.sv rtl/gy_crc_pkg.sv rtl/gy_txspec_pkg.sv \
              rtl/gy_ram_1p.sv rtl/gy_ram_1r1w.sv rtl/gy_fifo.sv \
              rtl/gy_ram_1p_chk.sv rtl/gy_ram_1r1w_chk.sv rtl/gy_fifo_chk.sv \
              rtl/gy_txsched_throttle.sv rtl/gy_txsched_arm.sv rtl/gy_txsched_port.sv rtl/gy_txsched_fwd.sv rtl/gy_txsched_report.sv \
              rtl/gy_txsched.sv rtl/gy_txspec_tpl.sv rtl/gy_txspec_order.sv rtl/gy_txspec_recent.sv rtl/gy_txspec_asm.sv \
              rtl/gy_txspec_append.sv rtl/gy_txspec.sv \
              rtl/gy_mac_rx.sv rtl/gy_mac_tx.sv rtl/gy_mac.sv rtl/gy_time.sv \
              rtl/chk/gy_txsched_chk.sv rtl/chk/gy_txsched_report_chk.sv rtl/chk/gy_txspec_chk.sv rtl/chk/gy_txspec_recent_chk.sv rtl/chk/gy_txspec_tpl_chk.sv \
              rtl/chk/gy_mac_chk.sv rtl/chk/gy_time_chk.sv \
              dv/unit/tx/tb_tx_pkg.sv dv/unit/tx/tb_tx.sv
TX_DEPS    := $(TX_SOURCES) dv/unit/tx/tb_tx_tests.svh dv/unit/tx/test.mk

TEST_TARGETS += $(TX_TESTS)

# A failed build leaves no simulator, so every test of the fragment fails.
# gy_go_t.abort in gy_pkg matches a C++ library name, which Verilator reports
# as SYMRSVDWORD; the generated model is unaffected. Package constants that
# only other units use show as UNUSEDPARAM in this build.
$(TX_SIM): $(TX_DEPS)
	@mkdir -p $(TX_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD --top-module tb_tx \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(TX_DIR)/obj \
	  -Idv/unit/tx $(WAIVERS) $(TX_SOURCES) > $(TX_DIR)/build.log 2>&1 \
	  && cp $(TX_DIR)/obj/Vtb_tx $@ \
	  || echo "FAIL: dv/unit/tx build, see $(TX_DIR)/build.log"

$(TX_TESTS): $(TX_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(TX_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(TX_SEED)
