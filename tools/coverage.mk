# Line and branch coverage of rtl/ and the cover points, merged with verilator_coverage
# from the data that every Verilator run of make test leaves in its run folder.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_MINIMUMS := dv/coverage/cover_points.txt
COVERAGE_LINE_TARGET := 90
COVERAGE_BRANCH_TARGET := 90

.PHONY: coverage coverage-tools
coverage-tools:
	@command -v verilator_coverage > /dev/null || { echo "error: verilator_coverage is not on PATH" >&2; exit 1; }

# every Verilator run of make test, parts included
COVERAGE_RUNS := $(foreach test,$(ALL_TESTS),$(filter $(test):verilator:%,$($(test).RUNS)))

# make test must have run first; a declared run with no data fails the target.
# The report counts the merged data and takes its list of holes from the annotation.
coverage: | coverage-tools
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@$(call job_timer,$(COVERAGE_DIR)/coverage); \
	if [ "$(SIM_COVERAGE)" != yes ]; then echo "error: with SIM_COVERAGE=$(SIM_COVERAGE) the runs collect no coverage" >&2; exit 1; fi; \
	$(PYTHON) tools/coverage_report.py inputs $(COVERAGE_RUNS) > $(COVERAGE_DIR)/inputs.txt; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/inputs.txt) > $(COVERAGE_DIR)/merge.log 2>&1 || \
	  { cat $(COVERAGE_DIR)/merge.log >&2; echo "error: the merge failed" >&2; exit 1; }; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-all --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log 2>&1 || { cat $(COVERAGE_DIR)/annotate.log >&2; echo "error: the annotation failed" >&2; exit 1; }; \
	$(PYTHON) tools/coverage_report.py report $(COVERAGE_DIR)/merged.dat --annotated $(COVERAGE_DIR)/annotated \
	  --exclusions $(COVERAGE_EXCLUSIONS) --cover-points $(COVERAGE_MINIMUMS) \
	  --line-target $(COVERAGE_LINE_TARGET) --branch-target $(COVERAGE_BRANCH_TARGET) \
	  --holes $(COVERAGE_DIR)/holes.txt > $(COVERAGE_DIR)/report.txt && status=0 || status=$$?; \
	cat $(COVERAGE_DIR)/report.txt; exit $$status
