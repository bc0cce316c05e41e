# =============================================================================
# test.mk : gy_session unit tests
# =============================================================================

SESSION_CASES   := session_open session_ack_window session_dupack session_rto \
                   session_rto_recovery session_rtt \
                   session_heartbeat session_close session_passive_close session_reset \
                   session_b2b session_wrap session_venue_errors \
                   session_aba session_zwp session_keepalive session_rtx_busy \
                   session_silence session_reset_traffic \
                   session_reconnect session_reconnect_cmds session_timers
SESSION_CASES   += session_rst_abort session_event_burst session_rst_states
SESSION_CASES   += session_held_open_cmds
SESSION_CASES   += session_zwp_held

# These cases drive events of one kind in consecutive cycles, above the rate
# that the specification allows, to exercise forwarding and reset in
# traffic. The bound checker's queue fill assertions are off in them, and its
# overflow assertions stay on.
SESSION_ARGS_session_b2b           := +session_overdrive
SESSION_ARGS_session_reset_traffic := +session_overdrive
SESSION_DIR     := $(BUILD_DIR)/dv_session
SESSION_SOURCES := rtl/gy_pkg.sv rtl/gy_session_pkg.sv rtl/gy_ram_1r1w.sv \
                   rtl/gy_ram_1r1w_chk.sv rtl/gy_fifo.sv rtl/gy_fifo_chk.sv \
                   rtl/gy_session_cmp.sv rtl/gy_session_ctl.sv rtl/gy_session_apply.sv rtl/gy_session_calc.sv \
                   rtl/gy_session_timer.sv rtl/gy_session_flag.sv rtl/gy_session_in.sv \
                   rtl/gy_session.sv rtl/chk/gy_session_chk.sv dv/unit/session/tb_gy_session.sv

SESSION_LARGE   := $(addsuffix _large,$(SESSION_CASES))
SESSION_SMALL   := $(addsuffix _small,$(SESSION_CASES))

TEST_TARGETS    += $(SESSION_LARGE) $(SESSION_SMALL)

# A failed build leaves no simulator, so every test of that build fails.
$(SESSION_DIR)/%/Vtb_gy_session: $(SESSION_SOURCES) dv/unit/session/test.mk
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -O2 --top-module tb_gy_session -GSMALL=$(small_$*) --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) \
	  -Mdir $(@D)/obj -f $(MACRO_F) $(WAIVERS) $(SESSION_SOURCES) > $(@D)/build.log 2>&1 \
	  && cp $(@D)/obj/Vtb_gy_session $@ \
	  || echo "FAIL: dv/unit/session $* build, see $(@D)/build.log"

# Directed cases post events closer than the specified spacing, so only the
# burst case, which keeps to it, runs the spacing assertions of the checker
SESSION_SPACING = $(if $(filter session_event_burst,$*),,+session_fast_events)

$(SESSION_LARGE): %_large: $(SESSION_DIR)/large/Vtb_gy_session
	@$(RUN_TEST) $@ $(RESULT_DIR) 600 $< +test=$@ +case=$* +verilator+rand+reset+2 \
	  $(SESSION_ARGS_$*) $(SESSION_SPACING)

$(SESSION_SMALL): %_small: $(SESSION_DIR)/small/Vtb_gy_session
	@$(RUN_TEST) $@ $(RESULT_DIR) 600 $< +test=$@ +case=$* +verilator+rand+reset+2 \
	  $(SESSION_ARGS_$*) $(SESSION_SPACING)
