# =============================================================================
# test.mk : gy_frame random testbench and reference deframer
# =============================================================================

FRAME_TESTS     := frame_random_1 frame_random_2 frame_random_3 frame_random_4 \
                   frame_split_prefix frame_three_ends frame_heartbeat_flood \
                   frame_fifo_full_kill frame_kill_framing_error frame_commit_mark \
                   frame_session_records frame_reset_mid \
                   frame_error_split_length frame_replay frame_replay_bytes \
                   frame_replay_ahead frame_cut frame_stamp_late
FRAME_SMALL     := frame_small_random_5 frame_small_random_6
FRAME_DIR       := $(BUILD_DIR)/dv_unit_frame
FRAME_SIM       := $(FRAME_DIR)/tb_frame
FRAME_SIM_SMALL := $(FRAME_DIR)/tb_frame_small
FRAME_SEED      ?= 7
FRAME_VLT       := dv/unit/frame/tb_frame.vlt
FRAME_SOURCES   := $(shell sed -e 's|//.*||' $(MACRO_F)) \
                   rtl/gy_pkg.sv rtl/gy_frame_pkg.sv rtl/gy_ram_1r1w.sv rtl/gy_ram_1r1w_chk.sv \
                   rtl/gy_ram_1p.sv rtl/gy_ram_1p_chk.sv rtl/gy_fifo.sv rtl/gy_fifo_chk.sv \
                   rtl/gy_frame_pre.sv rtl/gy_frame_chain.sv rtl/gy_frame_rec.sv rtl/gy_frame.sv \
                   rtl/chk/gy_frame_chk.sv dv/unit/frame/tb_frame_ref.sv dv/unit/frame/tb_frame.sv

TEST_TARGETS += $(FRAME_TESTS) $(FRAME_SMALL)

# ---- Build, 64 sessions and the small build's 8 -----------------------------
# A failed build leaves no simulator, so every test on it fails.
$(FRAME_SIM): $(FRAME_SOURCES) $(FRAME_VLT) dv/unit/frame/test.mk
	@mkdir -p $(FRAME_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_frame \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) -Mdir $(FRAME_DIR)/obj \
	  $(WAIVERS) $(FRAME_VLT) $(FRAME_SOURCES) > $(FRAME_DIR)/build.log 2>&1 \
	  && cp $(FRAME_DIR)/obj/Vtb_frame $@ \
	  || echo "FAIL: dv/unit/frame build, see $(FRAME_DIR)/build.log"

$(FRAME_SIM_SMALL): $(FRAME_SOURCES) $(FRAME_VLT) dv/unit/frame/test.mk
	@mkdir -p $(FRAME_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_frame -GSESSIONS=8 \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) -Mdir $(FRAME_DIR)/obj_small \
	  $(WAIVERS) $(FRAME_VLT) $(FRAME_SOURCES) > $(FRAME_DIR)/build_small.log 2>&1 \
	  && cp $(FRAME_DIR)/obj_small/Vtb_frame $@ \
	  || echo "FAIL: dv/unit/frame small build, see $(FRAME_DIR)/build_small.log"

# ---- Run ----------------------------------------------------------------------
# Random tests take their seed from the name, the others use seed 1.
$(FRAME_TESTS): $(FRAME_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(FRAME_SIM) +test=$@ +seed=1 \
	  +verilator+rand+reset+2 +verilator+seed+$(FRAME_SEED)

$(FRAME_SMALL): $(FRAME_SIM_SMALL)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(FRAME_SIM_SMALL) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(FRAME_SEED)
