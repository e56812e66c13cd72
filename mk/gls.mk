# Gate-level simulation of the synthesized inline top (outside CI)

GLS_BUILD     := $(BUILD)/gls
GLS_NETLIST   ?= $(BUILD)/syn/sx_ldpc_inline/netlist.v
GLS_CELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v)
GLS_MACROS    := dv/gls/fakeregfile_128x64.sv dv/gls/fakeram7_64x256.sv
GLS_JOBS      ?= 2
GLS_TIMEOUT   ?= 7200
IVERILOG      ?= iverilog
VVP           ?= vvp

# GLS_BUILD_WRAP prefixes the Verilator build, GLS_RUN_WRAP the decode runs
# and GLS_RESET_WRAP the Icarus compile and run, for example with a lock, nice
# or a memory limit on a shared machine
GLS_BUILD_WRAP ?=
GLS_RUN_WRAP   ?=
GLS_RESET_WRAP ?=
GLS_INLINED    := $(GLS_BUILD)/reset/netlist_inlined.v

# The netlist's commit, from a COMMIT file beside it
GLS_COMMIT = $(shell cat $(dir $(GLS_NETLIST))COMMIT 2> /dev/null || echo unknown)

# The testbench takes no RTL. SX_TB_DUT leaves out the lane fault injector and
# the core invariant checker, which reach into the RTL hierarchy, and the
# checker lists and the iteration monitor are not read. The port checker stays.
GLS_TB_FILES  = $(TB_IFS) $(GLS_MACROS) -f dv/tb/tb.f
GLS_TB_FLAGS := --main --exe --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN +define+SX_TB_DUT \
	-j 4 --output-split 20000 --output-split-cfuncs 2000
GLS_CXX_FLAGS := -j 4 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

GLS_SIM := $(GLS_BUILD)/tb/obj/sim
GLS_TARGETS := gls-models gls-reset gls-decode
GLS_GENERATOR := $(PYTHON) dv/gls/gls_cases.py --out {out}/{suite}

.PHONY: gls gls-tools gls-build gls-decode gls-reset gls-models

gls-tools:
	@if [ -z "$(FLOW_HOME)" ] || [ -z "$(GLS_CELL_MODELS)" ] || [ ! -f "$(GLS_CELL_DIR)/empty.v" ]; then \
		echo "gls: FLOW_HOME must name the OpenROAD flow directory with the ASAP7 platform"; \
		exit 1; fi
	@for tool in $(VERILATOR) $(IVERILOG) $(VVP); do \
		command -v $$tool > /dev/null || { echo "gls: $$tool not found"; exit 1; }; done

# Both checks, each with its own result file, and one closing line
gls:
	@mkdir -p $(RESULTS)
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .txt,$(GLS_TARGETS)) $(addsuffix .rc,$(GLS_TARGETS)))
	@echo "gls: netlist $(GLS_NETLIST), commit $(GLS_COMMIT)"
	@$(MAKE) --no-print-directory gls-models; echo $$? > $(RESULTS)/gls-models.rc
	@$(MAKE) --no-print-directory gls-reset; echo $$? > $(RESULTS)/gls-reset.rc
	@$(MAKE) --no-print-directory gls-decode; echo $$? > $(RESULTS)/gls-decode.rc
	@cat $(addprefix $(RESULTS)/,$(addsuffix .txt,$(GLS_TARGETS))) 2> /dev/null || true
	@$(PYTHON) scripts/test_summary.py --results $(RESULTS) --targets "$(GLS_TARGETS)" \
		--known dv/known_issues.txt

# Verilator build of the top-level testbench on the netlist. The platform's
# cell models are inlined with their flops made behavioural. Verilator copies
# a module's logic for every instance before it writes C++, which puts the
# whole netlist past the machine's memory, and its own --hierarchical mode
# parses the whole netlist again for every block. So dv/gls/split_blocks.py
# writes each block of GLS_BLOCKS to its own source, and each block is
# verilated and compiled on its own with --lib-create into a library behind
# a DPI wrapper of the same name. The top step holds the modules outside every
# block and the testbench, and links the libraries. The block rules run under
# GLS_BLOCK_WRAP and the top step under GLS_BUILD_WRAP, and each step reports
# its time and peak memory.
GLS_VL_NETLIST := $(GLS_BUILD)/tb/netlist_inlined.v
GLS_VL_CONFIG  := $(GLS_BUILD)/tb/no_inline.vlt
GLS_VL_BLOCKS  := $(GLS_BUILD)/tb/blocks
GLS_BLOCK_JOBS ?= 3
GLS_BLOCK_WRAP ?= $(GLS_BUILD_WRAP)
GLS_BLOCKS ?= sx_shift_network sx_np_group sx_np_array sx_store_bank sx_llr_store \
	sx_raterec_accum sx_intake_chunks sx_harq_stage sx_harq_pass sx_harq_ctx \
	sx_layer_seq sx_crc_output sx_job_front
GLS_BLOCK_FLAGS := --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
	-Wno-MULTIDRIVEN --output-split 20000 --output-split-cfuncs 2000
GLS_BLOCK_MAKE_FLAGS := -j 4 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

gls-build: gls-tools
	@mkdir -p $(GLS_BUILD)/tb
	@test -f $(GLS_NETLIST) || { echo "gls-build: no netlist at $(GLS_NETLIST) (make synth UNIT=sx_ldpc_inline)"; exit 1; }
	@if [ -x $(GLS_SIM) ] && [ "$$(cat $(GLS_BUILD)/tb/netlist.txt 2> /dev/null)" = "$(abspath $(GLS_NETLIST))" ] \
		&& [ -z "$$(find $(GLS_NETLIST) dv/gls dv/tb mk/gls.mk -newer $(GLS_SIM) | head -1)" ]; then \
		echo "gls-build: $(GLS_SIM) is newer than the netlist and every source, kept"; \
	else \
		$(MAKE) --no-print-directory gls-build-run; \
	fi

.PHONY: gls-build-run
gls-build-run:
	@rm -rf $(GLS_BUILD)/tb/obj $(GLS_BUILD)/tb/netlist.txt
	@start=$$(date +%s); \
	$(PYTHON) dv/gls/inline_cells.py --netlist $(GLS_NETLIST) --cells $(GLS_CELL_MODELS) \
		--behavioural-flops --out $(GLS_VL_NETLIST) \
	&& $(PYTHON) dv/gls/split_blocks.py --netlist $(GLS_VL_NETLIST) --top sx_ldpc_inline \
		--blocks $(GLS_BLOCKS) --macros $(GLS_MACROS) --out $(GLS_VL_BLOCKS) \
		--verilator $(VERILATOR) --flags "$(GLS_BLOCK_FLAGS)" --make-flags "$(GLS_BLOCK_MAKE_FLAGS)" \
	&& $(GLS_BLOCK_WRAP) $(MAKE) --no-print-directory -f $(GLS_VL_BLOCKS)/blocks.mk -j $(GLS_BLOCK_JOBS) \
	&& echo "gls-build: blocks ready after $$(( $$(date +%s) - start )) s" \
	|| { echo "gls-build: a block failed, logs in $(GLS_VL_BLOCKS)"; exit 1; }
	@{ echo '`verilator_config'; \
		sed -n 's/^module \([A-Za-z0-9_]*\).*/no_inline -module "\1"/p' $(GLS_VL_BLOCKS)/sx_ldpc_inline.v; } > $(GLS_VL_CONFIG)
	@echo "gls-build: building sx_tb_top on $(GLS_NETLIST), log in $(GLS_BUILD)/tb/build.log"
	@{ echo "/usr/bin/time -v -o $(GLS_BUILD)/tb/build.time $(VERILATOR) $(GLS_TB_FLAGS) \\"; \
		echo "  -Mdir $(GLS_BUILD)/tb/obj -o sim $(GLS_VL_CONFIG) -f $(GLS_VL_BLOCKS)/top.f $(GLS_TB_FILES) \\"; \
		echo "  --top-module sx_tb_top > $(GLS_BUILD)/tb/build.log 2>&1 || exit 1"; \
		echo "/usr/bin/time -v -o $(GLS_BUILD)/tb/compile.time $(MAKE) --no-print-directory \\"; \
		echo "  -C $(GLS_BUILD)/tb/obj -f Vsx_tb_top.mk $(GLS_CXX_FLAGS) >> $(GLS_BUILD)/tb/build.log 2>&1"; \
		} > $(GLS_BUILD)/tb/build.sh
	@start=$$(date +%s); \
	if $(GLS_BUILD_WRAP) sh $(GLS_BUILD)/tb/build.sh; then \
		echo "$(abspath $(GLS_NETLIST))" > $(GLS_BUILD)/tb/netlist.txt; \
		echo "gls-build: top built in $$(( $$(date +%s) - start )) s, Verilator peak $$(awk '/Maximum resident/ {print int($$6 / 1024)}' $(GLS_BUILD)/tb/build.time) MB, C++ peak $$(awk '/Maximum resident/ {print int($$6 / 1024)}' $(GLS_BUILD)/tb/compile.time) MB"; \
	else \
		tail -20 $(GLS_BUILD)/tb/build.log; rm -f $(GLS_SIM); exit 1; \
	fi

# Decode runs on the netlist, checked against the model as in test-top
gls-decode:
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory gls-build \
		|| echo "FAIL gls_build see $(GLS_BUILD)/tb/build.log" > $(RESULTS)/gls-decode.txt
	@if [ -x $(GLS_SIM) ]; then \
		$(GLS_RUN_WRAP) $(PYTHON) dv/tb/run_cases.py --sim $(GLS_SIM) --tests dv/gls/gls_tests.txt \
			--cases $(GLS_BUILD)/decode/cases --generator "$(GLS_GENERATOR)" \
			--logs $(GLS_BUILD)/decode/logs --results $(RESULTS)/gls-decode.txt \
			--jobs $(GLS_JOBS) --timeout $(GLS_TIMEOUT); \
	else \
		cat $(RESULTS)/gls-decode.txt; exit 1; \
	fi

# Icarus run from X: every flop and RAM word starts unknown. The cells of the
# platform's models are inlined into the netlist first (dv/gls/inline_cells.py)
# to halve the memory that Icarus needs.
gls-reset: gls-tools
	@mkdir -p $(GLS_BUILD)/reset $(RESULTS)
	@rm -f $(RESULTS)/gls-reset.txt $(GLS_BUILD)/reset/sim.vvp
	@test -f $(GLS_NETLIST) || { echo "FAIL gls_reset no netlist at $(GLS_NETLIST)" | tee $(RESULTS)/gls-reset.txt; exit 1; }
	@$(PYTHON) dv/gls/inline_cells.py --netlist $(GLS_NETLIST) --cells $(GLS_CELL_MODELS) \
		--out $(GLS_INLINED) || { echo "FAIL gls_reset_inline cells not inlined" | tee $(RESULTS)/gls-reset.txt; exit 1; }
	@echo "gls-reset: compiling with Icarus, log in $(GLS_BUILD)/reset/build.log"
	@start=$$(date +%s); \
	if $(GLS_RESET_WRAP) /usr/bin/time -v -o $(GLS_BUILD)/reset/build.time $(IVERILOG) -g2012 \
		-o $(GLS_BUILD)/reset/sim.vvp -s sx_gls_reset_tb dv/gls/sx_gls_reset_tb.sv $(GLS_INLINED) \
		$(GLS_MACROS) $(GLS_CELL_MODELS) $(GLS_CELL_DIR)/empty.v \
		> $(GLS_BUILD)/reset/build.log 2>&1 && [ -f $(GLS_BUILD)/reset/sim.vvp ]; then \
		echo "gls-reset: compiled in $$(( $$(date +%s) - start )) s, peak $$(awk '/Maximum resident/ {print int($$6 / 1024)}' $(GLS_BUILD)/reset/build.time) MB"; \
	else \
		tail -20 $(GLS_BUILD)/reset/build.log; \
		echo "FAIL gls_reset_build see $(GLS_BUILD)/reset/build.log" | tee $(RESULTS)/gls-reset.txt; exit 1; \
	fi
	@for run in plain x_payload; do \
		start=$$(date +%s); \
		$(GLS_RESET_WRAP) /usr/bin/time -v -o $(GLS_BUILD)/reset/$$run.time $(VVP) -n \
			$(GLS_BUILD)/reset/sim.vvp $$([ $$run = x_payload ] && echo +x_payload) \
			| tee $(GLS_BUILD)/reset/$$run.log; \
		echo "gls-reset: $$run run took $$(( $$(date +%s) - start )) s, peak $$(awk '/Maximum resident/ {print int($$6 / 1024)}' $(GLS_BUILD)/reset/$$run.time) MB"; \
		grep -E '^(PASS|FAIL) ' $(GLS_BUILD)/reset/$$run.log >> $(RESULTS)/gls-reset.txt; \
		grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $(GLS_BUILD)/reset/$$run.log \
			|| echo "FAIL gls_reset_$$run stopped early, see $(GLS_BUILD)/reset/$$run.log" >> $(RESULTS)/gls-reset.txt; \
	done
	@! grep -q '^FAIL' $(RESULTS)/gls-reset.txt

# The macro models behind the RAM wrappers, against the flop version's timing
gls-models:
	@mkdir -p $(GLS_BUILD)/models $(RESULTS)
	@echo "gls-models: building sx_gls_ram_tb"
	@if $(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style +define+SX_ASAP7_MACROS \
		-Mdir $(GLS_BUILD)/models/obj -o sim rtl/common/sx_ram_1r1w.sv rtl/common/sx_ram_1rw.sv \
		$(GLS_MACROS) dv/gls/sx_gls_ram_tb.sv --top-module sx_gls_ram_tb \
		> $(GLS_BUILD)/models/build.log 2>&1; then \
		$(GLS_BUILD)/models/obj/sim +verilator+seed+3 | tee $(GLS_BUILD)/models/run.log; \
		grep -E '^(PASS|FAIL) ' $(GLS_BUILD)/models/run.log > $(RESULTS)/gls-models.txt \
			|| echo "FAIL ram_models no result, see $(GLS_BUILD)/models/run.log" > $(RESULTS)/gls-models.txt; \
	else \
		tail -20 $(GLS_BUILD)/models/build.log; \
		echo "FAIL ram_models_build see $(GLS_BUILD)/models/build.log" > $(RESULTS)/gls-models.txt; \
	fi
	@! grep -q '^FAIL' $(RESULTS)/gls-models.txt
