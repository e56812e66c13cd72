# Code-block LLR store

LINT_TOPS    += sx_llr_store
TEST_TARGETS += test-store

STORE_BUILD := $(BUILD)/store
STORE_SEED  := 3
STORE_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0 -MAKEFLAGS OPT_FAST=-O1
STORE_FILES := -f rtl/common/common.f -f rtl/common/common_chk.f -f rtl/gen/gen.f \
	-f rtl/store/store.f -f rtl/store/store_chk.f dv/unit/store/sx_store_tb.sv

.PHONY: test-store
test-store:
	@mkdir -p $(STORE_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-store.txt
	@echo "test-store: writing vectors"
	@$(PYTHON) dv/unit/store/store_ref.py --out $(STORE_BUILD)/vectors --seed $(STORE_SEED) \
		|| (echo "FAIL store_vectors" > $(RESULTS)/test-store.txt; exit 1)
	@echo "test-store: building the testbench"
	@$(VERILATOR) $(STORE_SIM_FLAGS) -Mdir $(STORE_BUILD)/obj -o sim $(STORE_FILES) \
		--top-module sx_store_tb > $(STORE_BUILD)/build.log 2>&1 \
		|| (tail -30 $(STORE_BUILD)/build.log; echo "FAIL store_build" > $(RESULTS)/test-store.txt; exit 1)
	@echo "test-store: running"
	@$(STORE_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(STORE_SEED) \
		+vectors=$(STORE_BUILD)/vectors > $(STORE_BUILD)/run.log 2>&1; \
		status=$$?; cat $(STORE_BUILD)/run.log; \
		$(PYTHON) dv/unit/store/collect.py --log $(STORE_BUILD)/run.log --status $$status \
		--cases $(STORE_BUILD)/vectors/cases.txt \
		--extra "double_buffering same_cycle_forwarding bank_waiting test_row" \
		--results $(RESULTS)/test-store.txt
