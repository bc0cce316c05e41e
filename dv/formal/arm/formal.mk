# =============================================================================
# formal.mk : proof of the arm-to-wire bound
# =============================================================================

# A proof passes only when sby ends with status PASS. Any other status, an
# undecided run included, prints no PASS line, so run_test.sh records FAIL.
FORMAL_DIR             ?= $(BUILD_DIR)/formal

sby_run ?= cd $(dir $(1)) && sby -f -d $(abspath $(FORMAL_DIR))/$(2) $(notdir $(1)) $(3) > /dev/null; \
           read -r status rest < $(abspath $(FORMAL_DIR))/$(2)/status; \
           cat $(abspath $(FORMAL_DIR))/$(2)/logfile.txt; \
           if [ "$$status" = PASS ]; then echo "PASS: $(4)"; \
           else echo "FAIL: $(4) sby status $$status"; fi

FORMAL_TARGETS         += formal_arm
FORMAL_REGRESS_TARGETS += formal_arm_deep

.PHONY: formal_arm formal_arm_deep

formal_arm:
	@mkdir -p $(FORMAL_DIR)
	@$(RUN_TEST) $@ $(RESULT_DIR) 900 bash -c '$(call sby_run,dv/formal/arm/arm.sby,arm_bmc,bmc,$@)'

formal_arm_deep:
	@mkdir -p $(FORMAL_DIR)
	@$(RUN_TEST) $@ $(RESULT_DIR) 7200 bash -c '$(call sby_run,dv/formal/arm/arm.sby,arm_deep,deep,$@)'
