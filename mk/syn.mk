# Synthesis and layout on ASAP7 (outside CI)

SYN_BUILD    := $(BUILD)/syn
SYN_DIR      := syn
SYN_UNITS_PY := $(PYTHON) $(SYN_DIR)/units.py

# The blocks of plain make synth: the unit tops and the top of each shipped
# file list. The units that only the lookaside top holds are synthesized and
# timed inside it, and the summary gives each of them a row of its own.
SYN_LISTS  := rtl/sx_ldpc_inline.f rtl/sx_ldpc_lookaside.f
UNITS      ?= $(shell $(SYN_UNITS_PY) units $(addprefix --filelist ,$(SYN_LISTS)))
SYN_INNER  ?= $(shell $(SYN_UNITS_PY) inner --filelist rtl/sx_ldpc_lookaside.f --besides rtl/sx_ldpc_inline.f)
PNR_CORES ?= $(shell nproc)

# Synthesize the array and both tops hierarchically, each unique module once,
# and time their stitched netlists whole. Flattened, Yosys 0.69 crashes on
# them in its fsm_extract pass, whose recursion on the flattened array
# overflows the stack (signal 11, with an 8 MB or a 1 GB stack).
SYN_HIER_UNITS ?= sx_np_top sx_ldpc_inline sx_ldpc_lookaside

# SYN_JOBS jobs run at a time, the hierarchical units first because they take
# longest. The units of SYN_ONE_JOB run one after the other in a single job,
# because OpenSTA takes about 7 GB on each top. xargs starts the jobs, one
# line each, because the makefile keeps every sub-make serial.
SYN_JOBS    ?= 2
SYN_ONE_JOB ?= sx_ldpc_inline sx_ldpc_lookaside
syn_jobs = "$(addprefix syn-unit-,$(filter $(SYN_ONE_JOB),$(1)))" \
	$(addprefix syn-unit-,$(filter $(SYN_HIER_UNITS),$(filter-out $(SYN_ONE_JOB),$(1))) \
	$(filter-out $(SYN_HIER_UNITS) $(SYN_ONE_JOB),$(1)))

# A unit with interface ports is built through its flat wrapper, and a
# layout part of syn/wrappers/ can be named as it is. A unit with a file list
# of its own in rtl/ is read from that list.
syn_top = $(if $(wildcard $(SYN_DIR)/wrappers/$(1)_flat.sv),$(1)_flat,$(1))
syn_wrapper = $(or $(wildcard $(SYN_DIR)/wrappers/$(1)_flat.sv),$(wildcard $(SYN_DIR)/wrappers/$(1).sv))
syn_filelist = $(if $(wildcard rtl/$(1).f),rtl/$(1).f,$(RTL_F))

.PHONY: synth pnr syn-tools

syn-tools:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
		echo "syn: FLOW_HOME must name the OpenROAD flow directory (flow/ of OpenROAD-flow-scripts)"; \
		exit 1; fi
	@for tool in $(YOSYS) openroad sta; do \
		command -v $$tool > /dev/null || { echo "syn: $$tool not found"; exit 1; }; done

# A top named by UNIT is synthesized hierarchically, each unique module once,
# and timed as one stitched netlist (make synth UNIT=sx_ldpc_inline). Without
# UNIT, the units of UNITS run as separate jobs, flattened unless they are
# named in SYN_HIER_UNITS. SYN_BLACKBOX names modules left out of a run with
# UNIT (make synth UNIT=sx_ldpc_lookaside SYN_BLACKBOX=sx_ldpc_core), and
# SYN_TIMING_ONLY=1 times the netlist of the last run with UNIT again without
# Yosys.
UNIT ?=
SYN_BLACKBOX ?=
SYN_TIMING_ONLY ?=

ifneq ($(strip $(UNIT)),)
synth: syn-tools
	@mkdir -p $(SYN_BUILD)
	@echo "synth: $(UNIT) hierarchical, sources from $(call syn_filelist,$(UNIT))"
	@status=0; \
	$(PYTHON) $(SYN_DIR)/synth.py unit --hier --unit $(UNIT) --top $(call syn_top,$(UNIT)) \
		--wrapper "$(call syn_wrapper,$(UNIT))" --filelist $(call syn_filelist,$(UNIT)) --flow-home $(FLOW_HOME) \
		--yosys $(YOSYS) --build $(SYN_BUILD)/$(UNIT) --blackbox $(SYN_BLACKBOX) $(if $(SYN_TIMING_ONLY),--timing-only) || status=1; \
	$(PYTHON) $(SYN_DIR)/synth.py summary --build $(SYN_BUILD) --units "$(UNIT)" || status=1; \
	exit $$status
else
synth: syn-tools
	@mkdir -p $(SYN_BUILD)
	@echo "synth: units $(UNITS), $(SYN_JOBS) at a time"
	@$(if $(filter $(SYN_HIER_UNITS),$(UNITS)),echo "synth: hierarchical $(filter $(SYN_HIER_UNITS),$(UNITS))")
	@status=0; start=$$(date +%s); \
	printf '%s\n' $(call syn_jobs,$(UNITS)) | \
		xargs -P $(SYN_JOBS) -L 1 $(MAKE) --no-print-directory -k || status=1; \
	$(PYTHON) $(SYN_DIR)/synth.py summary --build $(SYN_BUILD) --units "$(UNITS)" \
		--inner-top sx_ldpc_lookaside --inner "$(SYN_INNER)" || status=1; \
	echo "synth: wall time $$(( ($$(date +%s) - start) / 60 )) min"; \
	exit $$status
endif

syn-unit-%:
	@$(PYTHON) $(SYN_DIR)/synth.py unit $(if $(filter $*,$(SYN_HIER_UNITS)),--hier) --unit $* \
		--top $(call syn_top,$*) --wrapper "$(call syn_wrapper,$*)" --filelist $(call syn_filelist,$*) \
		--flow-home $(FLOW_HOME) --yosys $(YOSYS) --build $(SYN_BUILD)/$*

# A layout part, which stands for a unit too large to route here, is a
# module of its own in syn/wrappers/ named by PNR_UNIT (make pnr
# PNR_UNIT=sx_np_group_part). A module with flat ports from the RTL can be
# named as it is (make pnr PNR_UNIT=sx_out_gather). Without PNR_UNIT, make pnr
# lays out every layout of the plan.
PNR_UNIT ?=
pnr_part = $(wildcard $(SYN_DIR)/wrappers/$(1).sv)
# A part may replace RTL modules by stand-ins in syn/wrappers/<part>/, each
# file named as the RTL file it replaces (the row walk part of the rate
# recovery replaces the accumulation).
pnr_stand_ins = $(wildcard $(SYN_DIR)/wrappers/$(1)/*.sv)
pnr_top = $(if $(call pnr_part,$(1)),$(1),$(call syn_top,$(1)))
pnr_wrapper = $(or $(call pnr_part,$(1)),$(call syn_wrapper,$(1)))

PNR_WORK    := $(abspath $(SYN_BUILD)/pnr/$(PNR_UNIT))
PNR_TOP     := $(call pnr_top,$(PNR_UNIT))
PNR_STAND_INS = $(call pnr_stand_ins,$(PNR_UNIT))
PNR_SOURCES  = $(filter-out $(addprefix %/,$(notdir $(PNR_STAND_INS))),\
	$(shell $(SYN_UNITS_PY) sources --filelist $(RTL_F))) $(PNR_STAND_INS) $(call pnr_wrapper,$(PNR_UNIT))

PNR_SETTINGS = $(SYN_DIR)/config.mk $(SYN_DIR)/constraint.sdc $(SYN_DIR)/pnr_buffer_limit.tcl \
	$(SYN_DIR)/pnr_module_ports.tcl \
	$(SYN_DIR)/pnr_macro_rows.tcl

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(PNR_WORK)/src/config.mk WORK_HOME=$(PNR_WORK) \
	NUM_CORES=$(PNR_CORES) SX_SYN_DIR=$(PNR_WORK)/src \
	SX_PNR_TOP=$(PNR_TOP) SX_PNR_NICKNAME=$(PNR_UNIT) \
	SX_PNR_SOURCES="$(addprefix $(PNR_WORK)/src/,$(notdir $(PNR_SOURCES)))"

# Stop a target that works on one layout when none is named, before it
# removes the folder of every layout
PNR_NEED_UNIT = @test -n "$(strip $(PNR_UNIT))" || { echo "pnr: name the layout with PNR_UNIT=<layout>"; exit 1; }

# The plan lists every layout with its sources, peak memory, unit and the
# modules it holds. PNR_JOBS layouts run at once (the cores divided by
# PNR_CORES), as long as their peaks fit in PNR_MEMORY_GB (the machine's
# memory less 2 GB).
PNR_PLAN      ?= $(SYN_DIR)/pnr_plan.txt
PNR_JOBS      ?=
PNR_MEMORY_GB ?=
PNR_MAKE      := $(MAKE)
PNR_PLAN_PY    = $(PYTHON) $(SYN_DIR)/pnr_plan.py --plan $(PNR_PLAN) --pnr-root $(abspath $(SYN_BUILD)/pnr)

.PHONY: pnr-plan-check pnr-summary

ifeq ($(strip $(PNR_UNIT)),)
# Check the plan, lay out each layout in its own work folder, and judge them
# all. A failed layout does not stop the others, and the target fails at the
# end if any step failed.
pnr: syn-tools
	@test -x /usr/bin/time || { echo "pnr: /usr/bin/time not found"; exit 1; }
	@status=0; \
	$(PNR_PLAN_PY) check || status=1; \
	$(PNR_PLAN_PY) run --make "$(PNR_MAKE)" --cores $(PNR_CORES) \
		$(if $(PNR_JOBS),--jobs $(PNR_JOBS)) $(if $(PNR_MEMORY_GB),--memory-gb $(PNR_MEMORY_GB)) || status=1; \
	$(PNR_PLAN_PY) summary --python $(PYTHON) --settings "$(PNR_SETTINGS)" || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED"; else echo "pnr: every layout of the plan passed"; fi; \
	exit $$status
else
# The flow runs on a copy of the sources and settings, so later edits cannot
# reach it.
# /usr/bin/time records the run time and the peak memory of the flow.
pnr: syn-tools
	@test -x /usr/bin/time || { echo "pnr: /usr/bin/time not found"; exit 1; }
	@echo "pnr: $(PNR_UNIT) as $(PNR_TOP) on $(PNR_CORES) cores, work in $(PNR_WORK)"
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)/src
	@cp $(PNR_SOURCES) $(PNR_SETTINGS) $(PNR_WORK)/src/
	@echo "pnr: running the OpenROAD flow, log in $(PNR_WORK)/flow.log"
	@nice /usr/bin/time -v -o $(PNR_WORK)/time.log $(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 \
		|| { tail -40 $(PNR_WORK)/flow.log; echo "pnr: $(PNR_UNIT) FAILED (flow stopped)"; exit 1; }
	@$(MAKE) --no-print-directory pnr-check
endif

# Check the plan alone: every module of every unit must be held by a layout
pnr-plan-check:
	@$(PNR_PLAN_PY) check

# Judge the layouts of the plan from their work folders, without running any
pnr-summary:
	@$(PNR_PLAN_PY) summary --python $(PYTHON) --settings "$(PNR_SETTINGS)"

# Run the flow of a part up to one step (make pnr-step PNR_UNIT=<part>
# PNR_STEP=floorplan), to check its synthesis or macro placement before a
# layout. The step is a target of the flow's Makefile.
PNR_STEP ?= synth

.PHONY: pnr-step
pnr-step: syn-tools
	$(PNR_NEED_UNIT)
	@echo "pnr: $(PNR_UNIT) as $(PNR_TOP) up to $(PNR_STEP), work in $(PNR_WORK)"
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)/src
	@cp $(PNR_SOURCES) $(PNR_SETTINGS) $(PNR_WORK)/src/
	@nice $(PNR_FLOW) $(PNR_STEP) > $(PNR_WORK)/flow.log 2>&1 \
		|| { tail -40 $(PNR_WORK)/flow.log; echo "pnr: $(PNR_UNIT) FAILED in $(PNR_STEP)"; exit 1; }
	@echo "pnr: $(PNR_UNIT) finished $(PNR_STEP), log in $(PNR_WORK)/flow.log"

# Continue a stopped layout from its last finished step, with the sources and
# settings of its first run. The time log of each earlier run is kept as
# time_<n>.log, so the figures of every part of the run remain.
.PHONY: pnr-resume
pnr-resume: syn-tools
	$(PNR_NEED_UNIT)
	@test -f $(PNR_WORK)/src/config.mk || { echo "pnr: no earlier layout of $(PNR_UNIT) to resume"; exit 1; }
	@n=1; while [ -f $(PNR_WORK)/time_$$n.log ]; do n=$$((n + 1)); done; \
		mv $(PNR_WORK)/time.log $(PNR_WORK)/time_$$n.log && echo "pnr: earlier time log kept as time_$$n.log"
	@echo "pnr: resuming $(PNR_UNIT) on $(PNR_CORES) cores, log in $(PNR_WORK)/flow.log"
	@nice /usr/bin/time -v -o $(PNR_WORK)/time.log $(PNR_FLOW) finish >> $(PNR_WORK)/flow.log 2>&1 \
		|| { tail -40 $(PNR_WORK)/flow.log; echo "pnr: $(PNR_UNIT) FAILED (flow stopped)"; exit 1; }
	@$(MAKE) --no-print-directory pnr-check

# Check a finished layout again without rerunning the flow
.PHONY: pnr-check
pnr-check:
	$(PNR_NEED_UNIT)
	@echo "pnr: checking the routed design, log in $(PNR_WORK)/check.log"
	@rm -f $(PNR_WORK)/pnr_check.rpt
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath $(SYN_DIR)/pnr_check.tcl) \
		SX_PNR_REPORT=$(PNR_WORK)/pnr_check.rpt > $(PNR_WORK)/check.log 2>&1 \
		|| { tail -20 $(PNR_WORK)/check.log; echo "pnr: $(PNR_UNIT) FAILED (check did not run)"; exit 1; }
	@$(PYTHON) $(SYN_DIR)/pnr_check.py --work $(PNR_WORK) --unit $(PNR_UNIT)
