# Mutant table (outside CI)

MUTANTS_BUILD  := $(BUILD)/mutants
MUTANTS_TABLE  := dv/mutants/table.csv
MUTANT_IDS     ?= all
MUTANT_JOBS    ?= 3
MUTANT_TIMEOUT ?= 1800

.PHONY: mutants-draw mutants
mutants-draw:
	@mkdir -p $(MUTANTS_BUILD)
	@$(PYTHON) scripts/mutants.py draw --table $(MUTANTS_TABLE) --build $(MUTANTS_BUILD)

mutants:
	@mkdir -p $(MUTANTS_BUILD) $(RESULTS)
	@$(PYTHON) scripts/mutants.py run --table $(MUTANTS_TABLE) --build $(MUTANTS_BUILD) \
		--results $(RESULTS)/test-mutants.txt --ids "$(MUTANT_IDS)" \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
