# =============================================================================
# test.mk : Reference model, venue peer and top-level tests
# =============================================================================

TOP_DIR       := $(BUILD_DIR)/dv_top
TOP_SEED      ?= 1
# Wall-clock limit of one run in seconds, a guard against a stuck machine.
# The cycle watchdog ends every run first: 2,000,000 cycles by default and at
# most 8,000,000 where a test raises it, about 1,200 s of CPU in the large
# build.
TOP_TIME      ?= 3000
TOP_INC       := $(abspath dv/model) $(abspath dv/peer) $(abspath dv/pcs)
TOP_CFLAGS    := -O2 $(addprefix -I,$(TOP_INC))
TOP_MODEL_C   := dv/model/gy_model.c dv/model/gy_store.c
TOP_PEER_C    := dv/peer/gy_net.c dv/peer/gy_peer.c dv/pcs/gy_pcs.c
TOP_HEADERS   := dv/model/gy_model.h dv/peer/gy_net.h dv/peer/gy_peer.h dv/pcs/gy_pcs.h \
                 dv/top/gy_strategy.h $(wildcard dv/top/gy_env_*.def)
TOP_ENV_C     := $(TOP_MODEL_C) $(TOP_PEER_C) dv/top/gy_strategy.c dv/top/gy_env.c
TOP_SV        := dv/top/tb_top.sv dv/top/tb_dpi.svh dv/top/tb_tests.svh $(wildcard dv/top/gy_env_*.def)
TOP_SV        += dv/top/tb_tests_rx.svh
TOP_SV        += dv/top/tb_tests_tx.svh
TOP_RTL       := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f rtl/*.vlt)

MODEL_TESTS   := model_timestamps model_deframer model_stream model_kill model_orders \
                 model_tcp model_tx
PEER_TESTS    := peer_handshake peer_order_reply peer_split_and_impair peer_bad_fcs \
                 peer_engine_loss

TOP_SMALL     := reset_access session_open order_idle rx_deframe rx_kill busy_port \
                 deadlines reset_traffic seq_wrap arm_refusals throttle rx_impair \
                 order_events rx_cases session_cmds window_close heartbeat rx_reorder \
                 config_live
TOP_LARGE     := reset_access session_open order_idle rx_deframe two_ports deadlines \
                 reset_traffic seq_wrap rx_cases rx_reorder rx_line_rate
MODEL_TESTS   += model_rx_store model_rx_store_timing model_rx_store_run model_rx_store_run_long \
                 model_rx_store_discard model_rx_store_run_middle
TOP_SMALL     += rx_ooo_random rx_ooo_full rx_ooo_fifth rx_ooo_overlap_delivered \
                 rx_ooo_overlap_held rx_ooo_wrap rx_ooo_kill rx_ooo_reset_drain rx_ooo_drain_kill
TOP_LARGE     += rx_ooo_random
TOP_LARGE     += rx_ooo_last_block
TOP_SMALL     += tx_rto tx_fast_rtx tx_rtx_loss tx_retry_limit tx_loss_random tx_rto_spec \
                 tx_abort_ack tx_window_armed
TOP_LARGE     += tx_loss_random tx_wrap_loss
MODEL_TESTS   += model_reconnect
MODEL_TESTS   += model_karn model_rst
MODEL_TESTS   += model_replay
PEER_TESTS    += peer_fin_resend
PEER_TESTS    += peer_right_edge
PEER_TESTS    += peer_replay
TOP_SMALL     += timer_regs reconnect reconnect_loss reconnect_disabled reconnect_inflight rtx_cut \
                 arm_send_limit
TOP_LARGE     += reconnect_replay event_worst ordtab_mix
TOP_LARGE     += order_events
TOP_SV        += dv/top/tb_tests_session.svh
TOP_SV        += dv/top/tb_tests_closure.svh
TOP_SMALL     += rst_syn_sent rst_window rst_closing reconnect_cap tx_karn_rto tx_rto_chain \
                 tx_fr_arm
TOP_LARGE     += tx_rto_chain
TOP_SV        += dv/top/tb_tests_cover.svh
TOP_SMALL     += tcp_states
TOP_LARGE     += tcp_states
TOP_SMALL     += sweep_time
TOP_LARGE     += sweep_time
TOP_SV        += dv/top/tb_tests_plan.svh
TOP_SMALL     += set_full abort_session fin_ack_close close_wait_rst close_cmd_ack
TOP_SMALL     += order_other_session
TOP_SV        += dv/top/tb_tests_replay.svh
TOP_SMALL     += replay_early replay_gap cut_on_close cut_none cut_duplicate replay_reorder \
                 replay_split replay_random
TOP_LARGE     += replay_early cut_on_close replay_reorder
TOP_SV        += dv/top/tb_tests_store.svh
TOP_SMALL     += drain_line_rate drain_many drain_rotation
TOP_LARGE     += store_race drain_line_rate drain_many drain_rotation
TOP_LARGE     += store_tie
TOP_SV        += dv/top/tb_tests_release.svh
TOP_SMALL     += release_burst
TOP_LARGE     += release_burst
TOP_SV        += dv/top/tb_tests_txfaults.svh
TOP_SMALL     += host_short_frame zero_window_probe zero_window_keepalive close_held_open \
                 reset_held_open cancel_dup_id synack_bad_ack timeout_resend_order
TOP_LARGE     += host_short_frame zero_window_probe zero_window_keepalive close_held_open \
                 reset_held_open cancel_dup_id synack_bad_ack timeout_resend_order
TOP_SV        += dv/top/tb_tests_rxfaults.svh
TOP_SMALL     += rx_stamp_overlap rx_no_ack_bit rx_ack_above_nxt login_accept_framing_error \
                 rx_ooo_reset_first_beat rx_ooo_merge_drain
TOP_LARGE     += rx_stamp_overlap rx_no_ack_bit rx_ack_above_nxt login_accept_framing_error
# Seed on which merges and drained run ends of the three sessions meet
top_small_rx_ooo_merge_drain: TOP_SEED := 7
TOP_SV        += dv/top/tb_tests_command.svh
TOP_SMALL     += cmd_held_open login_frame_err fin_after_rtx
TOP_LARGE     += login_frame_err fin_after_rtx
TOP_SV        += dv/top/tb_tests_accept.svh
TOP_SMALL     += rx_ooo_impair
TOP_SMALL     += synack_unacked
TOP_LARGE     += synack_unacked
# Seed 2 brings a discard and the check after a merge to one read cycle
top_small_rx_ooo_impair: TOP_SEED := 2
TOP_SV        += dv/top/tb_tests_stamp.svh
TOP_SMALL     += rx_stamp_late rx_reset_first
TOP_LARGE     += rx_stamp_late
TOP_SV        += dv/top/tb_tests_persist.svh
TOP_SMALL     += persist_probe
TOP_LARGE     += persist_probe
TOP_SV        += dv/top/tb_tests_shrink.svh
TOP_SMALL     += rtx_shrink_window rtx_shrink_ack
TOP_LARGE     += rtx_shrink_window rtx_shrink_ack
MODEL_TESTS   += model_tx_expiry_ack
PEER_TESTS    += peer_hold_acks
TOP_SV        += dv/top/tb_tests_ackrace.svh
PEER_TESTS    += peer_answer
TOP_SMALL     += ack_race_cancel ack_race_order ack_race_synack ack_race_above
TOP_LARGE     += ack_race_cancel ack_race_order ack_race_synack ack_race_above
TOP_TESTS     := $(addprefix top_small_,$(TOP_SMALL)) $(addprefix top_large_,$(TOP_LARGE))

# ---- Tiers --------------------------------------------------------------------
# make test (CI) runs every top-level test except those listed in
# TOP_REGRESS, which only make regress runs, whole and unchanged. make regress
# also runs each random test of TOP_RANDOM again on every seed of TOP_SEEDS,
# as top_<build>_<test>_s<seed>.
TOP_REGRESS   := top_small_timer_regs top_small_reconnect \
                 top_small_reconnect_loss top_small_reconnect_disabled \
                 top_large_reconnect_replay top_large_rx_line_rate top_large_event_worst \
                 top_large_rx_ooo_random top_large_tx_wrap_loss
TOP_RANDOM    := top_small_rx_ooo_random top_large_rx_ooo_random \
                 top_small_tx_loss_random top_large_tx_loss_random top_small_replay_random
TOP_SEEDS     := 2 3 4 5
TOP_SEEDED    := $(foreach test,$(TOP_RANDOM),$(addprefix $(test)_s,$(TOP_SEEDS)))

TEST_TARGETS    += $(MODEL_TESTS) $(PEER_TESTS) $(filter-out $(TOP_REGRESS),$(TOP_TESTS))
REGRESS_TARGETS += $(filter $(TOP_REGRESS),$(TOP_TESTS)) $(TOP_SEEDED)

# ---- C self-tests -------------------------------------------------------------
# A failed build leaves no executable, so no test runs an older one
$(TOP_DIR)/test_model: dv/model/test/test_model.c $(TOP_MODEL_C) $(TOP_HEADERS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(CC) $(TOP_CFLAGS) -o $@ dv/model/test/test_model.c $(TOP_MODEL_C) \
	  > $(TOP_DIR)/test_model.log 2>&1 || echo "FAIL: model self-test build"

$(TOP_DIR)/test_peer: dv/peer/test/test_peer.c $(TOP_PEER_C) $(TOP_HEADERS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(CC) $(TOP_CFLAGS) -o $@ dv/peer/test/test_peer.c $(TOP_PEER_C) -lz \
	  > $(TOP_DIR)/test_peer.log 2>&1 || echo "FAIL: peer self-test build"

$(MODEL_TESTS): $(TOP_DIR)/test_model
	@$(RUN_TEST) $@ $(RESULT_DIR) 60 $(TOP_DIR)/test_model $@

$(PEER_TESTS): $(TOP_DIR)/test_peer
	@$(RUN_TEST) $@ $(RESULT_DIR) 120 $(TOP_DIR)/test_peer $@

# ---- Top-level simulators, one per build ----------------------------------------
# The environment is plain C, so it is built apart from the C++ that
# Verilator generates and linked in as a library.
TOP_LIB  := $(TOP_DIR)/libgy_env.a
TOP_SIMS := $(TOP_DIR)/sim_small $(TOP_DIR)/sim_large

$(TOP_LIB): $(TOP_ENV_C) $(TOP_HEADERS)
	@mkdir -p $(TOP_DIR)/lib
	@rm -f $@
	@for c in $(TOP_ENV_C); do \
	  $(CC) $(TOP_CFLAGS) -c $$c -o $(TOP_DIR)/lib/$$(basename $$c .c).o || exit 1; \
	done > $(TOP_DIR)/lib.log 2>&1 \
	  && ar rcs $@ $(TOP_DIR)/lib/*.o \
	  || echo "FAIL: dv/top environment build, see $(TOP_DIR)/lib.log"

# A failed build leaves no simulator, so every test of that build fails.
# The old executable is removed first, because Verilator's own make does not
# relink it when only the environment library changed.
# Every testbench task carries the no_inline_task metacomment, so each test
# and helper is a C++ coroutine of its own and the split output compiles in
# parallel. Non-inlined tasks read module variables, which Verilator reports
# as IMPURE, and the generated code is correct. Explicit X assignments take
# the fast constant, and every variable still starts from a random value
# (--x-initial unique with +verilator+rand+reset+2).
TOP_OPT       ?= -O2
TOP_VFLAGS    := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
                 --x-assign fast --x-initial unique --output-split 20000 \
                 --output-split-cfuncs 5000 --build-jobs 2
# The executable is removed first, because the make that Verilator generates
# does not know the environment library and would not link it again.
$(TOP_SIMS): $(TOP_DIR)/sim_%: $(TOP_LIB) $(TOP_SV) $(TOP_RTL) dv/top/test.mk
	@mkdir -p $(TOP_DIR)/pcap
	@rm -f $@ $(TOP_DIR)/obj_$*/Vtb_top
	@$(VERILATOR) $(TOP_VFLAGS) $(COV_FLAGS) $(TOP_COV_FLAGS) \
	  -MAKEFLAGS "OPT_FAST=$(TOP_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  --top-module tb_top -GSMALL=$(small_$*) -Idv/top -Mdir $(TOP_DIR)/obj_$* \
	  -LDFLAGS "$(abspath $(TOP_LIB)) -lz" \
	  $(WAIVERS) -f $(MACRO_F) -f $(flist_$*) dv/top/tb_top.sv \
	  > $(TOP_DIR)/build_$*.log 2>&1 \
	  && cp $(TOP_DIR)/obj_$*/Vtb_top $@ \
	  || echo "FAIL: dv/top $* build, see $(TOP_DIR)/build_$*.log"

# ---- Top-level tests ----------------------------------------------------------------
TOP_RUN_ARGS = +SEED=$(TOP_SEED) +OUTDIR=$(TOP_DIR)/pcap +CASES=dv/tests/cases \
               +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
               +verilator+coverage+file+$(RESULT_DIR)/$@.cov


$(addprefix top_small_,$(TOP_SMALL)): top_small_%: $(TOP_DIR)/sim_small
	@$(RUN_TEST) $@ $(RESULT_DIR) $(TOP_TIME) $(TOP_DIR)/sim_small +TEST=$* $(TOP_RUN_ARGS)

$(addprefix top_large_,$(TOP_LARGE)): top_large_%: $(TOP_DIR)/sim_large
	@$(RUN_TEST) $@ $(RESULT_DIR) $(TOP_TIME) $(TOP_DIR)/sim_large +TEST=$* $(TOP_RUN_ARGS)

# Seeded runs: the name carries the seed and the test runs under it
top_base = $(patsubst top_small_%,%,$(patsubst top_large_%,%,$(1)))
$(foreach test,$(TOP_RANDOM),$(foreach seed,$(TOP_SEEDS), \
  $(eval $(test)_s$(seed): TOP_SEED := $(seed)) \
  $(eval $(test)_s$(seed): top_seed_test := $(call top_base,$(test)))))

$(filter top_small_%,$(TOP_SEEDED)): $(TOP_DIR)/sim_small
	@$(RUN_TEST) $@ $(RESULT_DIR) $(TOP_TIME) $< +TEST=$(top_seed_test) +NAME=$@ $(TOP_RUN_ARGS)

$(filter top_large_%,$(TOP_SEEDED)): $(TOP_DIR)/sim_large
	@$(RUN_TEST) $@ $(RESULT_DIR) $(TOP_TIME) $< +TEST=$(top_seed_test) +NAME=$@ $(TOP_RUN_ARGS)

.PHONY: test-top test-top-small test-top-large
test-top-small: $(addprefix top_small_,$(TOP_SMALL))
test-top-large: $(addprefix top_large_,$(TOP_LARGE))
test-top: $(MODEL_TESTS) $(PEER_TESTS) test-top-small test-top-large
