# SymbiYosys runs of the proofs under formal/, one target for each task of each .sby file.
# It can be included by the top-level Makefile or run alone with make -f tools/formal.mk.

BUILD ?= build
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600
FORMAL_SBY := $(sort $(wildcard formal/*/*.sby))
FORMAL_TARGETS :=
include tools/jobs.mk

# Left out of CI: the link unit's bmc to 14 steps, which did not end within the hour,
# the free list's induction proof, which took 1,408 s here and whose assertions CI runs
# to 16 steps (formal-kp_link-free_bmc), and the PFC bmc runs, whose assertions the
# prove runs of kp_pfc show at every depth.
FORMAL_LONG := formal-kp_link-bmc formal-kp_link-free formal-kp_pfc-bmc512 formal-kp_pfc-bmc128

.PHONY: formal formal-full formal-tools
formal-tools:
	@command -v sby > /dev/null || { echo "error: sby is not on PATH" >&2; exit 1; }

# the tasks listed in a .sby file's [tasks] section; a file without tasks is one run
formal_tasks = $(shell awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $$1 }' $(1))

# sby reads its [files] relative to the working folder, so it runs in the proof's folder;
# only a run that ends in PASS passes, and a time-out, error or unknown result fails
define formal_run
.PHONY: formal-$(2)
formal-$(2): | formal-tools
	@mkdir -p $(FORMAL_DIR)
	@$$(call job_timer,$(abspath $(FORMAL_DIR))/$(2)); start=$$$$(date +%s); status=0; cd $(dir $(1)) && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_DIR))/$(2) \
	  $(notdir $(1)) $(3) > $(abspath $(FORMAL_DIR))/$(2).log 2>&1 || status=$$$$?; \
	if [ $$$$status = 0 ] && grep -q 'DONE (PASS' $(abspath $(FORMAL_DIR))/$(2).log; then \
	  echo "formal $(2)  pass  $$$$(( $$$$(date +%s) - start )) s"; \
	else tail -n 20 $(abspath $(FORMAL_DIR))/$(2).log; \
	  echo "formal $(2)  failed (exit $$$$status)  $$$$(( $$$$(date +%s) - start )) s"; exit 1; fi
FORMAL_TARGETS += formal-$(2)
endef

$(foreach sby,$(FORMAL_SBY),$(if $(call formal_tasks,$(sby)),\
  $(foreach task,$(call formal_tasks,$(sby)),$(eval $(call formal_run,$(sby),$(notdir $(basename $(sby)))-$(task),$(task)))),\
  $(eval $(call formal_run,$(sby),$(notdir $(basename $(sby))),))))

FORMAL_CI := $(filter-out $(FORMAL_LONG),$(FORMAL_TARGETS))

formal: $(FORMAL_CI)
	@$(if $(FORMAL_CI),echo "formal: $(words $(FORMAL_CI)) runs passed; not run here: $(or $(filter $(FORMAL_LONG),$(FORMAL_TARGETS)),none)",echo "error: no .sby file under formal/" >&2; exit 1)

formal-full: $(FORMAL_TARGETS)
	@$(if $(FORMAL_TARGETS),echo "formal: $(words $(FORMAL_TARGETS)) runs passed",echo "error: no .sby file under formal/" >&2; exit 1)
