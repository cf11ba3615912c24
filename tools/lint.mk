# Verilator and slang lint of each build's RTL; the checkers are not linted here

LINT_WAIVERS := tools/lint_waivers.txt
LINT_DIR := $(BUILD)/lint

.PHONY: lint-tools
lint-tools:
	@for tool in verilator slang; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH" >&2; exit 1; }; done

# waiver lines are: tool, rule, file (or *), reason
$(LINT_DIR)/waivers.vlt $(LINT_DIR)/waivers.slang &: $(LINT_WAIVERS)
	@mkdir -p $(@D)
	@awk -v vlt=$(LINT_DIR)/waivers.vlt -v slang=$(LINT_DIR)/waivers.slang ' \
	  BEGIN { print "`verilator_config" > vlt; printf "" > slang } \
	  /^[[:space:]]*(#|$$)/ { next } \
	  NF < 4 { printf "%s:%d: a waiver needs a tool, a rule, a file and a reason\n", FILENAME, FNR; bad = 1; next } \
	  $$1 == "verilator" { printf "lint_off -rule %s%s\n", $$2, ($$3 == "*" ? "" : " -file \"*" $$3 "\"") > vlt; next } \
	  $$1 == "slang" && $$3 == "*" { print "-Wno-" $$2 > slang; next } \
	  $$1 == "slang" && $$2 == "*" { print "--suppress-warnings " $$3 > slang; next } \
	  { printf "%s:%d: cannot apply this waiver\n", FILENAME, FNR; bad = 1 } \
	  END { exit bad }' $<

define lint_build
.PHONY: lint-$(1) lint-$(1)-verilator lint-$(1)-slang
lint-$(1): lint-$(1)-verilator lint-$(1)-slang

lint-$(1)-verilator: $(LINT_DIR)/waivers.vlt | lint-tools
	@test -f $($(1).FILES) || { echo "error: $($(1).FILES) is missing, so $(1) cannot be linted" >&2; exit 1; }
	@mkdir -p $(LINT_DIR)/$(1)
	@status=0; \
	verilator --lint-only -Wall $(LINT_DIR)/waivers.vlt --top-module $(RTL_TOP) $(addprefix -G,$($(1).PARAMS)) \
	  $(addprefix +incdir+,$(RTL_INCDIRS)) -f $($(1).FILES) > $(LINT_DIR)/$(1)/verilator.log 2>&1 || status=1; \
	if [ $$$$status != 0 ] || grep -q -E '^%(Warning|Error)' $(LINT_DIR)/$(1)/verilator.log; then \
	  cat $(LINT_DIR)/$(1)/verilator.log; echo "lint   $(1)  verilator  failed"; exit 1; fi; \
	echo "lint   $(1)  verilator  clean"

lint-$(1)-slang: $(LINT_DIR)/waivers.slang | lint-tools
	@test -f $($(1).FILES) || { echo "error: $($(1).FILES) is missing, so $(1) cannot be linted" >&2; exit 1; }
	@mkdir -p $(LINT_DIR)/$(1)
	@status=0; \
	slang --quiet --top $(RTL_TOP) $(addprefix -G ,$($(1).PARAMS)) $(addprefix +incdir+,$(RTL_INCDIRS)) \
	  -Wextra -f $(LINT_DIR)/waivers.slang -f $($(1).FILES) > $(LINT_DIR)/$(1)/slang.log 2>&1 || status=1; \
	if [ $$$$status != 0 ] || grep -q -E '(warning|error):' $(LINT_DIR)/$(1)/slang.log; then \
	  cat $(LINT_DIR)/$(1)/slang.log; echo "lint   $(1)  slang  failed"; exit 1; fi; \
	echo "lint   $(1)  slang  clean"
endef

$(foreach build,$(BUILDS),$(eval $(call lint_build,$(build))))

lint: $(addprefix lint-,$(BUILDS))
