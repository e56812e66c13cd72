# Testbench self-tests and top-level tests

TEST_TARGETS += test-bfm test-top

TB_BUILD  := $(BUILD)/tb
TB_TOP_F  ?= rtl/sx_ldpc_inline.f
TB_JOBS   ?= 4
TB_CHK_F  := $(foreach list,$(sort $(wildcard rtl/*/*_chk.f)),-f $(list))
TB_IFS    := rtl/pkg/sx_pkg.sv rtl/if/sx_apb_if.sv rtl/if/sx_axis_if.sv rtl/if/sx_axi_if.sv
TB_MODELS := dv/tb/sx_tb_pkg.sv dv/tb/sx_apb_bfm.sv dv/tb/sx_axis_src_bfm.sv \
	dv/tb/sx_axis_sink_bfm.sv dv/tb/sx_axi_mem_bfm.sv dv/tb/sx_port_chk.sv

TB_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -j 0 --build-jobs 0

# The self-tests take longer to compile than to run, so they build as one
# C++ file without optimization and with little loop unrolling.
TB_QUICK_FLAGS := $(TB_SIM_FLAGS) --unroll-count 4 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 VM_PARALLEL_BUILDS=0"

# The top-level cases are short, so the full design builds with little C++
# optimization to halve its compile time.
TB_TOP_FLAGS := $(TB_SIM_FLAGS) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

.PHONY: test-bfm test-top

test-bfm:
	@rm -rf $(TB_BUILD)/bfm $(TB_BUILD)/standin
	@mkdir -p $(TB_BUILD)/bfm $(TB_BUILD)/standin $(RESULTS)
	@echo "test-bfm: building the model self-test and the testbench on the stand-in"
	@$(VERILATOR) $(TB_QUICK_FLAGS) -Mdir $(TB_BUILD)/bfm/obj -o sim $(TB_IFS) $(TB_MODELS) \
		dv/tb/sx_bfm_tb.sv --top-module sx_bfm_tb > $(TB_BUILD)/bfm/build.log 2>&1 & \
	$(VERILATOR) $(TB_QUICK_FLAGS) -DSX_TB_DUT=sx_inline_standin -Mdir $(TB_BUILD)/standin/obj \
		-o sim $(TB_IFS) dv/tb/sx_inline_standin.sv -f dv/tb/tb.f --top-module sx_tb_top \
		> $(TB_BUILD)/standin/build.log 2>&1 & \
	wait
	@echo "test-bfm: running the model self-test"
	@if [ -x $(TB_BUILD)/bfm/obj/sim ]; then \
		$(TB_BUILD)/bfm/obj/sim +seed=1 $(TB_RUN_FLAGS) > $(TB_BUILD)/bfm/run.log 2>&1; \
		grep -E '^(PASS|FAIL) ' $(TB_BUILD)/bfm/run.log > $(TB_BUILD)/bfm/results.txt; \
		grep -qE '^\[[0-9]+\] done$$' $(TB_BUILD)/bfm/run.log \
			|| echo "FAIL bfm_selftest stopped early, see $(TB_BUILD)/bfm/run.log" >> $(TB_BUILD)/bfm/results.txt; \
	else \
		tail -20 $(TB_BUILD)/bfm/build.log; \
		echo "FAIL bfm_build see $(TB_BUILD)/bfm/build.log" > $(TB_BUILD)/bfm/results.txt; \
	fi
	@cat $(TB_BUILD)/bfm/results.txt
	@echo "test-bfm: running the top-level testbench on the stand-in"
	@if [ -x $(TB_BUILD)/standin/obj/sim ]; then \
		$(PYTHON) dv/tb/run_cases.py --sim $(TB_BUILD)/standin/obj/sim \
			--tests dv/tb/standin_tests.txt --cases $(TB_BUILD)/standin/cases \
			--generator "$(PYTHON) dv/tb/standin_cases.py --out {out} --suite {suite}" \
			--logs $(TB_BUILD)/standin/logs --results $(TB_BUILD)/standin/results.txt \
			--timeout 120 --jobs $(TB_JOBS) --no-targets; \
	else \
		tail -20 $(TB_BUILD)/standin/build.log; \
		echo "FAIL standin_build see $(TB_BUILD)/standin/build.log" > $(TB_BUILD)/standin/results.txt; \
	fi
	@cat $(TB_BUILD)/bfm/results.txt $(TB_BUILD)/standin/results.txt > $(RESULTS)/test-bfm.txt
	@! grep -q '^FAIL' $(RESULTS)/test-bfm.txt

test-top:
	@rm -rf $(TB_BUILD)/top
	@mkdir -p $(TB_BUILD)/top $(RESULTS)
	@echo "test-top: building sx_tb_top on $(TB_TOP_F)"
	@if $(VERILATOR) $(TB_TOP_FLAGS) -Mdir $(TB_BUILD)/top/obj -o sim -f $(TB_TOP_F) $(TB_CHK_F) \
		-f dv/tb/tb.f --top-module sx_tb_top > $(TB_BUILD)/top/build.log 2>&1; then \
		$(PYTHON) dv/tb/run_cases.py --sim $(TB_BUILD)/top/obj/sim --tests dv/tb/top_tests.txt \
			--cases $(TB_BUILD)/top/cases \
			--generator "$(PYTHON) dv/model/gen_cases.py --out {out} --suite {suite}" \
			--logs $(TB_BUILD)/top/logs --results $(RESULTS)/test-top.txt --jobs $(TB_JOBS); \
	else \
		tail -20 $(TB_BUILD)/top/build.log; \
		echo "FAIL top_build see $(TB_BUILD)/top/build.log" > $(RESULTS)/test-top.txt; \
		exit 1; \
	fi
