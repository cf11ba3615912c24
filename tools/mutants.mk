# Planted faults from dv/mutants/mutants.csv, each in its own copy of the tree.
# Every copy builds one Verilator model and runs the row's test in it.

MUTANT_DIR := $(BUILD)/mutants
MUTANT_SCRIPT := dv/mutants/mutants.py
MUTANT_TIMEOUT ?= 900
MUTANT_EQY_JOBS ?= 2

# the table is read only when a mutant target is asked for
ifneq ($(filter mutants mutant-%,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell $(PYTHON) $(MUTANT_SCRIPT) ids)
ifeq ($(MUTANT_ROWS),)
$(error no row can be read from dv/mutants/mutants.csv)
endif

# Rows start longest first, by the seconds that run_seconds.txt gives their test, so
# that a long row does not start last when the rows share the job slots with make test.
MUTANT_ORDER := $(shell printf '%s\n' $(MUTANT_ROWS) | awk 'NR == FNR { if ($$0 !~ /^\#/) { split($$2, run, "/"); \
  seconds[run[1]] += $$1 }; next } { split($$0, row, ":"); printf "%d %d %s\n", seconds[row[2]], FNR, $$0 }' $(RUN_SECONDS) - | \
  sort -k1,1nr -k2,2n | cut -d ' ' -f 3)
ifneq ($(sort $(MUTANT_ORDER)),$(sort $(MUTANT_ROWS)))
$(error the rows could not be put in order of their run time)
endif
endif

# A copy takes the shared venv and ccache but not the runtime model, which the
# copy would otherwise build first, and it builds without coverage, which no row
# reads. A failed make in the copy is judged from the run's own files, so its exit
# status is not used here. A row whose test names cases (test:case,case) runs
# those cases only.
# The copies compile with ccache's base folder set above them, so that a copy's
# C++ that its fault leaves unchanged hashes as in every other copy and is taken
# from the cache.
define mutant_run
.PHONY: mutant-$(1)
mutant-$(1): | sim-tools mutant-tools
	@$(PYTHON) $(MUTANT_SCRIPT) prepare $(1) $(MUTANT_DIR)/$(1)
	@if [ ! -f $(MUTANT_DIR)/$(1)/verdict ]; then \
	  $(if $(3),COCOTB_TEST_FILTER='[.]($(subst $(comma),|,$(3)))\b') CCACHE_BASEDIR=$(abspath $(MUTANT_DIR)) \
	  $(MAKE) --no-print-directory -C $(MUTANT_DIR)/$(1) VENV=$(abspath $(VENV)) \
	    CCACHE_DIR=$(abspath $(BUILD))/ccache VERILATOR_PRIME= SIM_COVERAGE=no TEST_TIMEOUT=$(MUTANT_TIMEOUT) \
	    run.$(2).verilator > $(MUTANT_DIR)/$(1)/make.log 2>&1 || true; fi
	@$(PYTHON) $(MUTANT_SCRIPT) judge --jobs $(MUTANT_EQY_JOBS) $(1) $(MUTANT_DIR)/$(1)
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_run,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))),$(word 3,$(subst :, ,$(row))))))

.PHONY: mutants mutant-tools
mutant-tools:
	@for tool in shuf eqy; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; done

mutants: $(foreach row,$(MUTANT_ORDER),mutant-$(word 1,$(subst :, ,$(row))))
	@$(PYTHON) $(MUTANT_SCRIPT) report $(MUTANT_DIR)
