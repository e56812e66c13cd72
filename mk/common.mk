# Shared building blocks

LINT_TOPS    += sx_fifo sx_ram_1r1w sx_ram_1rw
TEST_TARGETS += test-common

COMMON_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -j 0 --build-jobs 0

.PHONY: test-common
test-common:
	@mkdir -p $(BUILD)/common $(RESULTS)
	@echo "test-common: building the FIFO test"
	@$(VERILATOR) $(COMMON_SIM_FLAGS) -Mdir $(BUILD)/common/obj -o sim \
		-f rtl/common/common.f -f rtl/common/common_chk.f dv/unit/common/sx_fifo_tb.sv \
		--top-module sx_fifo_tb > $(BUILD)/common/build.log 2>&1 \
		|| (tail -30 $(BUILD)/common/build.log; echo "FAIL fifo_random" > $(RESULTS)/test-common.txt; exit 1)
	@$(BUILD)/common/obj/sim +verilator+rand+reset+2 +verilator+seed+7 | tee $(BUILD)/common/run.log
	@grep -E '^(PASS|FAIL) ' $(BUILD)/common/run.log > $(RESULTS)/test-common.txt || echo "FAIL fifo_random" > $(RESULTS)/test-common.txt
	@! grep -q '^FAIL' $(RESULTS)/test-common.txt

# Every Verilator build compiles through an object cache in the build folder,
# so that a build whose C++ file and headers are unchanged (the Verilator
# runtime, or the same testbench built by two targets or in a mutant copy)
# reuses the object. The mutant copies inherit the folder from the environment.
export OBJCACHE_DIR ?= $(abspath $(BUILD))/objcache
export OBJCACHE     := $(PYTHON) $(abspath scripts/objcache.py)
