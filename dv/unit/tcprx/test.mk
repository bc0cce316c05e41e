# =============================================================================
# test.mk : gy_tcprx and gy_frame directed smoke tests
# =============================================================================

TCPRX_TESTS   := tcprx_synack tcprx_in_order tcprx_delayed_ack tcprx_full_size \
                 tcprx_overlap_trim tcprx_duplicate tcprx_out_of_window tcprx_kill \
                 tcprx_wraparound tcprx_fin tcprx_truncated tcprx_reset tcprx_room_need \
                 tcprx_room_refuse tcprx_room_lag tcprx_wscale tcprx_reset_frame tcprx_clear_wait
TCPRX_TESTS   += tcprx_foreign_port
TCPRX_TESTS   += tcprx_synack_unacked tcprx_ack_check
TCPRX_TESTS   += tcprx_ack_sent tcprx_synack_sent tcprx_synack_stale
TCPRX_DIR     := $(BUILD_DIR)/dv_unit_tcprx
TCPRX_SIM     := $(TCPRX_DIR)/tb_gy_tcprx
TCPRX_SEED    ?= 5
TCPRX_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
                 rtl/gy_pkg.sv rtl/gy_tcprx_pkg.sv rtl/gy_txspec_pkg.sv rtl/gy_txspec_recent.sv \
                 rtl/chk/gy_txspec_recent_chk.sv rtl/gy_tcprx_lane.sv rtl/gy_tcprx_ack.sv \
                 rtl/gy_ram_1r1w.sv rtl/gy_ram_1r1w_chk.sv rtl/gy_tcprx_ooo_wr.sv \
                 rtl/gy_tcprx_ooo_drain.sv rtl/gy_tcprx_ooo_tags.sv rtl/gy_tcprx_ooo_row.sv \
                 rtl/gy_tcprx_ooo_runs.sv rtl/gy_tcprx_ooo_merge.sv rtl/gy_tcprx_ooo_release.sv \
                 rtl/gy_tcprx_ooo.sv \
                 rtl/gy_tcprx.sv rtl/chk/gy_tcprx_chk.sv rtl/chk/gy_tcprx_ooo_chk.sv \
                 rtl/chk/gy_tcprx_ooo_merge_chk.sv rtl/chk/gy_tcprx_ooo_drain_chk.sv \
                 dv/unit/tcprx/tb_gy_tcprx.sv
TCPRX_VLT     := dv/unit/tcprx/tb_tcprx.vlt

FRSMOKE_TESTS   := frame_smoke_whole frame_smoke_three_ends frame_smoke_split_length \
                   frame_smoke_session_records frame_smoke_bulletin frame_smoke_kill \
                   frame_smoke_random frame_smoke_error_kill frame_smoke_error_commit \
                   frame_smoke_error_length frame_smoke_unknown_type frame_smoke_empty_last \
                   frame_smoke_fifo_full frame_smoke_ses_limit frame_smoke_clear
FRSMOKE_DIR     := $(BUILD_DIR)/dv_unit_frame_smoke
FRSMOKE_SIM     := $(FRSMOKE_DIR)/tb_gy_frame_smoke
FRSMOKE_SIM64   := $(FRSMOKE_DIR)/tb_gy_frame_smoke_64
FRSMOKE_SEED    ?= 9
FRSMOKE_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
                   rtl/gy_pkg.sv rtl/gy_frame_pkg.sv rtl/gy_ram_1r1w.sv rtl/gy_ram_1r1w_chk.sv \
                   rtl/gy_fifo.sv rtl/gy_fifo_chk.sv rtl/gy_frame_pre.sv rtl/gy_frame_chain.sv \
                   rtl/gy_frame_rec.sv rtl/gy_frame.sv rtl/chk/gy_frame_chk.sv \
                   dv/unit/tcprx/tb_gy_frame_smoke.sv

PAIR_TESTS   := rx_pair_lag rx_pair_room rx_pair_reset rx_pair_ooo_drain rx_pair_ooo_fifth \
                rx_pair_ooo_full rx_pair_ooo_overlap rx_pair_ooo_bridge rx_pair_ooo_wrap \
                rx_pair_ooo_kill rx_pair_ooo_reset rx_pair_ooo_writeback
PAIR_TESTS   += rx_pair_ooo_merge_end rx_pair_ooo_full_short rx_pair_ooo_join rx_pair_ooo_drain_last
PAIR_TESTS   += rx_pair_drain_between rx_pair_drain_empty_cut rx_pair_drain_runt_flood \
                 rx_pair_drain_reset_end rx_pair_drain_ack rx_pair_drain_reset_first
PAIR_TESTS   += rx_pair_ooo_discard_merge
PAIR_DIR     := $(BUILD_DIR)/dv_unit_rx_pair
PAIR_SIM     := $(PAIR_DIR)/tb_gy_rx_pair
PAIR_SEED    ?= 3
PAIR_SOURCES := $(shell sed -e 's|//.*||' $(MACRO_F)) \
                rtl/gy_pkg.sv rtl/gy_tcprx_pkg.sv rtl/gy_txspec_pkg.sv rtl/gy_txspec_recent.sv \
                rtl/chk/gy_txspec_recent_chk.sv rtl/gy_tcprx_lane.sv rtl/gy_tcprx_ack.sv \
                rtl/gy_tcprx_ooo_wr.sv rtl/gy_tcprx_ooo_drain.sv rtl/gy_tcprx_ooo_tags.sv \
                rtl/gy_tcprx_ooo_row.sv rtl/gy_tcprx_ooo_runs.sv rtl/gy_tcprx_ooo_merge.sv \
                rtl/gy_tcprx_ooo_release.sv rtl/gy_tcprx_ooo.sv \
                rtl/gy_tcprx.sv rtl/chk/gy_tcprx_chk.sv rtl/chk/gy_tcprx_ooo_chk.sv \
                rtl/chk/gy_tcprx_ooo_merge_chk.sv rtl/chk/gy_tcprx_ooo_drain_chk.sv \
                rtl/gy_frame_pkg.sv rtl/gy_ram_1r1w.sv \
                rtl/gy_ram_1r1w_chk.sv rtl/gy_fifo.sv rtl/gy_fifo_chk.sv rtl/gy_frame_pre.sv \
                rtl/gy_frame_chain.sv rtl/gy_frame_rec.sv rtl/gy_frame.sv rtl/chk/gy_frame_chk.sv \
                dv/unit/tcprx/tb_gy_rx_pair.sv

TEST_TARGETS += $(TCPRX_TESTS) $(FRSMOKE_TESTS) frame_smoke_large $(PAIR_TESTS)

# A failed build leaves no simulator, so every test of the fragment fails.
$(TCPRX_SIM): $(TCPRX_SOURCES) $(TCPRX_VLT) dv/unit/tcprx/test.mk
	@mkdir -p $(TCPRX_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_gy_tcprx \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(TCPRX_DIR)/obj \
	  $(WAIVERS) $(TCPRX_VLT) $(TCPRX_SOURCES) > $(TCPRX_DIR)/build.log 2>&1 \
	  && cp $(TCPRX_DIR)/obj/Vtb_gy_tcprx $@ \
	  || echo "FAIL: dv/unit/tcprx build, see $(TCPRX_DIR)/build.log"

$(TCPRX_TESTS): $(TCPRX_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 120 $(TCPRX_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(TCPRX_SEED)

$(FRSMOKE_SIM): $(FRSMOKE_SOURCES) $(TCPRX_VLT) dv/unit/tcprx/test.mk
	@mkdir -p $(FRSMOKE_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_gy_frame_smoke \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(FRSMOKE_DIR)/obj \
	  $(WAIVERS) $(TCPRX_VLT) $(FRSMOKE_SOURCES) > $(FRSMOKE_DIR)/build.log 2>&1 \
	  && cp $(FRSMOKE_DIR)/obj/Vtb_gy_frame_smoke $@ \
	  || echo "FAIL: dv/unit/tcprx frame smoke build, see $(FRSMOKE_DIR)/build.log"

$(FRSMOKE_TESTS): $(FRSMOKE_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 120 $(FRSMOKE_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(FRSMOKE_SEED)

# gy_tcprx and gy_frame of one port together
$(PAIR_SIM): $(PAIR_SOURCES) $(TCPRX_VLT) dv/unit/tcprx/test.mk
	@mkdir -p $(PAIR_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_gy_rx_pair \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(PAIR_DIR)/obj \
	  $(WAIVERS) $(TCPRX_VLT) $(PAIR_SOURCES) > $(PAIR_DIR)/build.log 2>&1 \
	  && cp $(PAIR_DIR)/obj/Vtb_gy_rx_pair $@ \
	  || echo "FAIL: dv/unit/tcprx pair build, see $(PAIR_DIR)/build.log"

$(PAIR_TESTS): $(PAIR_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 120 $(PAIR_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(PAIR_SEED)

# Every smoke test once more with 64 sessions, where the state is in macros
$(FRSMOKE_SIM64): $(FRSMOKE_SOURCES) $(TCPRX_VLT) dv/unit/tcprx/test.mk
	@mkdir -p $(FRSMOKE_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_gy_frame_smoke -GSESSIONS=64 \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(FRSMOKE_DIR)/obj64 \
	  $(WAIVERS) $(TCPRX_VLT) $(FRSMOKE_SOURCES) > $(FRSMOKE_DIR)/build64.log 2>&1 \
	  && cp $(FRSMOKE_DIR)/obj64/Vtb_gy_frame_smoke $@ \
	  || echo "FAIL: dv/unit/tcprx frame smoke build with 64 sessions, see $(FRSMOKE_DIR)/build64.log"

frame_smoke_large: $(FRSMOKE_SIM64)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(FRSMOKE_SIM64) +suite=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(FRSMOKE_SEED)
