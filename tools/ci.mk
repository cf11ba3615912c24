# The phases of CI in one job server, run as make -f tools/ci.mk from the repository root.
# Lint, the elaboration check, the tests, the proofs and the planted faults start
# together and share the job slots, and coverage follows the tests.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.SUFFIXES:

BUILD ?= build
JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

CI_PHASES := formal test mutants lint elab coverage

.PHONY: ci-phases $(addprefix ci-,$(CI_PHASES))
ci-phases: $(addprefix ci-,$(CI_PHASES))

# Every phase runs to its end whatever another gives. Its log is build/ci-<phase>.log
# and its exit status build/ci-<phase>.rc, which .ci/run reads, and a phase without an
# rc file has failed.
$(addprefix ci-,$(CI_PHASES)): ci-%:
	@mkdir -p $(BUILD) && rm -f $(BUILD)/ci-$*.rc
	@echo "ci: make $* started"
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f Makefile $* < /dev/null > $(BUILD)/ci-$*.log 2>&1 || status=$$?; \
	echo $$status > $(BUILD)/ci-$*.rc; \
	echo "ci: make $* ended, exit $$status, $$(( $$(date +%s) - start )) s"

# coverage reads the runs that make test leaves
ci-coverage: ci-test
