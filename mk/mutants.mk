# Mutant table of deliberate test bugs, run outside make test

MUTANTS_BUILD  := $(BUILD)/mutants
MUTANTS_TABLE  := dv/mutants/table.csv
MUTANT_IDS     ?= all
MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 900

.PHONY: mutants-draw mutants
mutants-draw:
	@mkdir -p $(MUTANTS_BUILD)
	@$(PYTHON) scripts/mutants.py draw --table $(MUTANTS_TABLE) --build $(MUTANTS_BUILD)

# Baseline on an unchanged copy, then every row against its own test
mutants:
	@mkdir -p $(MUTANTS_BUILD) $(RESULTS)
	@$(PYTHON) scripts/mutants.py run --table $(MUTANTS_TABLE) --build $(MUTANTS_BUILD) \
		--results $(RESULTS)/test-mutants.txt --ids "$(MUTANT_IDS)" \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
