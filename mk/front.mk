# Job front end

LINT_TOPS    += sx_job_front
TEST_TARGETS += test-front

FRONT_BUILD := $(BUILD)/front
FRONT_GEN_F := $(if $(wildcard rtl/gen/gen.f),-f rtl/gen/gen.f,rtl/gen/sx_lift_pkg.sv rtl/gen/sx_regs_pkg.sv)
FRONT_RTL := -f rtl/common/common.f $(FRONT_GEN_F) -f rtl/front/front.f \
	-f rtl/common/common_chk.f -f rtl/front/front_chk.f
FRONT_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0
# The front-end testbench compiles to large coroutines; without C++
# optimization it builds in half the time and still runs in seconds.
FRONT_TB_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
FRONT_TB := dv/unit/front/sx_front_tb_pkg.sv dv/unit/front/sx_front_tb_consumer.sv \
	dv/unit/front/sx_job_front_tb.sv

.PHONY: test-front
test-front:
	@mkdir -p $(FRONT_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-front.txt $(FRONT_BUILD)/calc.txt $(FRONT_BUILD)/front.txt
	@echo "test-front: building the calculator and front-end testbenches"
	@( $(VERILATOR) $(FRONT_SIM_FLAGS) -Mdir $(FRONT_BUILD)/calc_obj -o sim $(FRONT_RTL) \
		dv/unit/front/sx_front_calc_tb.sv --top-module sx_front_calc_tb \
		> $(FRONT_BUILD)/calc_build.log 2>&1 \
		|| (tail -30 $(FRONT_BUILD)/calc_build.log; echo "FAIL calc_build" > $(FRONT_BUILD)/calc.txt) ) & \
	( $(VERILATOR) $(FRONT_SIM_FLAGS) $(FRONT_TB_OPT) -Mdir $(FRONT_BUILD)/front_obj -o sim \
		$(FRONT_RTL) $(FRONT_TB) --top-module sx_job_front_tb \
		> $(FRONT_BUILD)/front_build.log 2>&1 \
		|| (tail -30 $(FRONT_BUILD)/front_build.log; echo "FAIL front_build" > $(FRONT_BUILD)/front.txt) ) & \
	wait
	@if [ ! -f $(FRONT_BUILD)/calc.txt ]; then \
		echo "test-front: calculator against the reference"; \
		cd dv/unit/front && $(PYTHON) run_calc.py --sim $(abspath $(FRONT_BUILD))/calc_obj/sim \
			--build $(abspath $(FRONT_BUILD))/calc_run | tee $(abspath $(FRONT_BUILD))/calc.log; \
		grep -E '^(PASS|FAIL) ' $(abspath $(FRONT_BUILD))/calc.log > $(abspath $(FRONT_BUILD))/calc.txt \
			|| echo "FAIL calc_run" > $(abspath $(FRONT_BUILD))/calc.txt; \
	fi
	@if [ ! -f $(FRONT_BUILD)/front.txt ]; then \
		echo "test-front: register map, queue, dispatch and status"; \
		cd dv/unit/front && $(PYTHON) run_front.py --sim $(abspath $(FRONT_BUILD))/front_obj/sim \
			--build $(abspath $(FRONT_BUILD))/front_run | tee $(abspath $(FRONT_BUILD))/front.log; \
		grep -E '^(PASS|FAIL) ' $(abspath $(FRONT_BUILD))/front.log > $(abspath $(FRONT_BUILD))/front.txt \
			|| echo "FAIL front_run" > $(abspath $(FRONT_BUILD))/front.txt; \
	fi
	@cat $(FRONT_BUILD)/calc.txt $(FRONT_BUILD)/front.txt > $(RESULTS)/test-front.txt
	@echo "test-front: $$(grep -c '^PASS' $(RESULTS)/test-front.txt) passed, $$(grep -c '^FAIL' $(RESULTS)/test-front.txt) failed"
	@! grep -q '^FAIL' $(RESULTS)/test-front.txt
