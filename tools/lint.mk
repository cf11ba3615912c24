# Verilator and slang lint of each build's RTL; the checkers are not linted here

LINT_WAIVERS := tools/lint_waivers.vlt
LINT_DIR := $(BUILD)/lint

.PHONY: lint-tools
lint-tools:
	@for tool in verilator slang; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; done

# a waiver without a reason above it stops the lint
$(LINT_DIR)/waivers.vlt $(LINT_DIR)/waivers.slang &: $(LINT_WAIVERS)
	@mkdir -p $(@D)
	@awk -v slang=$(LINT_DIR)/waivers.slang ' \
	  BEGIN { printf "" > slang } \
	  /^[[:space:]]*$$/ { reason = 0; next } \
	  /^[[:space:]]*\/\/[[:space:]]*slang:/ { \
	    if (!reason) { printf "%s:%d: a waiver without a reason\n", FILENAME, FNR; bad = 1 } \
	    sub(/^[[:space:]]*\/\/[[:space:]]*slang:[[:space:]]*/, ""); print > slang; next } \
	  /^[[:space:]]*\/\// { reason = 1; next } \
	  /^[[:space:]]*lint_off/ && !reason { printf "%s:%d: a waiver without a reason\n", FILENAME, FNR; bad = 1 } \
	  END { exit bad }' $< && cp $< $(LINT_DIR)/waivers.vlt

define lint_build
.PHONY: lint-$(1) lint-$(1)-verilator lint-$(1)-slang
lint-$(1): lint-$(1)-verilator lint-$(1)-slang

lint-$(1)-verilator: $(LINT_DIR)/waivers.vlt | lint-tools
	@test -f $($(1).FILES) || { echo "error: $($(1).FILES) is missing, so $(1) cannot be linted" >&2; exit 1; }
	@mkdir -p $(LINT_DIR)/$(1)
	@$$(call job_timer,$(LINT_DIR)/$(1)/verilator); status=0; \
	verilator --lint-only -Wall $(LINT_DIR)/waivers.vlt --top-module $(RTL_TOP) $(addprefix -G,$($(1).PARAMS)) \
	  $(addprefix +incdir+,$(RTL_INCDIRS)) -f $($(1).FILES) > $(LINT_DIR)/$(1)/verilator.log 2>&1 || status=1; \
	if [ $$$$status != 0 ] || grep -q -E '^%(Warning|Error)' $(LINT_DIR)/$(1)/verilator.log; then \
	  cat $(LINT_DIR)/$(1)/verilator.log; echo "lint   $(1)  verilator  failed"; exit 1; fi; \
	echo "lint   $(1)  verilator  clean"

lint-$(1)-slang: $(LINT_DIR)/waivers.slang | lint-tools
	@test -f $($(1).FILES) || { echo "error: $($(1).FILES) is missing, so $(1) cannot be linted" >&2; exit 1; }
	@mkdir -p $(LINT_DIR)/$(1)
	@$$(call job_timer,$(LINT_DIR)/$(1)/slang); status=0; \
	slang --top $(RTL_TOP) $(addprefix -G ,$($(1).PARAMS)) $(addprefix +incdir+,$(RTL_INCDIRS)) \
	  -Wextra -f $(LINT_DIR)/waivers.slang -f $($(1).FILES) > $(LINT_DIR)/$(1)/slang.log 2>&1 || status=1; \
	if [ $$$$status != 0 ] || grep -q -E '(warning|error):' $(LINT_DIR)/$(1)/slang.log || \
	  ! grep -q -x 'Build succeeded: 0 errors, 0 warnings' $(LINT_DIR)/$(1)/slang.log; then \
	  cat $(LINT_DIR)/$(1)/slang.log; echo "lint   $(1)  slang  failed"; exit 1; fi; \
	echo "lint   $(1)  slang  clean"
endef

$(foreach build,$(BUILDS),$(eval $(call lint_build,$(build))))

lint: $(addprefix lint-,$(BUILDS))
