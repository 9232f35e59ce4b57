SHELL := /bin/bash
.DELETE_ON_ERROR:
.SECONDEXPANSION:

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VERILATOR_JOBS ?= 4
TEST_JOBS ?= 4
TEST_TIMEOUT ?= 600

RTL_LIST := rtl/enf_rtl.f
MACRO_LIST := rtl/enf_macros.f
CHECKER_LIST := rtl/enf_checkers.f
WAIVERS := rtl/lint/enf_waivers.vlt
TB_LIST := dv/tb/tb.f
SUITE := dv/tests/suite.txt

list_files = $(filter %.sv %.v %.c %.cc %.cpp,$(shell cat $(1) 2>/dev/null))
DESIGN_FILES := $(call list_files,$(RTL_LIST)) $(call list_files,$(MACRO_LIST))
CHECKER_FILES := $(call list_files,$(CHECKER_LIST))
TB_FILES := $(call list_files,$(TB_LIST))
DESIGN_LISTS := -f $(RTL_LIST) -f $(MACRO_LIST)
DESIGN_DEPS := $(RTL_LIST) $(MACRO_LIST) $(CHECKER_LIST) $(DESIGN_FILES) $(CHECKER_FILES)

# shipped builds, the reduced ones at eight nodes
BUILDS := default nocompare nobira noaxis
PARAMS_default := NODE_COUNT=64
PARAMS_nocompare := NODE_COUNT=8 ENABLE_COMPARE=0
PARAMS_nobira := NODE_COUNT=8 ENABLE_BIRA=0
PARAMS_noaxis := NODE_COUNT=8 ENABLE_AXIS=0

SIM_DIR := $(BUILD)/sim
SIM_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) -Wno-fatal \
	--x-assign unique --x-initial unique -O2 --timescale 1ns/1ps -LDFLAGS -lz

.PHONY: lint elab test images mutants clean

# lint
LINT_TARGETS := $(addprefix lint-,$(BUILDS))
.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	@status=0; \
	echo "lint $*: verilator"; \
	$(VERILATOR) --lint-only -Wall --quiet --top-module enf_top $(addprefix -G,$(PARAMS_$*)) \
	  $(WAIVERS) $(DESIGN_LISTS) -f $(CHECKER_LIST) || status=1; \
	echo "lint $*: slang"; \
	$(SLANG) -q -Werror --top enf_top $(addprefix -G ,$(PARAMS_$*)) \
	  $(DESIGN_LISTS) -f $(CHECKER_LIST) || status=1; \
	if [ $$status -ne 0 ]; then echo "lint $*: FAILED"; exit 1; fi; \
	echo "lint $*: clean"

# elaboration checks
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_TARGETS)

LATCH_CELLS := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH* t:$$_SR*
ELAB_PROBLEMS := Assertion failed|found logic loop|conflicting drivers|no driver|ERROR

ELAB_SCRIPT = read_slang --top enf_top $(addprefix -G ,$(PARAMS_$*)) $(DESIGN_LISTS); \
	hierarchy -check -top enf_top; \
	proc; \
	select -assert-none $(LATCH_CELLS); \
	flatten; \
	check -assert; \
	opt_clean; \
	write_rtlil $(BUILD)/elab/$*.il

elab: $(ELAB_TARGETS)

# read_slang drives an unassigned net with a constant x, so such connections are undriven nets
$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab $*: yosys"
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p '$(ELAB_SCRIPT)' > /dev/null 2>&1 || { \
	  grep -E -A6 '$(ELAB_PROBLEMS)' $(BUILD)/elab/$*.log | head -n 60; \
	  echo "elab $*: FAILED (latch, combinational loop, multiple or missing driver, or read error), log in $(BUILD)/elab/$*.log"; \
	  exit 1; }
	@undriven=$$(grep -E "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab/$*.il | awk '{print $$2}' | sort -u); \
	if [ -n "$$undriven" ]; then \
	  echo "$$undriven" | head -n 20; \
	  echo "elab $*: FAILED, $$(echo "$$undriven" | wc -l) nets are undriven or fed by one"; \
	  exit 1; \
	fi
	@echo "elab $*: clean"

# simulation images
define verilate
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build $(notdir $(@D))"
	@$(VERILATOR) $(SIM_FLAGS) --top-module $(1) --Mdir $(@D) -o sim $(2) > $(@D)/build.log 2>&1 || { \
	  grep -E -A4 '%Error' $(@D)/build.log | head -n 40; \
	  echo "build $(notdir $(@D)) FAILED, log in $(@D)/build.log"; \
	  exit 1; }
endef

IMAGES := $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$2}' $(SUITE) 2>/dev/null | sort -u)

images: $(IMAGES:%=$(SIM_DIR)/%/sim)

$(SIM_DIR)/unit_%/sim: $(DESIGN_DEPS) $$(wildcard dv/unit/$$*/*)
	$(call verilate,tb_$*,$(DESIGN_LISTS) -f $(CHECKER_LIST) $(wildcard dv/unit/$*/*.sv dv/unit/$*/*.c dv/unit/$*/*.cpp))

$(SIM_DIR)/top_%/sim: $(DESIGN_DEPS) $(wildcard dv/tb/* dv/model/*) $(TB_FILES)
	@if [ ! -f $(TB_LIST) ]; then echo "build top_$* FAILED, $(TB_LIST) not found"; exit 1; fi
	@if [ -z "$(PARAMS_$*)" ]; then echo "build top_$* FAILED, no build named $*"; exit 1; fi
	$(call verilate,tb_top,$(addprefix -G,$(PARAMS_$*)) $(DESIGN_LISTS) -f $(CHECKER_LIST) -f $(TB_LIST))

# an image that does not build fails its tests in the runner
test:
	@$(MAKE) --no-print-directory -k images || true
	@$(PYTHON) dv/run_suite.py --suite $(SUITE) --images $(SIM_DIR) --logs $(BUILD)/tests \
	  --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT)

mutants:
	@bash dv/mutants/run.sh dv/mutants/mutants.tsv

clean:
	rm -rf $(SIM_DIR) $(BUILD)/elab $(BUILD)/tests $(BUILD)/mutants
