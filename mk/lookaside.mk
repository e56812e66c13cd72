# Lookaside edge: ring reader, LLR reader and result writer

TEST_TARGETS += test-lookaside

LOOKASIDE_BUILD := $(BUILD)/lookaside
LOOKASIDE_SEED  := 7
LOOKASIDE_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0 -MAKEFLAGS OPT_FAST=-O1
LOOKASIDE_FILES := -f rtl/common/common.f -f rtl/common/common_chk.f rtl/gen/sx_regs_pkg.sv \
	rtl/front/sx_front_ring_regs.sv rtl/front/sx_front_ring.sv rtl/intake/sx_intake_dma.sv \
	rtl/out/sx_out_dma.sv rtl/top/sx_host_arbiter.sv -f rtl/top/lookaside_chk.f \
	dv/unit/lookaside/sx_la_host_mem.sv dv/unit/lookaside/sx_la_core_standin.sv \
	dv/unit/lookaside/sx_lookaside_tb.sv

.PHONY: test-lookaside
test-lookaside:
	@mkdir -p $(LOOKASIDE_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-lookaside.txt
	@echo "test-lookaside: building the testbench"
	@$(VERILATOR) $(LOOKASIDE_SIM_FLAGS) -Mdir $(LOOKASIDE_BUILD)/obj -o sim $(LOOKASIDE_FILES) \
		--top-module sx_lookaside_tb > $(LOOKASIDE_BUILD)/build.log 2>&1 \
		|| (tail -30 $(LOOKASIDE_BUILD)/build.log; \
			echo "FAIL lookaside_build" > $(RESULTS)/test-lookaside.txt; exit 1)
	@echo "test-lookaside: running"
	@$(LOOKASIDE_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(LOOKASIDE_SEED) \
		> $(LOOKASIDE_BUILD)/run.log 2>&1; status=$$?; cat $(LOOKASIDE_BUILD)/run.log; \
		grep -E '^(PASS|FAIL) ' $(LOOKASIDE_BUILD)/run.log > $(RESULTS)/test-lookaside.txt; \
		if [ $$status -ne 0 ]; then echo "FAIL lookaside_exit $$status" >> $(RESULTS)/test-lookaside.txt; fi; \
		if grep -qE '%Error|Assertion failed' $(LOOKASIDE_BUILD)/run.log; then \
			echo "FAIL lookaside_assertions" >> $(RESULTS)/test-lookaside.txt; fi; \
		if ! grep -qE '^\[[0-9]+\] done' $(LOOKASIDE_BUILD)/run.log; then \
			echo "FAIL lookaside_incomplete" >> $(RESULTS)/test-lookaside.txt; fi
	@! grep -q '^FAIL' $(RESULTS)/test-lookaside.txt
