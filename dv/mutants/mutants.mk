# =============================================================================
# mutants.mk : run the mutant table against the unit tests
# =============================================================================

# Every row of dv/mutants/table.tsv whose unit is listed in units.txt is
# applied to its own copy of the tree under MUTANT_DIR and run against the
# row's tests. The target is not part of test.
MUTANT_DIR   := $(BUILD_DIR)/mutants
MUTANT_UNITS := dv/mutants/units.txt
MUTANT_LIMIT ?= 900
MUTANT_JOBS  ?= 2

.PHONY: mutants

mutants:
	@$(PYTHON) scripts/mutants.py run --units $(MUTANT_UNITS) --work $(MUTANT_DIR) \
	  --limit $(MUTANT_LIMIT) --jobs $(MUTANT_JOBS) --verilator "$(VERILATOR)" --python "$(PYTHON)"
