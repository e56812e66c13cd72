# Forced lane faults, group test signature and sweep time at the top level

TEST_TARGETS += test-faults

FAULT_BUILD := $(BUILD)/faults
FAULT_JOBS  ?= 4

.PHONY: test-faults

# Run the fault cases on the top-level testbench that test-top also runs
test-faults: tb-top-build
	@rm -rf $(FAULT_BUILD)/cases $(FAULT_BUILD)/logs
	@mkdir -p $(FAULT_BUILD) $(RESULTS)
	@if [ -x $(TB_TOP_SIM) ]; then \
		$(PYTHON) dv/tb/run_cases.py --sim $(TB_TOP_SIM) --tests dv/tb/fault_tests.txt \
			--cases $(FAULT_BUILD)/cases \
			--generator "$(PYTHON) dv/model/gen_fault_cases.py --out {out} --suite {suite}" \
			--logs $(FAULT_BUILD)/logs --results $(RESULTS)/test-faults.txt \
			--timeout 600 --jobs $(FAULT_JOBS); \
	else \
		echo "FAIL faults_build see $(TB_BUILD)/top/build.log" > $(RESULTS)/test-faults.txt; \
		exit 1; \
	fi
