# HARQ combiner and soft-buffer DMA

LINT_TOPS    += sx_harq_combiner
TEST_TARGETS += test-harq

HARQ_BUILD := $(BUILD)/harq
HARQ_CASES := $(HARQ_BUILD)/cases
HARQ_SEED  := 5
HARQ_FILES := -f rtl/common/common.f -f rtl/harq/harq.f -f rtl/common/common_chk.f \
	-f rtl/harq/harq_chk.f dv/unit/harq/sx_harq_tb.sv

HARQ_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0 -MAKEFLAGS OPT_FAST=-O1

.PHONY: test-harq
test-harq:
	@mkdir -p $(HARQ_BUILD) $(RESULTS)
	@echo "test-harq: writing the cases"
	@$(PYTHON) dv/unit/harq/harq_cases.py --out $(HARQ_CASES) \
		|| (echo "FAIL case_generation" > $(RESULTS)/test-harq.txt; exit 1)
	@echo "test-harq: building the testbench"
	@$(VERILATOR) $(HARQ_SIM_FLAGS) -Mdir $(HARQ_BUILD)/obj -o sim $(HARQ_FILES) \
		--top-module sx_harq_tb > $(HARQ_BUILD)/build.log 2>&1 \
		|| (tail -30 $(HARQ_BUILD)/build.log; echo "FAIL build" > $(RESULTS)/test-harq.txt; exit 1)
	@dv/unit/harq/run_cases.sh $(HARQ_BUILD)/obj/sim $(HARQ_CASES) $(HARQ_SEED) \
		$$($(PYTHON) dv/unit/harq/harq_cases.py --out $(HARQ_CASES) --list)
	@$(PYTHON) dv/unit/harq/harq_check.py --cases $(HARQ_CASES) \
		--names "$$($(PYTHON) dv/unit/harq/harq_cases.py --out $(HARQ_CASES) --list)" \
		--results $(RESULTS)/test-harq.txt --known dv/known_issues.txt --target test-harq
