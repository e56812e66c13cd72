# Front-end shift-add multiplier

TEST_TARGETS += test-front-multiplier

FRONT_MULT_BUILD := $(BUILD)/front_multiplier
FRONT_MULT_SEED  := 3
FRONT_MULT_FILES := rtl/front/sx_front_multiplier.sv rtl/front/sx_front_multiplier_chk.sv \
	dv/unit/front/sx_front_multiplier_tb.sv
FRONT_MULT_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -j 0 --build-jobs 0
FRONT_MULT_RESULT := $(RESULTS)/test-front-multiplier.txt

.PHONY: test-front-multiplier
test-front-multiplier:
	@mkdir -p $(FRONT_MULT_BUILD) $(RESULTS)
	@rm -f $(FRONT_MULT_RESULT)
	@echo "test-front-multiplier: building the multiplier testbench"
	@$(VERILATOR) $(FRONT_MULT_FLAGS) -Mdir $(FRONT_MULT_BUILD)/obj -o sim $(FRONT_MULT_FILES) \
		--top-module sx_front_multiplier_tb > $(FRONT_MULT_BUILD)/build.log 2>&1 \
		|| (tail -30 $(FRONT_MULT_BUILD)/build.log; \
			echo "FAIL front_multiplier_build" > $(FRONT_MULT_RESULT); exit 1)
	@echo "test-front-multiplier: running the products"
	@$(FRONT_MULT_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(FRONT_MULT_SEED) \
		> $(FRONT_MULT_BUILD)/run.log 2>&1; \
		status=$$?; grep -v '^- ' $(FRONT_MULT_BUILD)/run.log | grep -vE '^(PASS|FAIL) '; \
		if [ $$status -ne 0 ]; then echo "test-front-multiplier: simulation exited with $$status"; fi
	@grep -E '^(PASS|FAIL) ' $(FRONT_MULT_BUILD)/run.log > $(FRONT_MULT_RESULT) \
		|| echo "FAIL front_multiplier_run" > $(FRONT_MULT_RESULT)
	@if grep -qE '%Error|Assertion failed' $(FRONT_MULT_BUILD)/run.log; then \
		grep -E '%Error|Assertion failed' $(FRONT_MULT_BUILD)/run.log | head -5; \
		echo "FAIL front_multiplier_assertions" >> $(FRONT_MULT_RESULT); \
	else \
		echo "PASS front_multiplier_assertions" >> $(FRONT_MULT_RESULT); \
	fi
	@cat $(FRONT_MULT_RESULT)
	@echo "test-front-multiplier: $$(grep -c '^PASS' $(FRONT_MULT_RESULT)) passed, $$(grep -c '^FAIL' $(FRONT_MULT_RESULT)) failed"
	@! grep -q '^FAIL' $(FRONT_MULT_RESULT)
