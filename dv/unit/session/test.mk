# =============================================================================
# test.mk : gy_session unit tests
# =============================================================================

SESSION_TESTS   := session_open session_ack_window session_dupack session_rto \
                   session_rto_recovery session_rtt \
                   session_heartbeat session_close session_passive_close session_reset \
                   session_b2b session_wrap session_venue_errors \
                   session_aba session_zwp session_keepalive session_rtx_busy \
                   session_silence session_reset_traffic

SESSION_SOURCES := rtl/gy_pkg.sv rtl/gy_session_pkg.sv rtl/gy_ram_1r1w.sv \
                   rtl/gy_ram_1r1w_chk.sv rtl/gy_fifo.sv rtl/gy_fifo_chk.sv \
                   rtl/gy_session_cmp.sv rtl/gy_session_ctl.sv rtl/gy_session_calc.sv rtl/gy_session_timer.sv \
                   rtl/gy_session_flag.sv rtl/gy_session_in.sv rtl/gy_session.sv \
                   rtl/chk/gy_session_chk.sv dv/unit/session/tb_gy_session.sv

# ---- Build, one binary per shipped size ---------------------------------------
$(BUILD_DIR)/unit/session_%/Vtb_gy_session: $(SESSION_SOURCES) dv/unit/session/test.mk
	@mkdir -p $(@D)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j 2 -O2 --top tb_gy_session -GSMALL=$(if $(filter small,$*),1,0) \
	  -Mdir $(@D) -f rtl/macro/gy_macro.f rtl/lint_waivers.vlt $(SESSION_SOURCES) >$(@D).log 2>&1

# ---- Run ----------------------------------------------------------------------
SESSION_LARGE := $(addprefix session-large-,$(SESSION_TESTS))
SESSION_SMALL := $(addprefix session-small-,$(SESSION_TESTS))
SESSION_RUNS  := $(SESSION_LARGE) $(SESSION_SMALL)

.PHONY: test-session $(SESSION_RUNS)
test-session: $(SESSION_RUNS)

$(SESSION_RUNS): session-%:
	@size=$(word 1,$(subst -, ,$*)); name=$(patsubst $(word 1,$(subst -, ,$*))-%,%,$*); \
	$(BUILD_DIR)/unit/session_$$size/Vtb_gy_session +test=$$name \
	  >$(BUILD_DIR)/unit/session_$$size.$$name.log 2>&1; \
	grep -E "^(PASS|FAIL)" $(BUILD_DIR)/unit/session_$$size.$$name.log | sed "s/^/[$$size] /" ; \
	grep -q "^PASS" $(BUILD_DIR)/unit/session_$$size.$$name.log

$(SESSION_LARGE): $(BUILD_DIR)/unit/session_large/Vtb_gy_session
$(SESSION_SMALL): $(BUILD_DIR)/unit/session_small/Vtb_gy_session

UNIT_TESTS += test-session
