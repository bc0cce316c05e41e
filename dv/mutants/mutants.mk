# =============================================================================
# mutants.mk : mutant table rows against their unit tests
# =============================================================================

MUTANT_DIR    := $(BUILD_DIR)/mutants
MUTANT_SCRIPT := scripts/mutants.sh

# Rows to run as ROW:TEST, from the table and units.txt
MUTANT_PAIRS := $(shell $(MUTANT_SCRIPT) rows)
MUTANT_ROWS  := $(foreach pair,$(MUTANT_PAIRS),$(firstword $(subst :, ,$(pair))))

# Rows kept as equivalent and the read_slang arguments of their proof
MUTANT_EQUIV := M28
equiv_args_M28 := -G SESSIONS=2 -G PORTS=1

.PHONY: mutants $(addprefix mutant-,$(MUTANT_ROWS)) $(addprefix mutant-equiv-,$(MUTANT_EQUIV))

mutants: $(addprefix mutant-,$(MUTANT_ROWS)) $(addprefix mutant-equiv-,$(MUTANT_EQUIV))
	@$(MUTANT_SCRIPT) summary $(MUTANT_DIR)

# A row runs after its test has passed on the unchanged tree, and its copy
# builds only that test's simulator.
$(foreach pair,$(MUTANT_PAIRS),$(eval mutant-$(subst :,: ,$(pair))))

$(addprefix mutant-,$(MUTANT_ROWS)): mutant-%:
	+@VERILATOR="$(VERILATOR)" PYTHON="$(PYTHON)" $(MUTANT_SCRIPT) run $* $(MUTANT_DIR) $(RESULT_DIR)

$(addprefix mutant-equiv-,$(MUTANT_EQUIV)): mutant-equiv-%:
	@$(MUTANT_SCRIPT) equiv $* $(MUTANT_DIR) $(equiv_args_$*)
