# Iteration time of the sequencer on every active-row set of the grid

TEST_TARGETS += test-seq-grid

SEQ_GRID_BUILD := $(BUILD)/seq_grid
SEQ_GRID_SEED  := 13

.PHONY: test-seq-grid
test-seq-grid:
	@mkdir -p $(SEQ_GRID_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-seq-grid.txt $(SEQ_GRID_BUILD)/trace.txt
	@echo "test-seq-grid: writing one code block per active-row set of the grid"
	@$(PYTHON) dv/unit/seq/seq_grid_cases.py --out $(SEQ_GRID_BUILD)/blocks --seed $(SEQ_GRID_SEED) \
		|| (echo "FAIL seq_grid_cases" > $(RESULTS)/test-seq-grid.txt; exit 1)
	@echo "test-seq-grid: building the sequencer testbench"
	@$(VERILATOR) $(SEQ_SIM_FLAGS) -Mdir $(SEQ_GRID_BUILD)/obj -o sim $(SEQ_FILES) \
		dv/unit/seq/sx_seq_tb.sv --top-module sx_seq_tb > $(SEQ_GRID_BUILD)/build.log 2>&1 \
		|| (tail -30 $(SEQ_GRID_BUILD)/build.log; \
			echo "FAIL seq_grid_build" > $(RESULTS)/test-seq-grid.txt; exit 1)
	@echo "test-seq-grid: running the code blocks"
	@$(SEQ_GRID_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(SEQ_GRID_SEED) \
		+blocks=$(SEQ_GRID_BUILD)/blocks +trace=$(SEQ_GRID_BUILD)/trace.txt \
		> $(SEQ_GRID_BUILD)/run.log 2>&1; \
		status=$$?; grep -v '^- ' $(SEQ_GRID_BUILD)/run.log; \
		if [ $$status -ne 0 ]; then echo "test-seq-grid: simulation exited with $$status"; fi
	@echo "test-seq-grid: checking the operation stream and the iteration time"
	@status=0; \
	$(PYTHON) dv/unit/seq/seq_check.py --blocks $(SEQ_GRID_BUILD)/blocks \
		--trace $(SEQ_GRID_BUILD)/trace.txt --results $(RESULTS)/test-seq-grid.txt || status=1; \
	if [ ! -s $(RESULTS)/test-seq-grid.txt ]; then echo "FAIL seq_grid_check" > $(RESULTS)/test-seq-grid.txt; fi; \
	if grep -qE '%Error|Assertion failed' $(SEQ_GRID_BUILD)/run.log; then \
		grep -E '%Error|Assertion failed' $(SEQ_GRID_BUILD)/run.log | head -5; \
		echo "FAIL seq_grid_assertions" >> $(RESULTS)/test-seq-grid.txt; status=1; \
	else \
		echo "PASS seq_grid_assertions" >> $(RESULTS)/test-seq-grid.txt; \
	fi; \
	exit $$status
