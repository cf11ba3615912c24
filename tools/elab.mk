# gatesyn lint of each build: latches, loops, undriven and multiply driven nets

ELAB_DIR := $(BUILD)/elab
CLOCK_GATE_MODULE := kp_clock_gate
PLATFORM_DIR ?= $(if $(FLOW_HOME),$(FLOW_HOME)/platforms/asap7)
ELAB_LIBERTY = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/*_RVT_TT_*.lib*) $(wildcard $(PLATFORM_DIR)/lib/NLDM/fake*.lib))

.PHONY: elab-tools
elab-tools:
	@command -v gatesyn > /dev/null || { echo "error: gatesyn is not on PATH" >&2; exit 1; }

# The synthesis branch of the RAM and clock-gate wrappers instantiates the
# platform's macros and cells, so they are declared as empty modules, which
# the check keeps as black boxes.
$(ELAB_DIR)/cells.v: tools/liberty_stubs.py
	@test -n "$(PLATFORM_DIR)" || { echo "error: FLOW_HOME is not set, so the platform's cells cannot be declared" >&2; exit 1; }
	@test -n "$(ELAB_LIBERTY)" || { echo "error: no Liberty file in $(PLATFORM_DIR)/lib/NLDM" >&2; exit 1; }
	@mkdir -p $(@D)
	@$(PYTHON) tools/liberty_stubs.py -o $@ $(ELAB_LIBERTY)

# a finding may come as a warning with exit status 0, so the log is read too
define elab_build
.PHONY: elab-$(1)
elab-$(1): $(ELAB_DIR)/cells.v | elab-tools
	@test -f $($(1).FILES) || { echo "error: $($(1).FILES) is missing, so $(1) cannot be checked" >&2; exit 1; }
	@mkdir -p $(ELAB_DIR)/$(1)
	@status=0; \
	gatesyn lint --top $(RTL_TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE_MODULE) \
	  --ours $(ELAB_DIR)/cells.v --empty-blackboxes \
	  $(addprefix -G ,$($(1).PARAMS)) $(addprefix +incdir+,$(RTL_INCDIRS)) -f $($(1).FILES) \
	  > $(ELAB_DIR)/$(1)/gatesyn.log 2>&1 || status=1; \
	if [ $$$$status != 0 ] || grep -q -E '^(Warning|ERROR|Error)' $(ELAB_DIR)/$(1)/gatesyn.log; then \
	  cat $(ELAB_DIR)/$(1)/gatesyn.log; echo "elab   $(1)  gatesyn  failed"; exit 1; fi; \
	echo "elab   $(1)  gatesyn  clean"
endef

$(foreach build,$(BUILDS),$(eval $(call elab_build,$(build))))

elab: $(addprefix elab-,$(BUILDS))
