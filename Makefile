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

# gate-level test cores and their expected responses, generated into the build folder
CORE_SOURCES := dv/tests/cases/cores
CORE_DIR := $(BUILD)/cores
CORE_NAMES := enf_tile_core enf_part_core
CORE_NETLISTS := $(CORE_NAMES:%=$(CORE_DIR)/%_scan.v)
CORE_PATTERNS := $(CORE_NAMES:%=$(CORE_DIR)/%.pat)
VENV := $(BUILD)/venv
KYUPY_VERSION := 0.0.5
KYUPY_STAMP := $(VENV)/kyupy-$(KYUPY_VERSION)

.PHONY: lint elab test targets images cores mutants clean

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

# python environment
# pip keeps its cache in the build folder, so it works without a home folder
$(KYUPY_STAMP):
	@mkdir -p $(BUILD)
	@echo "venv kyupy $(KYUPY_VERSION)"
	@{ $(PYTHON) -m venv --clear $(VENV) && \
	  PIP_CACHE_DIR=$(BUILD)/pip-cache $(VENV)/bin/python -m pip install \
	    --disable-pip-version-check kyupy==$(KYUPY_VERSION) && \
	  $(VENV)/bin/python -c 'import kyupy'; } > $(BUILD)/venv.log 2>&1 || { \
	  tail -n 20 $(BUILD)/venv.log; \
	  echo "venv FAILED, log in $(BUILD)/venv.log"; \
	  exit 1; }
	@touch $@

# test cores
cores: $(CORE_NETLISTS) $(CORE_PATTERNS)

$(CORE_NETLISTS) &: $(CORE_SOURCES)/enf_core_stitch.py $(CORE_SOURCES)/enf_core_synth.ys \
  $(CORE_NAMES:%=$(CORE_SOURCES)/%.v)
	@mkdir -p $(CORE_DIR)
	@echo "cores: yosys and scan stitching"
	@TMPDIR=/tmp $(PYTHON) $(CORE_SOURCES)/enf_core_stitch.py --sources $(CORE_SOURCES) \
	  --output $(CORE_DIR) --yosys $(YOSYS) > $(CORE_DIR)/stitch.log 2>&1 || { \
	  tail -n 20 $(CORE_DIR)/stitch.log; \
	  echo "cores FAILED, log in $(CORE_DIR)/stitch.log"; \
	  exit 1; }

$(CORE_PATTERNS) &: dv/tests/cases/enf_scan_patterns.py $(CORE_NETLISTS) $(KYUPY_STAMP)
	@echo "cores: kyupy patterns"
	@$(VENV)/bin/python dv/tests/cases/enf_scan_patterns.py --netlists $(CORE_DIR) \
	  --output $(CORE_DIR) > $(CORE_DIR)/patterns.log 2>&1 || { \
	  tail -n 20 $(CORE_DIR)/patterns.log; \
	  echo "cores FAILED, log in $(CORE_DIR)/patterns.log"; \
	  exit 1; }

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

$(SIM_DIR)/top_%/sim: $(DESIGN_DEPS) $(wildcard dv/tb/* dv/model/*) $(TB_FILES) $(CORE_NETLISTS) \
  $(CORE_PATTERNS)
	@if [ ! -f $(TB_LIST) ]; then echo "build top_$* FAILED, $(TB_LIST) not found"; exit 1; fi
	@if [ -z "$(PARAMS_$*)" ]; then echo "build top_$* FAILED, no build named $*"; exit 1; fi
	$(call verilate,tb_top,$(addprefix -G,$(PARAMS_$*)) $(DESIGN_LISTS) -f $(CHECKER_LIST) -f $(TB_LIST) \
	  $(CORE_NETLISTS))

$(SIM_DIR)/model_selftest/sim: rtl/enf_pkg.sv $(wildcard dv/model/*) dv/tb/enf_dpi.c
	$(call verilate,tb_model_selftest,rtl/enf_pkg.sv +incdir+dv/model dv/model/enf_dv_pkg.sv \
	  dv/model/tb_model_selftest.sv dv/tb/enf_dpi.c)

# an image that does not build fails its tests in the runner
test:
	@$(MAKE) --no-print-directory -k images || true
	@status=0; \
	$(PYTHON) dv/run_suite.py --suite $(SUITE) --images $(SIM_DIR) --logs $(BUILD)/tests \
	  --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) --plusargs +core_patterns=$(CORE_DIR) || status=$$?; \
	grep -h -E '^TARGET1 (node_latency_summary|status_latency)' $(BUILD)/tests/top_latency.log 2>/dev/null | \
	  sed -E 's/ header=[0-9a-f]+//' | sort | uniq -c; \
	exit $$status

# target 2 runs 2.47 million cycles at 64 nodes, about eleven minutes, so it is kept out of test
targets: $(SIM_DIR)/top_default/sim
	@$(PYTHON) dv/run_suite.py --suite dv/tests/targets.txt --images $(SIM_DIR) --logs $(BUILD)/targets \
	  --jobs 1 --timeout 1800 --plusargs +core_patterns=$(CORE_DIR)
	@grep -h '^TARGET' $(BUILD)/targets/*.log

mutants:
	@bash dv/mutants/run.sh dv/mutants/mutants.tsv

clean:
	rm -rf $(SIM_DIR) $(BUILD)/elab $(BUILD)/tests $(BUILD)/mutants $(CORE_DIR)
