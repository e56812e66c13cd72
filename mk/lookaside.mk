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

# Lookaside top decoding model cases through the rings, and its intake rate.
# Outside make test: make test-lookaside-top runs the lookaside suites in CI.

LOOKASIDE_DECODE_BUILD := $(BUILD)/lookaside_decode
LOOKASIDE_DECODE_SIM   := $(LOOKASIDE_DECODE_BUILD)/obj/sim
LOOKASIDE_DECODE_JOBS  ?= 2
LOOKASIDE_DECODE_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
LOOKASIDE_DECODE_FILES := -f rtl/sx_ldpc_lookaside.f \
	$(foreach list,$(sort $(wildcard rtl/*/*_chk.f)),-f $(list)) \
	dv/tb/sx_tb_pkg.sv dv/tb/sx_apb_bfm.sv dv/tb/sx_axis_src_bfm.sv dv/tb/sx_axis_sink_bfm.sv \
	dv/tb/sx_axi_mem_bfm.sv dv/tb/sx_mac_model.sv \
	dv/unit/lookaside/sx_la_host_mem.sv dv/unit/lookaside/sx_lookaside_decode_tb.sv

.PHONY: test-lookaside-decode lookaside-decode-build
lookaside-decode-build:
	@mkdir -p $(LOOKASIDE_DECODE_BUILD)
	@if [ -x $(LOOKASIDE_DECODE_SIM) ] && [ -f $(LOOKASIDE_DECODE_BUILD)/started ] \
		&& [ -z "$$(find rtl dv/tb dv/unit/lookaside mk -type f -newer $(LOOKASIDE_DECODE_BUILD)/started | head -1)" ]; then \
		echo "lookaside-decode-build: $(LOOKASIDE_DECODE_SIM) was built after every source changed, kept"; \
	else \
		rm -rf $(LOOKASIDE_DECODE_BUILD)/obj; \
		touch $(LOOKASIDE_DECODE_BUILD)/started; \
		echo "lookaside-decode-build: building sx_lookaside_decode_tb on the lookaside top"; \
		if ! $(VERILATOR) $(LOOKASIDE_DECODE_FLAGS) -Mdir $(LOOKASIDE_DECODE_BUILD)/obj -o sim \
			$(LOOKASIDE_DECODE_FILES) --top-module sx_lookaside_decode_tb \
			> $(LOOKASIDE_DECODE_BUILD)/build.log 2>&1; then \
			tail -20 $(LOOKASIDE_DECODE_BUILD)/build.log; \
			rm -f $(LOOKASIDE_DECODE_SIM); \
		fi; \
	fi

test-lookaside-decode: lookaside-decode-build
	@mkdir -p $(RESULTS)
	@rm -f $(LOOKASIDE_DECODE_BUILD)/cases/left_out.txt
	@if [ -x $(LOOKASIDE_DECODE_SIM) ]; then \
		$(PYTHON) dv/tb/run_cases.py --sim $(LOOKASIDE_DECODE_SIM) \
			--tests dv/unit/lookaside/decode_tests.txt \
			--cases $(LOOKASIDE_DECODE_BUILD)/cases --generator "$(PYTHON) dv/unit/lookaside/la_cases.py --out {out} --suite {suite}" \
			--logs $(LOOKASIDE_DECODE_BUILD)/logs --results $(RESULTS)/test-lookaside-decode.txt \
			--jobs $(LOOKASIDE_DECODE_JOBS) --timeout 1800; status=$$?; \
		cat $(LOOKASIDE_DECODE_BUILD)/cases/left_out.txt 2>/dev/null; exit $$status; \
	else \
		echo "FAIL lookaside_decode_build see $(LOOKASIDE_DECODE_BUILD)/build.log" \
			> $(RESULTS)/test-lookaside-decode.txt; \
		exit 1; \
	fi
