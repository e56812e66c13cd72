# Forced lane faults, group test signature and sweep time at the top level

TEST_TARGETS += test-faults

FAULT_JOBS      ?= 4
FAULT_GENERATOR := $(PYTHON) dv/model/gen_fault_cases.py --out {out} --suite {suite}

.PHONY: test-faults

# Run the fault cases on the top-level testbench that test-top also runs
test-faults: tb-top-build
	$(call tb_run,dv/tb/fault_tests.txt,test-faults,600,$(FAULT_GENERATOR),$(FAULT_JOBS))
