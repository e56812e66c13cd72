# Mutant table of deliberate test bugs

TEST_TARGETS += test-mutants

MUTANTS_BUILD  := $(BUILD)/mutants
MUTANTS_TABLE  := dv/mutants/table.csv
MUTANT_IDS     ?= all
MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 900

# make test names its results folder and targets here, so that the baseline
# of a unit target it runs anyway is read from its result instead of run again
MUTANT_BASELINE_RESULTS ?=
MUTANT_BASELINE_TARGETS ?=

.PHONY: mutants-draw mutants test-mutants
mutants-draw:
	@mkdir -p $(MUTANTS_BUILD)
	@$(PYTHON) scripts/mutants.py draw --table $(MUTANTS_TABLE) --build $(MUTANTS_BUILD)

# Baseline on an unchanged copy, then every row against its own test
mutants:
	@mkdir -p $(MUTANTS_BUILD) $(RESULTS)
	@$(PYTHON) scripts/mutants.py run --table $(MUTANTS_TABLE) --build $(MUTANTS_BUILD) \
		--results $(RESULTS)/test-mutants.txt --ids "$(MUTANT_IDS)" \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
		--baseline-results "$(MUTANT_BASELINE_RESULTS)" --baseline-targets "$(MUTANT_BASELINE_TARGETS)"

# Run the table as part of make test; survivors listed as known issues do not fail it
test-mutants: mutants
