# Node-processor array

LINT_TOPS    += sx_np_top
TEST_TARGETS += test-np

NP_BUILD := $(BUILD)/np
NP_SEED  := 11
NP_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -j 0 --build-jobs 0 --output-split 4000

NP_SOURCES := rtl/pkg/sx_pkg.sv rtl/gen/sx_bg_tables_pkg.sv rtl/if/sx_np_if.sv \
	rtl/if/sx_lanes_if.sv rtl/if/sx_bank_if.sv rtl/if/sx_repair_if.sv rtl/if/sx_lane_test_if.sv \
	rtl/common/sx_ram_1r1w.sv rtl/common/sx_ram_1rw.sv

.PHONY: test-np
test-np:
	@mkdir -p $(NP_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-np.txt
	@echo "test-np: writing vectors"
	@$(PYTHON) dv/unit/np/np_ref.py --out $(NP_BUILD)/vectors --seed $(NP_SEED) \
		|| (echo "FAIL np_vectors" > $(RESULTS)/test-np.txt; exit 1)
	@echo "test-np: building the testbench"
	@$(VERILATOR) $(NP_SIM_FLAGS) $(UNIT_COVERAGE_FLAGS) -Mdir $(NP_BUILD)/obj -o sim \
		$(NP_SOURCES) -f rtl/np/np.f -f rtl/np/np_chk.f \
		dv/unit/np/sx_np_tb.sv --top-module sx_np_tb > $(NP_BUILD)/build.log 2>&1 \
		|| (tail -30 $(NP_BUILD)/build.log; echo "FAIL np_build" > $(RESULTS)/test-np.txt; exit 1)
	@echo "test-np: running"
	@$(call unit_coverage_list,test-np)
	@$(NP_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(NP_SEED) \
		+vectors=$(NP_BUILD)/vectors $(call unit_coverage_plusarg,test-np) | tee $(NP_BUILD)/run.log
	@grep -E '^(PASS|FAIL) ' $(NP_BUILD)/run.log | sed -E 's/^(PASS|FAIL) ([^ ]+).*/\1 \2/' \
		> $(RESULTS)/test-np.txt || true
	@echo "test-np: running input that the port rules forbid, which the checker must flag"
	@$(PYTHON) dv/unit/np/np_ref.py --out $(NP_BUILD)/rules --seed $(NP_SEED) --set rules \
		|| echo "FAIL np_rule_vectors" >> $(RESULTS)/test-np.txt
	@$(NP_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(NP_SEED) \
		+vectors=$(NP_BUILD)/rules +verilator+coverage+file+$(NP_BUILD)/rules_coverage.dat \
		> $(NP_BUILD)/rules.log 2>&1 || true
	@grep -E 'Assertion failed|^np: .* expected' $(NP_BUILD)/rules.log | head -3 || true
	@if grep -q 'Assertion failed in .*u_sx_np_array_chk\.a_last_write_after_read' $(NP_BUILD)/rules.log \
		&& [ "$$(grep -c 'Assertion failed' $(NP_BUILD)/rules.log)" = 1 ]; then \
		echo "PASS np_rule_last_write_after_read" >> $(RESULTS)/test-np.txt; \
	else echo "FAIL np_rule_last_write_after_read" >> $(RESULTS)/test-np.txt; fi
	@if ! grep -q '^PASS ' $(RESULTS)/test-np.txt || grep -q '^FAIL ' $(RESULTS)/test-np.txt \
		|| grep -qE '%Error|Assertion failed' $(NP_BUILD)/run.log; then \
		grep -qE '%Error|Assertion failed' $(NP_BUILD)/run.log && echo "FAIL np_assertions" >> $(RESULTS)/test-np.txt; \
		grep -q '^PASS \|^FAIL ' $(RESULTS)/test-np.txt || echo "FAIL np_run" >> $(RESULTS)/test-np.txt; \
		exit 1; fi
