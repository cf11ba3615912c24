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

# Two passes per build. The first holds the clock-gate wrapper as a black box
# and refuses latches, loops and undriven or multiply driven nets. A black box
# may pass its enable to its clock output, so that pass reports every register
# that drives a gate enable as clocking a block (SV-258); those lines are not
# counted there. The second pass takes the gate as a plain wire from clk, which
# is how the wrapper behaves at the clock edge, and counts every warning, so a
# real race at a clock still fails the check.
$(ELAB_DIR)/gate_wire.v:
	@mkdir -p $(@D)
	@printf '%s\n' 'module $(CLOCK_GATE_MODULE) (' '  input wire clk,' '  input wire gate_en,' \
	  '  input wire test_en,' '  output wire gate_clk' ');' '  assign gate_clk = clk;' 'endmodule' > $@

$(ELAB_DIR)/cells_wire.v: $(ELAB_DIR)/cells.v $(ELAB_DIR)/gate_wire.v
	@cat $^ > $@

define elab_build
.PHONY: elab-$(1)
elab-$(1): $(ELAB_DIR)/cells.v $(ELAB_DIR)/cells_wire.v | elab-tools
	@test -f $($(1).FILES) || { echo "error: $($(1).FILES) is missing, so $(1) cannot be checked" >&2; exit 1; }
	@mkdir -p $(ELAB_DIR)/$(1)
	@grep -v '/$(CLOCK_GATE_MODULE)\.v$$$$' $($(1).FILES) > $(ELAB_DIR)/$(1)/files_wire.f
	@$$(call job_timer,$(ELAB_DIR)/$(1)/gatesyn); status=0; \
	gatesyn lint --top $(RTL_TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE_MODULE) \
	  --ours $(ELAB_DIR)/cells.v --empty-blackboxes \
	  $(addprefix -G ,$($(1).PARAMS)) $(addprefix +incdir+,$(RTL_INCDIRS)) -f $($(1).FILES) \
	  > $(ELAB_DIR)/$(1)/gatesyn.log 2>&1 || status=1; \
	gatesyn lint --top $(RTL_TOP) --rules chip --no-latches \
	  --ours $(ELAB_DIR)/cells_wire.v --empty-blackboxes \
	  $(addprefix -G ,$($(1).PARAMS)) $(addprefix +incdir+,$(RTL_INCDIRS)) -f $(ELAB_DIR)/$(1)/files_wire.f \
	  > $(ELAB_DIR)/$(1)/gatesyn_wire.log 2>&1 || status=1; \
	if [ $$$$status != 0 ] \
	  || grep -E '^(Warning|ERROR|Error)' $(ELAB_DIR)/$(1)/gatesyn.log | grep -q -v -E '\[SV-(258|291)\]' \
	  || grep -q -E '^(Warning|ERROR|Error)' $(ELAB_DIR)/$(1)/gatesyn_wire.log; then \
	  cat $(ELAB_DIR)/$(1)/gatesyn.log $(ELAB_DIR)/$(1)/gatesyn_wire.log; echo "elab   $(1)  gatesyn  failed"; exit 1; fi; \
	echo "elab   $(1)  gatesyn  clean"
endef

$(foreach build,$(BUILDS),$(eval $(call elab_build,$(build))))

elab: $(addprefix elab-,$(BUILDS))
