# Forced lane faults, group test signature and sweep time at the top level

TEST_TARGETS += test-faults

FAULT_BUILD := $(BUILD)/faults
FAULT_JOBS  ?= 2

.PHONY: test-faults

test-faults:
	@rm -rf $(FAULT_BUILD)/cases $(FAULT_BUILD)/logs
	@mkdir -p $(FAULT_BUILD) $(RESULTS)
	@echo "test-faults: building sx_tb_top with the fault injector on $(TB_TOP_F)"
	@if $(VERILATOR) $(TB_TOP_FLAGS) -Mdir $(FAULT_BUILD)/obj -o sim -f $(TB_TOP_F) $(TB_CHK_F) \
		-f dv/tb/tb.f --top-module sx_tb_top > $(FAULT_BUILD)/build.log 2>&1; then \
		$(PYTHON) dv/tb/run_cases.py --sim $(FAULT_BUILD)/obj/sim --tests dv/tb/fault_tests.txt \
			--cases $(FAULT_BUILD)/cases \
			--generator "$(PYTHON) dv/model/gen_fault_cases.py --out {out} --suite {suite}" \
			--logs $(FAULT_BUILD)/logs --results $(RESULTS)/test-faults.txt \
			--timeout 600 --jobs $(FAULT_JOBS); \
	else \
		tail -20 $(FAULT_BUILD)/build.log; \
		echo "FAIL faults_build see $(FAULT_BUILD)/build.log" > $(RESULTS)/test-faults.txt; \
		exit 1; \
	fi
