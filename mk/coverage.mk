# Line, branch and cover-point coverage of make test

# The top-level testbenches of make test are built with line and user
# coverage, and every run writes its own file under COVERAGE_DATA. The
# per-lane files of the shifter and the node-processor lane are left out of
# the top-level builds and measured in the test-shift and test-np benches
# instead. Other unit benches and mutant copies are not instrumented.
COVERAGE          ?= 1
COVERAGE_BUILD    := $(BUILD)/coverage
COVERAGE_DATA     := $(COVERAGE_BUILD)/data
COVERAGE_UNITS    := test-shift test-np
COVERAGE_TARGETS  := test-top test-faults test-lookaside-top $(COVERAGE_UNITS)
COVERAGE_MIN      ?= 90
COVERAGE_LISTS    := rtl/sx_ldpc_inline.f rtl/sx_ldpc_lookaside.f
VERILATOR_COVERAGE ?= verilator_coverage

TB_COVERAGE_OFF   := dv/coverage/top_coverage_off.vlt
TB_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(TB_COVERAGE_OFF))
TB_COVERAGE_SOURCES := $(TB_COVERAGE_OFF) dv/coverage/sx_cover_points.sv dv/coverage/sx_cover_bind.sv \
	dv/coverage/sx_cover_la_points.sv dv/coverage/sx_cover_la_bind.sv dv/coverage/sx_cover_tb_points.sv
# The report keeps only the points of the files in TB_COVERAGE_OFF from the
# unit runs
UNIT_COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line)

# List the coverage file of a unit run and give its plusarg:
# $(call unit_coverage_list,TARGET) and $(call unit_coverage_plusarg,TARGET)
unit_coverage_list = $(if $(filter 1,$(COVERAGE)),rm -rf $(COVERAGE_DATA)/$(1) \
	&& mkdir -p $(COVERAGE_DATA)/$(1) && echo $(1).dat > $(COVERAGE_DATA)/$(1)/expected.txt,true)
unit_coverage_plusarg = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVERAGE_DATA)/$(1)/$(1).dat)

TB_COVERAGE_FILES   := $(if $(filter 1,$(COVERAGE)),dv/coverage/sx_cover_points.sv \
	dv/coverage/sx_cover_bind.sv dv/coverage/sx_cover_tb_points.sv)
LA_COVERAGE_FILES   := $(if $(filter 1,$(COVERAGE)),dv/coverage/sx_cover_la_points.sv \
	dv/coverage/sx_cover_la_bind.sv)

.PHONY: coverage

# Mutant copies run their unit targets without instrumentation
test-mutants mutants: export COVERAGE := 0

# Merge the top-level and unit runs of make test, apply the exclusions and
# report. Each unit figure and cover point is a case line, so a miss listed
# in the known issues is shown but does not fail the target.
coverage:
	@rm -rf $(COVERAGE_BUILD)/results
	@mkdir -p $(COVERAGE_BUILD)/results
	@start=$$(date +%s); status=0; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_DATA) --targets "$(COVERAGE_TARGETS)" \
		--unit-targets "$(COVERAGE_UNITS)" \
		--filelists "$(COVERAGE_LISTS)" --exclusions dv/coverage/exclusions.txt \
		--points dv/coverage/cover_points.txt --top-off $(TB_COVERAGE_OFF) --minimum $(COVERAGE_MIN) \
		--tool $(VERILATOR_COVERAGE) --out $(COVERAGE_BUILD) \
		--results $(COVERAGE_BUILD)/results/coverage.txt; \
	echo $$? > $(COVERAGE_BUILD)/results/coverage.rc; \
	$(PYTHON) scripts/test_summary.py --results $(COVERAGE_BUILD)/results --targets coverage \
		--known dv/known_issues.txt || status=1; \
	echo "== coverage took $$(( $$(date +%s) - start )) s"; exit $$status
