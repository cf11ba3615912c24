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

VERILATOR_BUILD_FLAGS := --cc --exe --vpi --prefix Vtop -o Vtop \
  --assert --timing --timescale $(SIM_TIMESCALE) -Wno-fatal -Werror-IMPLICIT --x-assign unique --x-initial unique
# The top-level models make public only the internals that sim_public.vlt names,
# which runs them faster than --public-flat-rw, and unit models keep every signal
# public for their benches.
SIM_PUBLIC := tools/sim_public.vlt
sim_public = $(if $(filter $(RTL_TOP),$($(1).TOP)),$(SIM_PUBLIC),--public-flat-rw)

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
# Empty models are built first so that the others find the runtime in the cache.
# A built model keeps its executable and sources only: the precompiled headers and
# objects are about 300 MB a model, and a CI run builds over forty models and copies.
HAVE_CCACHE := $(if $(shell command -v ccache),yes)
VERILATOR_MAKE_FLAGS := OPT_FAST=-O1 $(if $(HAVE_CCACHE),OBJCACHE=ccache)
VERILATOR_PRIME := $(if $(HAVE_CCACHE),$(BUILD)/verilator-runtime/obj/Vtop $(BUILD)/verilator-runtime-timing/obj/Vtop)
export CCACHE_DIR := $(abspath $(BUILD))/ccache

# one Verilator run of test $(1) in folder $(2), with the cocotb filter $(1).FILTER.$(2) if one is set
define verilator_run
run.$(1).$(2): $$($(1).MODEL)/obj/Vtop FORCE | $(COCOTB_ENV)
	@mkdir -p $(BUILD)/$(1)/$(2)
	@cd $(BUILD)/$(1)/$(2) && rm -f results.xml sim.log rc seconds coverage.dat && date +%s > start
	@. $(COCOTB_ENV) && if [ -x $$< ]; then \
	  env $$($(1).ENV) $$(if $$($(1).FILTER.$(2)),COCOTB_TEST_FILTER='$$($(1).FILTER.$(2))') \
	    COCOTB_TRUST_INERTIAL_WRITES=1 COCOTB_RESULTS_FILE=$(abspath $(BUILD)/$(1)/$(2)/results.xml) \
	    timeout --kill-after=60 $(TEST_TIMEOUT) $$< $$(call VERILATOR_RUN_FLAGS,$$($(1).SEED)) $$(call VERILATOR_WAVES,$(BUILD)/$(1)/$(2)) \
	    $$(call VERILATOR_COVERAGE,$(abspath $(BUILD)/$(1)/$(2))) > $(BUILD)/$(1)/$(2)/sim.log 2>&1 \
	    && echo 0 > $(BUILD)/$(1)/$(2)/rc || echo $$$$? > $(BUILD)/$(1)/$(2)/rc; \
	else echo "model build failed, see $$($(1).MODEL)/build.log" > $(BUILD)/$(1)/$(2)/sim.log; echo build > $(BUILD)/$(1)/$(2)/rc; fi
	@echo $$$$(( $$$$(date +%s) - $$$$(cat $(BUILD)/$(1)/$(2)/start) )) > $(BUILD)/$(1)/$(2)/seconds
	@echo "run    $(1)  $(2)  exit $$$$(cat $(BUILD)/$(1)/$(2)/rc)  $$$$(cat $(BUILD)/$(1)/$(2)/seconds) s"

.PHONY: run.$(1).$(2)
endef

# A recipe that calls make runs under make -n too, so a model build is skipped
# there rather than left behind empty.
DRY_RUN = $(findstring n,$(firstword -$(MAKEFLAGS)))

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
	@{ echo '$$(VERILATOR_BUILD_FLAGS) $$(call sim_public,$(1)) $$(call sim_design_args,$(1)) $$(call sim_covers,$(1))'; \
	  $$(if $$(filter $(SIM_PUBLIC),$$(call sim_public,$(1))),cat $(SIM_PUBLIC);) verilator --version; cocotb-config --version; } > $$@.new
	@if cmp -s $$@.new $$@; then rm $$@.new; else mv $$@.new $$@; fi

$(BUILD)/$(1)/verilator/obj/Vtop: $(BUILD)/$(1)/verilator/config | $(COCOTB_ENV) $(VERILATOR_PRIME)
	@echo "build  $(1)  verilator"
	@[ -z "$$(DRY_RUN)" ] || exit 0; $$(call job_timer,$(BUILD)/$(1)/verilator/build); \
	rm -rf $$(@D) && mkdir -p $$(@D) && . $(COCOTB_ENV) && \
	verilator $$(VERILATOR_BUILD_FLAGS) $$(call sim_public,$(1)) -Mdir $$(@D) $$(call sim_design_args,$(1)) $$(call sim_covers,$(1)) \
	  -LDFLAGS "-Wl,-rpath,$$$$COCOTB_LIB_DIR -L$$$$COCOTB_LIB_DIR -lcocotbvpi_verilator" \
	  $$$$COCOTB_SHARE/lib/verilator/verilator.cpp > $(BUILD)/$(1)/verilator/build.log 2>&1 && \
	$$(MAKE) -s -C $$(@D) -f Vtop.mk $$(VERILATOR_MAKE_FLAGS) >> $(BUILD)/$(1)/verilator/build.log 2>&1 && touch $$@ && \
	find $$(@D) -maxdepth 1 -type f \( -name '*.gch' -o -name '*.o' -o -name '*.a' \) -delete && \
	{ echo '$$@:' $$$$(sed -e 's/^[^:]*://' $$(@D)/Vtop__ver.d); sed -e 's/^[^:]*://' $$(@D)/Vtop__ver.d | tr ' ' '\n' | sed -e '/^$$$$/d' -e 's/$$$$/:/'; } > $(BUILD)/$(1)/verilator/deps.mk || \
	{ rm -f $$@; echo "build  $(1)  verilator  failed, see $(BUILD)/$(1)/verilator/build.log, which ends:"; \
	  tail -n 4 $(BUILD)/$(1)/verilator/build.log | cut -c 1-200 | sed -e 's/^/    /'; }

-include $(BUILD)/$(1)/verilator/deps.mk
endif

$$(eval $$(call verilator_run,$(1),verilator))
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

.PHONY: run.$(1).verilator run.$(1).poppy

endef

$(foreach test,$(ALL_TESTS),$(eval $(call sim_test,$(test))))

# A test with PARTS runs in make test as one Verilator run per part, all on its
# model. Part k runs the cases named by the k-th word of PARTS (function names
# separated by commas), and a last part runs every case that no word names, so a
# case added later still runs. run.<test>.verilator stays the whole run, which the
# planted faults use, and a COCOTB_TEST_FILTER from the environment also runs it whole.
part_cases = $(subst $(comma),|,$(1))
define sim_parts
$(1).PART_FOLDERS := $(foreach k,$(shell seq $(words $($(1).PARTS) rest)),verilator-$(k))
$(foreach k,$(shell seq $(words $($(1).PARTS))),$(eval $(1).FILTER.verilator-$(k) := [.]($(call part_cases,$(word $(k),$($(1).PARTS))))\b))
$(1).FILTER.verilator-$(words $($(1).PARTS) rest) := ^(?!.*[.]($(call part_cases,$(subst $(space),$(comma),$(strip $($(1).PARTS)))))\b)
$$(foreach folder,$$($(1).PART_FOLDERS),$$(eval $$(call verilator_run,$(1),$$(folder))))
$(1).RUNS := $$(filter-out $(1):verilator:%,$$($(1).RUNS)) $$(foreach folder,$$($(1).PART_FOLDERS),$(1):verilator:$(BUILD)/$(1)/$$(folder))
$(1).RUN_TARGETS := $$(filter-out run.$(1).verilator,$$($(1).RUN_TARGETS)) $$(addprefix run.$(1).,$$($(1).PART_FOLDERS))
endef

ifeq ($(COCOTB_TEST_FILTER),)
$(foreach test,$(ALL_TESTS),$(if $($(test).PARTS),$(eval $(call sim_parts,$(test)))))
endif

define sim_test_target
.PHONY: test-$(1)
test-$(1): $$($(1).RUN_TARGETS)
	@$(PYTHON) tools/results.py --known $(KNOWN_ISSUES) $$($(1).RUNS)
endef
$(foreach test,$(ALL_TESTS),$(eval $(call sim_test_target,$(test))))

# Verilator builds its runtime with or without timing support, as the design
# needs, so one empty model is built each way.
RUNTIME_SOURCE.verilator-runtime := module kp_runtime; endmodule
RUNTIME_SOURCE.verilator-runtime-timing := module kp_runtime; initial \#1; endmodule

define verilator_prime
$(BUILD)/$(1)/obj/Vtop: | $(COCOTB_ENV)
	@mkdir -p $$(@D)
	@echo '$$(RUNTIME_SOURCE.$(1))' > $$(@D)/../kp_runtime.v
	@[ -z "$$(DRY_RUN)" ] || exit 0; $$(call job_timer,$(BUILD)/$(1)/build); . $(COCOTB_ENV) && \
	verilator $$(VERILATOR_BUILD_FLAGS) -Mdir $$(@D) --top kp_runtime $$(@D)/../kp_runtime.v \
	  -LDFLAGS "-Wl,-rpath,$$$$COCOTB_LIB_DIR -L$$$$COCOTB_LIB_DIR -lcocotbvpi_verilator" \
	  $$$$COCOTB_SHARE/lib/verilator/verilator.cpp > $$(@D)/../build.log 2>&1 && \
	$$(MAKE) -s -C $$(@D) -f Vtop.mk $$(VERILATOR_MAKE_FLAGS) >> $$(@D)/../build.log 2>&1 || \
	echo "build  $(1)  verilator  failed, see $$(@D)/../build.log"
endef
$(foreach prime,verilator-runtime verilator-runtime-timing,$(eval $(call verilator_prime,$(prime))))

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

# Runs start longest first, from the seconds of an earlier make test, so that
# no long run starts last. A run that is not listed there starts before them.
RUN_SECONDS := tools/run_seconds.txt
ifeq ($(wildcard $(RUN_SECONDS)),)
$(error $(RUN_SECONDS) is missing, see tools/README.rst)
endif
ALL_RUN_TARGETS := $(foreach test,$(ALL_TESTS),$($(test).RUN_TARGETS))
TIMED_RUN_TARGETS := $(addprefix run.,$(subst /,.,$(shell sed -e '/^\#/d' -e 's/^[0-9]* *//' $(RUN_SECONDS))))
RUN_ORDER := $(filter-out $(TIMED_RUN_TARGETS),$(ALL_RUN_TARGETS)) $(filter $(ALL_RUN_TARGETS),$(TIMED_RUN_TARGETS))
ALL_RUNS := $(foreach test,$(ALL_TESTS),$($(test).RUNS))

test: $(RUN_ORDER) | sim-tools
	@$(if $(ALL_TESTS),,echo "error: no test is declared in dv/units/*/unit.mk or dv/top/unit.mk" >&2; exit 1)
	@$(PYTHON) tools/results.py --known $(KNOWN_ISSUES) $(ALL_RUNS)

# writes the seconds of the last make test into the start order
.PHONY: run-seconds
run-seconds:
	@$(PYTHON) tools/results.py --known $(KNOWN_ISSUES) --write-seconds $(RUN_SECONDS) $(ALL_RUNS)
	@echo "wrote $(RUN_SECONDS)"
