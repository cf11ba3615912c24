# Layout of each build by the stock OpenROAD flow scripts with laypnr as the
# router, from the netlist of make synth-<build>. Each build lays out in
# build/pnr/<build>/, and syn/pnr_check.py judges its reports.

PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := syn/config.mk
PNR_CHECK := syn/pnr_check.py
PNR_CORES ?= 4
PNR_TIMEOUT ?= 5400
PNR_ROUTER ?= $(shell command -v laypnr)
PNR_SYNTH ?= 1
PNR_BUILDS ?= $(BUILDS)

pnr_work = $(abspath $(PNR_DIR)/$(1))
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base

# The flow is a make of its own, so the options of this one are not passed on.
# The netlist and the SDC are copied in as the flow's synthesis results, and -o
# keeps the flow from making them again.
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NICKNAME=$(1) \
  WORK_HOME=$(call pnr_work,$(1)) NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_ROUTER) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(1)/netlist.v) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc

.PHONY: pnr pnr-tools pnr-clean

pnr-tools:
	@test -n "$(PNR_ROUTER)" || { echo "error: laypnr is not on PATH" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" && test -f $(FLOW_HOME)/Makefile \
	  || { echo "error: FLOW_HOME does not point at the OpenROAD flow scripts" >&2; exit 1; }
	@command -v klayout > /dev/null || { echo "error: klayout is not on PATH, so no GDS can be written" >&2; exit 1; }

# A new netlist starts the layout anew. The same netlist takes the flow up
# from its last finished stage.
define pnr_run
.PHONY: pnr-$(1)
pnr-$(1): $(if $(filter 1,$(PNR_SYNTH)),synth-$(1)) | pnr-tools
	@test -s $(SYNTH_DIR)/$(1)/netlist.v || { echo "error: $(SYNTH_DIR)/$(1)/netlist.v is missing" >&2; exit 1; }
	@if ! cmp -s $(SYNTH_DIR)/$(1)/netlist.v $(call pnr_results,$(1))/1_2_yosys.v \
	  || ! cmp -s $(SYNTH_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc; then \
	  rm -rf $(call pnr_work,$(1)); mkdir -p $(call pnr_results,$(1)); \
	  cp -p $(SYNTH_DIR)/$(1)/netlist.v $(call pnr_results,$(1))/1_2_yosys.v; \
	  cp -p $(SYNTH_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc; fi
	@rm -f $(PNR_DIR)/$(1)/summary.txt
	@echo "pnr  $(1)  flow log in $(PNR_DIR)/$(1)/flow.log"
	@start=$$$$(date +%s); status=0; \
	timeout $(PNR_TIMEOUT) $(call pnr_flow,$(1)) finish > $(PNR_DIR)/$(1)/flow.log 2>&1 || status=$$$$?; \
	echo $$$$status > $(PNR_DIR)/$(1)/flow.rc; \
	echo $$$$(( $$$$(date +%s) - start )) > $(PNR_DIR)/$(1)/flow.seconds; \
	$(PYTHON) $(PNR_CHECK) --build $(1) --work $(PNR_DIR)/$(1) --sdc $(SYNTH_SDC) \
	  -o $(PNR_DIR)/$(1)/summary.txt
endef

$(foreach build,$(PNR_BUILDS),$(eval $(call pnr_run,$(build))))

# The builds run one after the other, because each takes PNR_CORES cores,
# and every build is checked before the target fails.
pnr: | pnr-tools
	@status=0; for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || status=1; done; exit $$status

pnr-clean:
	rm -rf $(PNR_DIR)
