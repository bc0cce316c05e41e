# =============================================================================
# formal.mk : proofs of the retransmit rings
# =============================================================================

# A proof passes only when sby ends with status PASS. Any other status, an
# undecided run included, prints no PASS line, so run_test.sh records FAIL.
FORMAL_DIR             ?= $(BUILD_DIR)/formal

sby_run ?= cd $(dir $(1)) && sby -f -d $(abspath $(FORMAL_DIR))/$(2) $(notdir $(1)) $(3) > /dev/null; \
           read -r status rest < $(abspath $(FORMAL_DIR))/$(2)/status; \
           cat $(abspath $(FORMAL_DIR))/$(2)/logfile.txt; \
           if [ "$$status" = PASS ]; then echo "PASS: $(4)"; \
           else echo "FAIL: $(4) sby status $$status"; fi

FORMAL_TARGETS         += formal_rtx
FORMAL_REGRESS_TARGETS += formal_rtx_ring formal_rtx_stage

.PHONY: formal_rtx formal_rtx_ring formal_rtx_stage

formal_rtx:
	@mkdir -p $(FORMAL_DIR)
	@$(RUN_TEST) $@ $(RESULT_DIR) 900 bash -c '$(call sby_run,dv/formal/rtx/rtx.sby,rtx_append64,append64,$@)'

formal_rtx_ring:
	@mkdir -p $(FORMAL_DIR)
	@$(RUN_TEST) $@ $(RESULT_DIR) 7200 bash -c '$(call sby_run,dv/formal/rtx/rtx.sby,rtx_ring64,ring64,$@)'

# The read-back proof starts from preloaded rings and sends no new data.
# The first staged read of the watched byte is in step 17 (cover
# c_stage_read_back). Depth 19 took about 10 minutes of CPU on one core.
formal_rtx_stage:
	@mkdir -p $(FORMAL_DIR)
	@$(RUN_TEST) $@ $(RESULT_DIR) 1200 bash -c '$(call sby_run,dv/formal/rtx/rtx.sby,rtx_stage64,stage64,$@)'
