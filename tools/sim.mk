# cocotb runs on Verilator and, for tests marked SIGNOFF, on Poppy

TEST_TIMEOUT ?= 1800
TEST_SEED ?= 1
COCOTB_ENV := $(BUILD)/cocotb.env
SIM_TIMESCALE := 1ns/1ps

empty :=
space := $(empty) $(empty)
comma := ,

# source arguments: .f lists go behind -f, the checkers come last
sim_sources = $(foreach source,$(filter-out $(CHECKERS),$($(1).SOURCES)) $(wildcard $(CHECKERS)),$(if $(filter %.f,$(source)),-f $(source),$(source)))
sim_design_args = --top $($(1).TOP) $(addprefix -G,$($(1).PARAMS)) \
  $(addprefix +incdir+,$(RTL_INCDIRS) $($(1).INCDIRS)) $(addprefix +define+,$($(1).DEFINES)) \
  $(call sim_sources,$(1))
sim_key = $(subst =,~,$(subst $(space),|,$(strip $($(1).TOP) $($(1).PARAMS) $($(1).INCDIRS) $($(1).DEFINES) $(call sim_sources,$(1)))))

VERILATOR_BUILD_FLAGS := --cc --exe --vpi --public-flat-rw --prefix Vtop -o Vtop \
  --assert --timing --timescale $(SIM_TIMESCALE) -Wno-fatal -Werror-IMPLICIT --x-assign unique --x-initial unique
VERILATOR_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(1)

# Line and branch coverage and the checkers' cover points are collected in every
# Verilator run, each into coverage.dat of its run folder, for make coverage.
# The cover points of the test plan are bound into the top-level models only.
SIM_COVERAGE ?= yes
COVER_POINTS := dv/checkers/covers.f
ifeq ($(SIM_COVERAGE),yes)
VERILATOR_BUILD_FLAGS += --coverage-line --coverage-user
VERILATOR_COVERAGE = +verilator+coverage+file+$(1)/coverage.dat
sim_covers = $(if $(filter $(RTL_TOP),$($(1).TOP)),-f $(COVER_POINTS))
endif

# WAVES=1 dumps waveforms into the run folder
ifneq ($(WAVES),)
VERILATOR_BUILD_FLAGS += --trace-fst --trace-structs
VERILATOR_WAVES = --trace --trace-file $(1)/waves.fst
POPPY_WAVES = -vcd $(1)/waves.vcd
endif

# -O1 compiled the KP1 model in 60 % of the time of the default -Os, and ran it faster.
# Models share Verilator's runtime objects through ccache where it is installed.
# One empty model is built first so that the others find the runtime in the cache.
HAVE_CCACHE := $(if $(shell command -v ccache),yes)
VERILATOR_MAKE_FLAGS := OPT_FAST=-O1 $(if $(HAVE_CCACHE),OBJCACHE=ccache)
VERILATOR_PRIME := $(if $(HAVE_CCACHE),$(BUILD)/verilator-runtime/obj/Vtop)
export CCACHE_DIR := $(abspath $(BUILD))/ccache

# the same top, parameters and sources share one model, built under the first such test
define sim_test

$(1).SEED ?= $(TEST_SEED)
$(1).ENV = COCOTB_TEST_MODULES=$(subst $(space),$(comma),$(strip $($(1).MODULE))) \
  COCOTB_TOPLEVEL=$($(1).TOP) TOPLEVEL_LANG=verilog COCOTB_RANDOM_SEED=$$($(1).SEED) \
  PYTHONPATH=$(abspath $($(1).DIR)):$(abspath dv)$$$${PYTHONPATH:+:$$$$PYTHONPATH}
$$(if $$(MODEL_OWNER.$$(call sim_key,$(1))),,$$(eval MODEL_OWNER.$$(call sim_key,$(1)) := $(1)))
$(1).MODEL := $(BUILD)/$$(MODEL_OWNER.$$(call sim_key,$(1)))/verilator

ifeq ($$($(1).MODEL),$(BUILD)/$(1)/verilator)
$(BUILD)/$(1)/verilator/config: FORCE | sim-tools
	@mkdir -p $$(@D)
	@{ echo '$$(VERILATOR_BUILD_FLAGS) $$(call sim_design_args,$(1)) $$(call sim_covers,$(1))'; verilator --version; cocotb-config --version; } > $$@.new
	@if cmp -s $$@.new $$@; then rm $$@.new; else mv $$@.new $$@; fi

$(BUILD)/$(1)/verilator/obj/Vtop: $(BUILD)/$(1)/verilator/config | $(COCOTB_ENV) $(VERILATOR_PRIME)
	@echo "build  $(1)  verilator"
	@rm -rf $$(@D) && mkdir -p $$(@D) && . $(COCOTB_ENV) && \
	verilator $$(VERILATOR_BUILD_FLAGS) -Mdir $$(@D) $$(call sim_design_args,$(1)) $$(call sim_covers,$(1)) \
	  -LDFLAGS "-Wl,-rpath,$$$$COCOTB_LIB_DIR -L$$$$COCOTB_LIB_DIR -lcocotbvpi_verilator" \
	  $$$$COCOTB_SHARE/lib/verilator/verilator.cpp > $(BUILD)/$(1)/verilator/build.log 2>&1 && \
	$$(MAKE) -s -C $$(@D) -f Vtop.mk $$(VERILATOR_MAKE_FLAGS) >> $(BUILD)/$(1)/verilator/build.log 2>&1 && touch $$@ && \
	{ echo '$$@:' $$$$(sed -e 's/^[^:]*://' $$(@D)/Vtop__ver.d); sed -e 's/^[^:]*://' $$(@D)/Vtop__ver.d | tr ' ' '\n' | sed -e '/^$$$$/d' -e 's/$$$$/:/'; } > $(BUILD)/$(1)/verilator/deps.mk || \
	{ rm -f $$@; echo "build  $(1)  verilator  failed, see $(BUILD)/$(1)/verilator/build.log"; }

-include $(BUILD)/$(1)/verilator/deps.mk
endif

run.$(1).verilator: $$($(1).MODEL)/obj/Vtop FORCE | $(COCOTB_ENV)
	@mkdir -p $(BUILD)/$(1)/verilator
	@cd $(BUILD)/$(1)/verilator && rm -f results.xml sim.log rc seconds coverage.dat && date +%s > start
	@. $(COCOTB_ENV) && if [ -x $$< ]; then \
	  env $$($(1).ENV) COCOTB_TRUST_INERTIAL_WRITES=1 COCOTB_RESULTS_FILE=$(abspath $(BUILD)/$(1)/verilator/results.xml) \
	    timeout --kill-after=60 $(TEST_TIMEOUT) $$< $$(call VERILATOR_RUN_FLAGS,$$($(1).SEED)) $$(call VERILATOR_WAVES,$(BUILD)/$(1)/verilator) \
	    $$(call VERILATOR_COVERAGE,$(abspath $(BUILD)/$(1)/verilator)) > $(BUILD)/$(1)/verilator/sim.log 2>&1 \
	    && echo 0 > $(BUILD)/$(1)/verilator/rc || echo $$$$? > $(BUILD)/$(1)/verilator/rc; \
	else echo "model build failed, see $$($(1).MODEL)/build.log" > $(BUILD)/$(1)/verilator/sim.log; echo build > $(BUILD)/$(1)/verilator/rc; fi
	@echo $$$$(( $$$$(date +%s) - $$$$(cat $(BUILD)/$(1)/verilator/start) )) > $(BUILD)/$(1)/verilator/seconds
	@echo "run    $(1)  verilator  exit $$$$(cat $(BUILD)/$(1)/verilator/rc)  $$$$(cat $(BUILD)/$(1)/verilator/seconds) s"

$(1).RUNS := $(1):verilator:$(BUILD)/$(1)/verilator
$(1).RUN_TARGETS := run.$(1).verilator

ifneq ($$(filter yes,$$($(1).SIGNOFF)),)
# a failed cocotb test still exits 0 here, so results.xml decides;
# the first assertion error ends the run so that cocotb fails the test it hit
run.$(1).poppy: FORCE | $(COCOTB_ENV)
	@mkdir -p $(BUILD)/$(1)/poppy
	@cd $(BUILD)/$(1)/poppy && rm -f results.xml sim.log rc seconds && date +%s > start
	@. $(COCOTB_ENV) && env $$($(1).ENV) COCOTB_RESULTS_FILE=$(abspath $(BUILD)/$(1)/poppy/results.xml) \
	  timeout --kill-after=60 $(TEST_TIMEOUT) poppy sim $$(call sim_design_args,$(1)) --timescale $(SIM_TIMESCALE) \
	    -vpi $$$$COCOTB_VPI_ICARUS --seed $$($(1).SEED) --stop-after-errors 1 \
	    --two-state=random:$$($(1).SEED) --two-state-module $($(1).TOP) $$(call POPPY_WAVES,$(BUILD)/$(1)/poppy) \
	    > $(BUILD)/$(1)/poppy/sim.log 2>&1 \
	  && echo 0 > $(BUILD)/$(1)/poppy/rc || echo $$$$? > $(BUILD)/$(1)/poppy/rc
	@echo $$$$(( $$$$(date +%s) - $$$$(cat $(BUILD)/$(1)/poppy/start) )) > $(BUILD)/$(1)/poppy/seconds
	@echo "run    $(1)  poppy  exit $$$$(cat $(BUILD)/$(1)/poppy/rc)  $$$$(cat $(BUILD)/$(1)/poppy/seconds) s"

$(1).RUNS += $(1):poppy:$(BUILD)/$(1)/poppy
$(1).RUN_TARGETS += run.$(1).poppy
endif

.PHONY: test-$(1) run.$(1).verilator run.$(1).poppy
test-$(1): $$($(1).RUN_TARGETS)
	@$(PYTHON) tools/results.py --known $(KNOWN_ISSUES) $$($(1).RUNS)

endef

$(foreach test,$(ALL_TESTS),$(eval $(call sim_test,$(test))))

$(BUILD)/verilator-runtime/obj/Vtop: | $(COCOTB_ENV)
	@mkdir -p $(@D)
	@echo 'module kp_runtime; endmodule' > $(@D)/../kp_runtime.v
	@. $(COCOTB_ENV) && \
	verilator $(VERILATOR_BUILD_FLAGS) -Mdir $(@D) --top kp_runtime $(@D)/../kp_runtime.v \
	  -LDFLAGS "-Wl,-rpath,$$COCOTB_LIB_DIR -L$$COCOTB_LIB_DIR -lcocotbvpi_verilator" \
	  $$COCOTB_SHARE/lib/verilator/verilator.cpp > $(@D)/../build.log 2>&1 && \
	$(MAKE) -s -C $(@D) -f Vtop.mk $(VERILATOR_MAKE_FLAGS) >> $(@D)/../build.log 2>&1 || \
	echo "build  runtime  verilator  failed, see $(@D)/../build.log"

.PHONY: sim-tools
sim-tools:
	@for tool in verilator poppy cocotb-config timeout; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; done

# cocotb's libraries, read once a run
$(COCOTB_ENV): FORCE | sim-tools
	@mkdir -p $(@D)
	@{ echo "export COCOTB_LIB_DIR='$$(cocotb-config --lib-dir)'"; \
	   echo "export COCOTB_SHARE='$$(cocotb-config --share)'"; \
	   echo "export COCOTB_VPI_ICARUS='$$(cocotb-config --lib-name-path vpi icarus)'"; \
	   echo "export PYGPI_PYTHON_BIN='$$(cocotb-config --python-bin)'"; \
	   echo "export GPI_USERS='$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)'"; } > $@.new
	@mv $@.new $@

# the sign-off runs need no model build, so they are started first
test: $(filter run.%.poppy,$(foreach test,$(ALL_TESTS),$($(test).RUN_TARGETS))) \
  $(filter run.%.verilator,$(foreach test,$(ALL_TESTS),$($(test).RUN_TARGETS))) | sim-tools
	@$(if $(ALL_TESTS),,echo "error: no test is declared in dv/units/*/unit.mk or dv/top/unit.mk" >&2; exit 1)
	@$(PYTHON) tools/results.py --known $(KNOWN_ISSUES) $(foreach test,$(ALL_TESTS),$($(test).RUNS))
