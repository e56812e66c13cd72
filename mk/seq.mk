# Layer sequencer

LINT_TOPS    += sx_seq_top
TEST_TARGETS += test-seq

SEQ_BUILD := $(BUILD)/seq
SEQ_SEED  := 11
SEQ_FILES := -f rtl/common/common.f -f rtl/common/common_chk.f -f rtl/gen/gen.f \
	-f rtl/seq/seq.f -f rtl/seq/seq_chk.f
SEQ_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -j 0 --build-jobs 0

.PHONY: test-seq
test-seq:
	@mkdir -p $(SEQ_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-seq.txt $(SEQ_BUILD)/trace.txt
	@echo "test-seq: writing the code blocks"
	@$(PYTHON) dv/unit/seq/seq_cases.py --out $(SEQ_BUILD)/blocks --seed $(SEQ_SEED) \
		|| (echo "FAIL seq_cases" > $(RESULTS)/test-seq.txt; exit 1)
	@echo "test-seq: building the sequencer testbench"
	@$(VERILATOR) $(SEQ_SIM_FLAGS) -Mdir $(SEQ_BUILD)/obj -o sim $(SEQ_FILES) \
		dv/unit/seq/sx_seq_tb.sv --top-module sx_seq_tb > $(SEQ_BUILD)/build.log 2>&1 \
		|| (tail -30 $(SEQ_BUILD)/build.log; echo "FAIL seq_build" > $(RESULTS)/test-seq.txt; exit 1)
	@echo "test-seq: running the code blocks"
	@$(SEQ_BUILD)/obj/sim +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) \
		+blocks=$(SEQ_BUILD)/blocks +trace=$(SEQ_BUILD)/trace.txt > $(SEQ_BUILD)/run.log 2>&1; \
		status=$$?; grep -v '^- ' $(SEQ_BUILD)/run.log; \
		if [ $$status -ne 0 ]; then echo "test-seq: simulation exited with $$status"; fi
	@echo "test-seq: checking the operation stream"
	@status=0; \
	$(PYTHON) dv/unit/seq/seq_check.py --blocks $(SEQ_BUILD)/blocks --trace $(SEQ_BUILD)/trace.txt \
		--results $(RESULTS)/test-seq.txt || status=1; \
	if [ ! -s $(RESULTS)/test-seq.txt ]; then echo "FAIL seq_check" > $(RESULTS)/test-seq.txt; fi; \
	if grep -qE '%Error|Assertion failed' $(SEQ_BUILD)/run.log; then \
		grep -E '%Error|Assertion failed' $(SEQ_BUILD)/run.log | head -5; \
		echo "FAIL seq_assertions" >> $(RESULTS)/test-seq.txt; status=1; \
	else \
		echo "PASS seq_assertions" >> $(RESULTS)/test-seq.txt; \
	fi; \
	exit $$status

# Decode loop with the shift network and the node-processor array
TEST_TARGETS += test-seq-loop

SEQ_LOOP_BUILD := $(BUILD)/seq_loop
SEQ_LOOP_SEED  := 5
SEQ_LOOP_FILES := $(SEQ_FILES) -f rtl/shift/shift.f -f rtl/shift/shift_chk.f \
	-f rtl/np/np.f -f rtl/np/np_chk.f
SEQ_LOOP_RUN := +verilator+rand+reset+2 +verilator+seed+$(SEQ_LOOP_SEED) \
	+blocks=$(SEQ_LOOP_BUILD)/blocks

.PHONY: test-seq-loop
test-seq-loop:
	@mkdir -p $(SEQ_LOOP_BUILD) $(RESULTS)
	@rm -f $(RESULTS)/test-seq-loop.txt $(SEQ_LOOP_BUILD)/*.txt
	@echo "test-seq-loop: decoding the code blocks with the reference model"
	@$(PYTHON) dv/unit/seq/loop_cases.py --out $(SEQ_LOOP_BUILD)/blocks --seed $(SEQ_LOOP_SEED) \
		|| (echo "FAIL seq_loop_cases" > $(RESULTS)/test-seq-loop.txt; exit 1)
	@echo "test-seq-loop: building the decode loop"
	@$(VERILATOR) $(SEQ_SIM_FLAGS) --output-split 4000 -Mdir $(SEQ_LOOP_BUILD)/obj -o sim \
		$(SEQ_LOOP_FILES) dv/unit/seq/sx_seq_loop_tb.sv --top-module sx_seq_loop_tb \
		> $(SEQ_LOOP_BUILD)/build.log 2>&1 \
		|| (tail -30 $(SEQ_LOOP_BUILD)/build.log; \
			echo "FAIL seq_loop_build" > $(RESULTS)/test-seq-loop.txt; exit 1)
	@echo "test-seq-loop: decoding with a reset between code blocks"
	@$(SEQ_LOOP_BUILD)/obj/sim $(SEQ_LOOP_RUN) +reset_between \
		+results=$(SEQ_LOOP_BUILD)/separate.txt > $(SEQ_LOOP_BUILD)/separate.log 2>&1; \
		grep -v '^- ' $(SEQ_LOOP_BUILD)/separate.log | tail -3
	@echo "test-seq-loop: decoding back to back, every assertion failure counted"
	@$(SEQ_LOOP_BUILD)/obj/sim $(SEQ_LOOP_RUN) +verilator+error+limit+1000 \
		+results=$(SEQ_LOOP_BUILD)/back_to_back.txt > $(SEQ_LOOP_BUILD)/back_to_back.log 2>&1; \
		grep -v '^- ' $(SEQ_LOOP_BUILD)/back_to_back.log | tail -3
	@$(PYTHON) dv/unit/seq/loop_check.py --blocks $(SEQ_LOOP_BUILD)/blocks \
		--separate $(SEQ_LOOP_BUILD)/separate.txt --separate-log $(SEQ_LOOP_BUILD)/separate.log \
		--back-to-back $(SEQ_LOOP_BUILD)/back_to_back.txt \
		--back-to-back-log $(SEQ_LOOP_BUILD)/back_to_back.log \
		--results $(RESULTS)/test-seq-loop.txt --known dv/known_issues.txt --target test-seq-loop \
		|| (test -s $(RESULTS)/test-seq-loop.txt || echo "FAIL seq_loop_check" > $(RESULTS)/test-seq-loop.txt; \
			exit 1)
