# CRC and output

LINT_TOPS    += sx_crc_output
TEST_TARGETS += test-out

OUT_BUILD := $(BUILD)/out
OUT_SEED  := 5
OUT_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -j 0 --build-jobs 0 -MAKEFLAGS OPT_FAST=-O1
OUT_FILES := -f rtl/common/common.f -f rtl/common/common_chk.f -f rtl/gen/gen.f \
	-f rtl/out/out.f -f rtl/out/out_chk.f dv/unit/out/sx_out_tb.sv

.PHONY: test-out
test-out:
	@mkdir -p $(OUT_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-out.txt
	@echo "test-out: writing the reference vectors"
	@$(PYTHON) dv/unit/out/out_ref.py --out $(OUT_BUILD)/vectors --seed $(OUT_SEED) \
		|| (echo "FAIL out_vectors" > $(RESULTS)/test-out.txt; exit 1)
	@echo "test-out: building the testbench"
	@$(VERILATOR) $(OUT_SIM_FLAGS) -Mdir $(OUT_BUILD)/obj -o sim $(OUT_FILES) \
		--top-module sx_out_tb > $(OUT_BUILD)/build.log 2>&1 \
		|| (tail -30 $(OUT_BUILD)/build.log; echo "FAIL out_build" > $(RESULTS)/test-out.txt; exit 1)
	@echo "test-out: running"
	@$(OUT_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(OUT_SEED) \
		+vectors=$(OUT_BUILD)/vectors > $(OUT_BUILD)/run.log 2>&1; \
		status=$$?; cat $(OUT_BUILD)/run.log; \
		$(PYTHON) dv/unit/store/collect.py --log $(OUT_BUILD)/run.log --status $$status \
		--cases $(OUT_BUILD)/vectors/names.txt --extra "largest_cb_latency" \
		--results $(RESULTS)/test-out.txt
