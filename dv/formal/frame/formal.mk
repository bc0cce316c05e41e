# =============================================================================
# formal.mk : gy_frame proofs at two sessions
# =============================================================================

FRAME_FV_DIR     := $(BUILD_DIR)/formal
FRAME_FV_SBY     := dv/formal/frame/frame.sby
FRAME_FV_SOURCES := $(FRAME_FV_SBY) dv/formal/frame/fv_frame.sv dv/formal/frame/files.f \
                    rtl/gy_pkg.sv rtl/gy_frame_pkg.sv rtl/gy_ram_1r1w.sv rtl/gy_fifo.sv \
                    rtl/gy_frame_pre.sv rtl/gy_frame_chain.sv rtl/gy_frame_rec.sv \
                    rtl/gy_frame.sv rtl/chk/gy_frame_chk.sv

# Proof name, sby task and time limit in seconds
FRAME_FV_CI      := formal_frame formal_frame_records formal_frame_drain_verdict
FRAME_FV_REGRESS := formal_frame_records_deep formal_frame_replay

frame_fv_task_formal_frame               := prove
frame_fv_task_formal_frame_records       := records
frame_fv_task_formal_frame_records_deep  := records_deep
frame_fv_task_formal_frame_replay        := replay
frame_fv_task_formal_frame_drain_verdict := drain_verdict

frame_fv_time_formal_frame               := 1500
frame_fv_time_formal_frame_records       := 600
frame_fv_time_formal_frame_records_deep  := 3600
frame_fv_time_formal_frame_replay        := 1800
frame_fv_time_formal_frame_drain_verdict := 1500

FORMAL_TARGETS         += $(FRAME_FV_CI)
FORMAL_REGRESS_TARGETS += $(FRAME_FV_REGRESS)

.PHONY: $(FRAME_FV_REGRESS)

# A proof passes only when sby writes PASS to its status file
$(FRAME_FV_CI) $(FRAME_FV_REGRESS): $(FRAME_FV_SOURCES)
	@mkdir -p $(FRAME_FV_DIR)
	@$(RUN_TEST) $@ $(RESULT_DIR) $(frame_fv_time_$@) bash -c \
	  'sby -f -d $(FRAME_FV_DIR)/$@ $(FRAME_FV_SBY) $(frame_fv_task_$@); \
	   grep -q "^PASS" $(FRAME_FV_DIR)/$@/status && echo "PASS: $@"'
