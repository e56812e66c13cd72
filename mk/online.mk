# Online test and repair

LINT_TOPS    += sx_online_test
TEST_TARGETS += test-online

ONLINE_BUILD := $(BUILD)/online
ONLINE_SEED  := 7
ONLINE_FILES := -f rtl/common/common.f -f rtl/gen/gen.f -f rtl/test/test.f \
	-f rtl/common/common_chk.f -f rtl/test/test_chk.f dv/unit/online/sx_online_tb.sv

ONLINE_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0

.PHONY: test-online
test-online:
	@mkdir -p $(ONLINE_BUILD)/vectors $(RESULTS)
	@rm -f $(RESULTS)/test-online.txt
	@echo "test-online: checking the stored program and writing the array responses"
	@$(PYTHON) scripts/gen_sweep.py --package $(ONLINE_BUILD)/sx_sweep_pkg.sv \
		--responses $(ONLINE_BUILD)/vectors/responses.hex \
		--beats $(ONLINE_BUILD)/vectors/beats.hex \
		--leg-responses $(ONLINE_BUILD)/vectors/leg_responses.hex \
		--leg-vectors $(ONLINE_BUILD)/vectors/leg_vectors.hex \
		|| (echo "FAIL online_vectors" > $(RESULTS)/test-online.txt; exit 1)
	@cmp -s $(ONLINE_BUILD)/sx_sweep_pkg.sv rtl/gen/sx_sweep_pkg.sv \
		|| (echo "FAIL online_package_stale" > $(RESULTS)/test-online.txt; \
		echo "test-online: rtl/gen/sx_sweep_pkg.sv differs from scripts/gen_sweep.py"; exit 1)
	@echo "test-online: building the testbench"
	@$(VERILATOR) $(ONLINE_SIM_FLAGS) -Mdir $(ONLINE_BUILD)/obj -o sim $(ONLINE_FILES) \
		--top-module sx_online_tb > $(ONLINE_BUILD)/build.log 2>&1 \
		|| (tail -30 $(ONLINE_BUILD)/build.log; echo "FAIL online_build" > $(RESULTS)/test-online.txt; exit 1)
	@echo "test-online: running"
	@$(ONLINE_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(ONLINE_SEED) \
		+vectors=$(ONLINE_BUILD)/vectors > $(ONLINE_BUILD)/run.log 2>&1; \
		status=$$?; cat $(ONLINE_BUILD)/run.log; \
		grep -E '^(PASS|FAIL) ' $(ONLINE_BUILD)/run.log | sed -E 's/^(PASS|FAIL) ([^ ]+).*/\1 \2/' \
			> $(RESULTS)/test-online.txt; \
		if [ $$status -ne 0 ]; then echo "FAIL online_run" >> $(RESULTS)/test-online.txt; fi; \
		if grep -qE '%Error|Assertion failed' $(ONLINE_BUILD)/run.log; then \
			echo "FAIL online_assertions" >> $(RESULTS)/test-online.txt; fi; \
		grep -q '^online: ' $(ONLINE_BUILD)/run.log || echo "FAIL online_incomplete" >> $(RESULTS)/test-online.txt; \
		grep -q '^PASS ' $(RESULTS)/test-online.txt || echo "FAIL online_no_cases" >> $(RESULTS)/test-online.txt; \
		! grep -q '^FAIL ' $(RESULTS)/test-online.txt
