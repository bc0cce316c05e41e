# =============================================================================
# test.mk : RAM wrapper, FIFO and reset synchronizer tests
# =============================================================================

RAM_TESTS     := ram_1p_flop ram_1p_macro ram_1r1w_flop ram_1r1w_macro \
                 fifo_plain_flop fifo_plain_ram fifo_commit_flop fifo_commit_ram \
                 rst_sync
RAM_DIR       := $(BUILD_DIR)/dv_ram
RAM_SIM       := $(RAM_DIR)/tb_ram
RAM_SEED      ?= 11
RAM_SOURCES   := $(shell sed -e 's|//.*||' $(MACRO_F)) \
                 rtl/gy_pkg.sv \
                 rtl/gy_ram_1p.sv rtl/gy_ram_1r1w.sv rtl/gy_fifo.sv rtl/gy_rst_sync.sv \
                 rtl/gy_ram_1p_chk.sv rtl/gy_ram_1r1w_chk.sv rtl/gy_fifo_chk.sv \
                 dv/ram/tb_ram_1p_check.sv dv/ram/tb_ram_1r1w_check.sv \
                 dv/ram/tb_fifo_check.sv dv/ram/tb_rst_sync_check.sv dv/ram/tb_ram.sv

TEST_TARGETS  += $(RAM_TESTS)

# A failed build leaves no simulator, so every test of the fragment fails.
$(RAM_SIM): $(RAM_SOURCES) dv/ram/tb_ram.vlt dv/ram/test.mk
	@mkdir -p $(RAM_DIR)
	@rm -f $@
	@$(VERILATOR) --binary --timing --assert -Wall --top-module tb_ram \
	  --x-assign unique --x-initial unique --build-jobs 2 $(COV_FLAGS) $(UNIT_OPT) -Mdir $(RAM_DIR)/obj \
	  $(WAIVERS) dv/ram/tb_ram.vlt $(RAM_SOURCES) > $(RAM_DIR)/build.log 2>&1 \
	  && cp $(RAM_DIR)/obj/Vtb_ram $@ \
	  || echo "FAIL: dv/ram build, see $(RAM_DIR)/build.log"

$(RAM_TESTS): $(RAM_SIM)
	@$(RUN_TEST) $@ $(RESULT_DIR) 300 $(RAM_SIM) +test=$@ \
	  +verilator+rand+reset+2 +verilator+seed+$(RAM_SEED)
