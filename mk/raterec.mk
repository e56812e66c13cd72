# LLR intake and rate recovery

LINT_TOPS    += sx_llr_intake sx_rate_recovery
TEST_TARGETS += test-raterec

RATEREC_BUILD := $(BUILD)/raterec
RATEREC_FILES := -f rtl/common/common.f -f rtl/common/common_chk.f \
	-f rtl/intake/intake.f -f rtl/intake/intake_chk.f \
	-f rtl/raterec/raterec.f -f rtl/raterec/raterec_chk.f
RATEREC_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -j 0 --build-jobs 0

.PHONY: test-raterec
test-raterec:
	@mkdir -p $(RATEREC_BUILD) $(RESULTS)
	@echo "test-raterec: building the intake and rate recovery testbench"
	@$(VERILATOR) $(RATEREC_SIM_FLAGS) -Mdir $(RATEREC_BUILD)/obj -o sim $(RATEREC_FILES) \
		dv/unit/raterec/sx_raterec_tb.sv --top-module sx_raterec_tb \
		> $(RATEREC_BUILD)/build.log 2>&1 \
		|| (tail -30 $(RATEREC_BUILD)/build.log; echo "FAIL build" > $(RESULTS)/test-raterec.txt; exit 1)
	@echo "test-raterec: running the cases"
	@$(PYTHON) dv/unit/raterec/run_raterec.py --sim $(RATEREC_BUILD)/obj/sim \
		--build $(RATEREC_BUILD) --results $(RESULTS)/test-raterec.txt --jobs 2
