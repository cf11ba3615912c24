SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := test
.DELETE_ON_ERROR:
.SUFFIXES:

JOBS ?= $(shell nproc)
MAKEFLAGS += --no-builtin-rules --output-sync=target
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

BUILD := build
VENV ?= $(BUILD)/venv
PYTHON ?= python3

# the project venv comes first when it exists
ifneq ($(wildcard $(VENV)/bin/python),)
export PATH := $(abspath $(VENV))/bin:$(PATH)
export VIRTUAL_ENV := $(abspath $(VENV))
endif

# builds
RTL_TOP := kp_top
RTL_INCDIRS := rtl/include
CHECKERS := dv/checkers/checkers.f
KNOWN_ISSUES := dv/known_issues.txt
BUILDS := kp1 kp4
kp1.FILES := rtl/kp1.f
kp1.PARAMS := NUM_PORTS=1 MAC_W=512
kp4.FILES := rtl/kp4.f
kp4.PARAMS := NUM_PORTS=4 MAC_W=128

# test declarations
UNIT_MKS := $(sort $(wildcard dv/units/*/unit.mk)) $(wildcard dv/top/unit.mk)
ALL_TESTS :=

define include_unit
TESTS :=
include $(1)
$$(foreach test,$$(TESTS),$$(eval $$(test).DIR ?= $(patsubst %/,%,$(dir $(1)))))
ALL_TESTS += $$(TESTS)
endef
$(foreach unit_mk,$(UNIT_MKS),$(eval $(call include_unit,$(unit_mk))))

ifneq ($(words $(ALL_TESTS)),$(words $(sort $(ALL_TESTS))))
$(error a test name is declared twice: $(ALL_TESTS))
endif

include tools/jobs.mk
include tools/lint.mk
include tools/elab.mk
include tools/sim.mk
include tools/formal.mk
include tools/mutants.mk
include tools/synth.mk
include tools/pnr.mk
include tools/coverage.mk
include tools/signoff.mk

.PHONY: lint elab test check-tools clean FORCE
FORCE:

check-tools: lint-tools elab-tools sim-tools formal-tools mutant-tools coverage-tools
	@echo "every tool is on PATH"

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/coverage $(BUILD)/formal $(BUILD)/mutants $(BUILD)/cocotb.env $(addprefix $(BUILD)/,$(ALL_TESTS))
