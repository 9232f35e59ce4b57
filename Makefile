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
# the 64-node tests run up to about sixteen minutes each under load. with coverage on a machine
# loaded to about 20 runnable jobs for 8 cores, top_mbist_example took 1,798 s for 343 s of cpu,
# so the coverage images get twice the limit.
TEST_TIMEOUT ?= $(if $(filter 1,$(COVERAGE)),3600,1800)

RTL_LIST := rtl/enf_rtl.f
MACRO_LIST := rtl/enf_macros.f
CHECKER_LIST := rtl/enf_checkers.f
WAIVERS := rtl/lint/enf_waivers.vlt
TB_LIST := dv/tb/tb.f
# testbench packages shared by the unit, model and top images
DV_SHARED := dv/model/enf_dv_cfg_pkg.sv
SUITE := dv/tests/suite.txt
# measured run times, so that the longest tests start first
SUITE_TIMES := dv/tests/durations.tsv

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

# test-only build, every feature at eight nodes, for tests that need no full ring
PARAMS_small := NODE_COUNT=8

# COVERAGE=1 builds the images with coverage, and they, their test logs and the coverage file of
# every test go to a folder of their own. the test cores and their python environment are shared.
# line coverage carries the branch points (if, else, case), and user coverage the cover properties
# of the checkers.
COVERAGE ?= 0
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
SIM_DIR := $(if $(COVERAGE_FLAGS),$(COVERAGE_DIR)/sim,$(BUILD)/sim)
TEST_DIR := $(if $(COVERAGE_FLAGS),$(COVERAGE_DIR)/tests,$(BUILD)/tests)
SIM_FLAGS := --cc --exe --main --timing --assert --verilate-jobs $(VERILATOR_JOBS) -Wno-fatal \
	--x-assign unique --x-initial unique -O2 --timescale 1ns/1ps -LDFLAGS -lz $(COVERAGE_FLAGS)

# every generated file loads the precompiled header of the whole model (140 MB for a top image)
# before it compiles anything, which took more than half of the c++ time of a top image over its
# 250 files, so verilator concatenates the small files into groups. it leaves the files as they
# are where the count asked for is large for the image, so the smaller images ask for fewer.
TOP_OUTPUT_GROUPS ?= 16
UNIT_OUTPUT_GROUPS ?= 4

# c++ optimization of the models
SIM_OPT ?= -O1
SIM_MAKE_FLAGS = OPT_FAST=$(SIM_OPT) OPT_SLOW= OPT_GLOBAL=-Os

# the verilator runtime library is compiled once and copied into every image built with the same
# switches, the others compile their own
RUNTIME_DIR ?= $(SIM_DIR)/runtime
RUNTIME_OBJECTS := verilated.o verilated_timing.o verilated_threads.o
RUNTIME_STAMP := $(RUNTIME_DIR)/runtime.stamp
RUNTIME_SWITCHES := ^VM_(TIMING|COVERAGE|TRACE[A-Z_]*|VPI|SC|PROFC) =

# gate-level test cores and their expected responses, generated into the build folder
CORE_SOURCES := dv/tests/cases/cores
CORE_DIR := $(BUILD)/cores
CORE_NAMES := enf_tile_core enf_part_core
CORE_NETLISTS := $(CORE_NAMES:%=$(CORE_DIR)/%_scan.v)
CORE_PATTERNS := $(CORE_NAMES:%=$(CORE_DIR)/%.pat)
VENV := $(BUILD)/venv
KYUPY_VERSION := 0.0.5
KYUPY_STAMP := $(VENV)/kyupy-$(KYUPY_VERSION)

.PHONY: lint elab test coverage targets images cores mutants synth pnr gates clean

# lint
# each build is linted by both tools as separate jobs. verilator flattens the design for its last
# checks and spends several seconds there on every node instance, eight minutes at 64 nodes, so
# it checks the default build in two runs. the first reads the 64-node build through elaboration
# only (--json-only, output discarded), which makes the width, pin, unused and undriven checks on
# every module at the shipped parameters. the second makes every check on the same build at eight
# nodes, where the node is the same module. the checks on the flattened design (case coverage,
# latches, ordering, combinational loops, reset use) thus see the ring-sized units (ingress,
# register block, scheduler, fuse) at eight nodes only. the reduced builds are linted as shipped.
LINT_ELAB_BUILDS := default
LINT_FLAT_PARAMS_default := NODE_COUNT=8
lint_flat_params = $(or $(LINT_FLAT_PARAMS_$(1)),$(PARAMS_$(1)))
LINT_TARGETS := $(addprefix lint-,$(BUILDS))
LINT_VERILATOR_TARGETS := $(addsuffix -verilator,$(LINT_TARGETS))
LINT_ELAB_TARGETS := $(LINT_ELAB_BUILDS:%=lint-%-verilator-elab)
LINT_SLANG_TARGETS := $(addsuffix -slang,$(LINT_TARGETS))
.PHONY: $(LINT_TARGETS) $(LINT_VERILATOR_TARGETS) $(LINT_ELAB_TARGETS) $(LINT_SLANG_TARGETS)

lint: $(LINT_TARGETS) lint-header lint-review

# every row of the review table names a test of the suite or a formal set that exists and must pass,
# and a test of make targets counts only beside one of those
.PHONY: lint-review
lint-review:
	@$(PYTHON) dv/design_review_check.py --review doc/design_review.rst --suite $(SUITE) \
	  --targets dv/tests/targets.txt --formal $(FORMAL_DIR)

# the c register header against the register tables of the specification
.PHONY: lint-header
lint-header:
	@$(PYTHON) dv/enf_regs_check.py --spec doc/interface.rst --header include/enf_regs.h

$(LINT_TARGETS): lint-%: lint-%-verilator lint-%-slang $$(filter lint-%-verilator-elab,$$(LINT_ELAB_TARGETS))
	@echo "lint $*: clean"

$(LINT_VERILATOR_TARGETS): lint-%-verilator:
	@$(VERILATOR) --lint-only -Wall --quiet --top-module enf_top $(addprefix -G,$(call lint_flat_params,$*)) \
	  $(WAIVERS) $(DESIGN_LISTS) -f $(CHECKER_LIST) || { \
	  echo "lint $*: verilator at $(call lint_flat_params,$*) FAILED"; exit 1; }
	@echo "lint $*: verilator at $(call lint_flat_params,$*) clean"

$(LINT_ELAB_TARGETS): lint-%-verilator-elab:
	@$(VERILATOR) --json-only --json-only-output /dev/null --json-only-meta-output /dev/null -Wall --quiet \
	  --top-module enf_top $(addprefix -G,$(PARAMS_$*)) $(WAIVERS) $(DESIGN_LISTS) -f $(CHECKER_LIST) || { \
	  echo "lint $*: verilator elaboration at $(PARAMS_$*) FAILED"; exit 1; }
	@echo "lint $*: verilator elaboration at $(PARAMS_$*) clean"

$(LINT_SLANG_TARGETS): lint-%-slang:
	@$(SLANG) -q -Werror --top enf_top $(addprefix -G ,$(PARAMS_$*)) \
	  $(DESIGN_LISTS) -f $(CHECKER_LIST) || { echo "lint $*: slang FAILED"; exit 1; }
	@echo "lint $*: slang clean"

# elaboration checks
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB_TARGETS)

LATCH_CELLS := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr t:$$_DLATCH* t:$$_SR*
ELAB_PROBLEMS := Assertion failed|found logic loop|conflicting drivers|no driver|ERROR

# the flattened 64-node default build needs about 18 GB in yosys, more than the machines here
# give it beside the other jobs, so the default build is elaborated at eight nodes like the others
ELAB_PARAMS_default := NODE_COUNT=8
elab_params = $(or $(ELAB_PARAMS_$(1)),$(PARAMS_$(1)))

ELAB_SCRIPT = read_slang --top enf_top $(addprefix -G ,$(call elab_params,$*)) $(DESIGN_LISTS); \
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
# the c++ is compiled by a recursive make that shares the job slots of this one
define verilate
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build $(notdir $(@D))"
	@$(VERILATOR) $(SIM_FLAGS) --top-module $(1) --Mdir $(@D) -o sim $(2) \
	  > $(@D)/build.log 2>&1 || { \
	  grep -E -A4 '%Error' $(@D)/build.log | head -n 40; \
	  echo "build $(notdir $(@D)) FAILED, log in $(@D)/build.log"; \
	  exit 1; }
	@if [ "$$(grep -hE '$(RUNTIME_SWITCHES)' $(@D)/V$(1).mk $(@D)/V$(1)_classes.mk)" = \
	  "$$(cat $(RUNTIME_DIR)/switches)" ]; then \
	  cp $(addprefix $(RUNTIME_DIR)/,$(RUNTIME_OBJECTS)) $(@D)/; \
	fi
	+@$(MAKE) --no-print-directory -C $(@D) -f V$(1).mk $(SIM_MAKE_FLAGS) >> $(@D)/build.log 2>&1 || { \
	  grep -E -A4 'error' $(@D)/build.log | head -n 40; \
	  echo "build $(notdir $(@D)) FAILED, log in $(@D)/build.log"; \
	  exit 1; }
endef

$(RUNTIME_STAMP):
	@mkdir -p $(@D)
	@echo "build runtime"
	@printf 'module enf_runtime;\n  initial #1 $$finish;\nendmodule\n' > $(@D)/enf_runtime.sv
	@$(VERILATOR) $(SIM_FLAGS) --top-module enf_runtime --Mdir $(@D) -o runtime $(@D)/enf_runtime.sv \
	  > $(@D)/build.log 2>&1
	+@$(MAKE) --no-print-directory -C $(@D) -f Venf_runtime.mk $(SIM_MAKE_FLAGS) $(RUNTIME_OBJECTS) \
	  >> $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; echo "build runtime FAILED"; exit 1; }
	@grep -hE '$(RUNTIME_SWITCHES)' $(@D)/Venf_runtime.mk $(@D)/Venf_runtime_classes.mk > $(@D)/switches
	@touch $@

SUITE_IMAGES := $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$2}' $(SUITE) 2>/dev/null | sort -u)

# the test step builds the 64-node image, the test cores and the node libraries before any other
# image. started beside them, the unit images took every job slot while the node library was
# built, and the 64-node image and its tests then waited for whole images to finish.
FIRST_IMAGES := $(filter top_default,$(SUITE_IMAGES))
IMAGES := $(FIRST_IMAGES) $(filter-out $(FIRST_IMAGES),$(SUITE_IMAGES))
FIRST_BUILDS = $(if $(FIRST_IMAGES),$(FIRST_IMAGES:%=$(SIM_DIR)/%/sim) $(CORE_PATTERNS) \
  $(sort $(foreach build,$(BUILDS),$(call node_lib,$(build))/libenf_node.a)))

images: $(IMAGES:%=$(SIM_DIR)/%/sim)

# benches of whole nodes with the default parameters link the node library as the top images do.
# the scan-host bench places a node with and one without the comparator side by side, so it
# links the libraries of the default and nocompare builds under their own module names.
UNIT_NODE_BENCHES := node node_regs
UNIT_NODE_PAIR_BENCHES := scan_host
NODE_PAIR_BUILDS := default nocompare
node_archive = $(abspath $(call node_lib,$(1))/libenf_node.a)
node_module = $(call node_lib,$(1))/enf_$(notdir $(call node_lib,$(1))).sv
unit_design = $(if $(filter $(1),$(UNIT_NODE_BENCHES)),$(TOP_DESIGN_FILES) \
  $(call node_lib,default)/enf_node_wrapper.sv $(call node_archive,default),$(if \
  $(filter $(1),$(UNIT_NODE_PAIR_BENCHES)),$(TOP_DESIGN_FILES) \
  $(foreach build,$(NODE_PAIR_BUILDS),$(call node_module,$(build)) $(call node_archive,$(build))),$(DESIGN_LISTS)))
unit_libraries = $(if $(filter $(1),$(UNIT_NODE_BENCHES)),$(call node_lib,default)/libenf_node.a) \
  $(if $(filter $(1),$(UNIT_NODE_PAIR_BENCHES)),$(foreach build,$(NODE_PAIR_BUILDS),$(call node_lib,$(build))/libenf_node.a))

# the node bench takes its memories from the top-level SRAM model
UNIT_TB_FILES_node := dv/model/enf_dv_pkg.sv dv/tb/enf_tb_pkg.sv dv/tb/enf_sram_model.sv dv/tb/enf_dpi.c

$(SIM_DIR)/unit_%/sim: $(RUNTIME_STAMP) $(DESIGN_DEPS) $(DV_SHARED) $$(wildcard dv/unit/$$*/*) \
  $$(call unit_libraries,$$*) $$(if $$(UNIT_TB_FILES_$$*),$$(UNIT_TB_FILES_$$*) $$(wildcard dv/model/*.svh))
	$(call verilate,tb_$*,--output-groups $(UNIT_OUTPUT_GROUPS) $(call unit_design,$*) -f $(CHECKER_LIST) $(DV_SHARED) \
	  $(if $(UNIT_TB_FILES_$*),+incdir+dv/model $(UNIT_TB_FILES_$*)) $(wildcard dv/unit/$*/*.sv dv/unit/$*/*.c dv/unit/$*/*.cpp))

# node library
# verilator writes the code of every instance of a large module apart, so 64 nodes came to 1.2 GB
# of c++. the top images therefore link the node as a library, verilated and compiled once for
# each pair of node parameters through the wrapper module that verilator writes for it, with the
# node's checkers inside.
NODE_LIB_FLAGS := --cc --assert --verilate-jobs $(VERILATOR_JOBS) -Wno-fatal \
	--x-assign unique --x-initial unique -O2 --timescale 1ns/1ps $(COVERAGE_FLAGS)
TOP_DESIGN_FILES := $(filter-out rtl/enf_node.sv,$(DESIGN_FILES))
node_param = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(PARAMS_$(2)))),1)
node_lib = $(SIM_DIR)/node_c$(call node_param,ENABLE_COMPARE,$(1))_b$(call node_param,ENABLE_BIRA,$(1))

# the glue that verilator 5.052 writes for the library deletes the node model in its final call,
# before the testbench writes the coverage counters that the model holds, so coverage builds drop
# that delete and leave the model to the end of the process.
define keep_node_model
	@if [ "$$(grep -c '^        delete handlep__V;$$' $(1))" != 1 ]; then \
	  echo "build $(notdir $(@D)) FAILED, no single model delete in $(1) to remove"; exit 1; fi
	@sed -i '/_protectlib_final(/,/^    }$$/ { /^        delete handlep__V;$$/d }' $(1)
	@if grep -q 'delete handlep__V' $(1); then \
	  echo "build $(notdir $(@D)) FAILED, the model delete is still in $(1)"; exit 1; fi
endef

# kept, because make would remove it as an intermediate of the top image
.PRECIOUS: $(SIM_DIR)/node_%/libenf_node.a

# node_c<compare>_b<bira>. every library and its model class carry the folder's name, so that
# one image can link two of them. the wrapper renames the module to enf_node, gets the node's
# parameters and refuses other values. the archive leaves out verilator's runtime, which every
# image that links it compiles or copies in already.
$(SIM_DIR)/node_%/libenf_node.a: $(DESIGN_DEPS)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build node_$*"
	@compare=$(patsubst c%,%,$(word 1,$(subst _, ,$*))); bira=$(patsubst b%,%,$(word 2,$(subst _, ,$*))); \
	$(VERILATOR) $(NODE_LIB_FLAGS) --lib-create enf_node_$* --prefix Venf_node_$* --top-module enf_node --Mdir $(@D) \
	  -GENABLE_COMPARE=$$compare -GENABLE_BIRA=$$bira $(DESIGN_LISTS) -f $(CHECKER_LIST) \
	  > $(@D)/build.log 2>&1 || { \
	  grep -E -A4 '%Error' $(@D)/build.log | head -n 40; \
	  echo "build node_$* FAILED, log in $(@D)/build.log"; \
	  exit 1; }; \
	sed -e 's/^module enf_node_$* (/module enf_node #(\n    parameter bit ENABLE_COMPARE = 1,\n    parameter bit ENABLE_BIRA = 1\n) (/' \
	  -e 's/-module "enf_node_$*"/-module "enf_node"/' \
	  -e "s/^endmodule/    initial begin\n        if (ENABLE_COMPARE != $$compare || ENABLE_BIRA != $$bira) begin\n            \$$fatal(1, \"enf_node library built with other parameters\");\n        end\n    end\nendmodule/" \
	  $(@D)/enf_node_$*.sv > $(@D)/enf_node_wrapper.sv
	$(if $(COVERAGE_FLAGS),$(call keep_node_model,$(@D)/enf_node_$*.cpp))
	@grep -q 'parameter bit ENABLE_BIRA' $(@D)/enf_node_wrapper.sv && \
	  grep -q 'library built with other parameters' $(@D)/enf_node_wrapper.sv && \
	  grep -q '^verilator_lib -module "enf_node"$$' $(@D)/enf_node_wrapper.sv || { \
	  echo "build node_$* FAILED, the library wrapper has an unknown form"; \
	  exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f Venf_node_$*.mk $(SIM_MAKE_FLAGS) VK_GLOBAL_OBJS= libenf_node_$*.a \
	  >> $(@D)/build.log 2>&1 || { \
	  grep -E -A4 'error' $(@D)/build.log | head -n 40; \
	  echo "build node_$* FAILED, log in $(@D)/build.log"; \
	  exit 1; }
	@mv $(@D)/libenf_node_$*.a $@

# the expected responses are read at run time, so the images wait for the netlists only
$(SIM_DIR)/top_%/sim: $(RUNTIME_STAMP) $$(call node_lib,$$*)/libenf_node.a $(DESIGN_DEPS) \
  $(wildcard dv/tb/* dv/model/* dv/tests/cases/*.svh) $(TB_FILES) $(CORE_NETLISTS)
	@if [ ! -f $(TB_LIST) ]; then echo "build top_$* FAILED, $(TB_LIST) not found"; exit 1; fi
	@if [ -z "$(PARAMS_$*)" ]; then echo "build top_$* FAILED, no build named $*"; exit 1; fi
	$(call verilate,tb_top,--output-groups $(TOP_OUTPUT_GROUPS) $(addprefix -G,$(PARAMS_$*)) $(TOP_DESIGN_FILES) $(call node_lib,$*)/enf_node_wrapper.sv \
	  -f $(CHECKER_LIST) $(DV_SHARED) -f $(TB_LIST) $(CORE_NETLISTS) $(abspath $(call node_lib,$*)/libenf_node.a))

$(SIM_DIR)/model_selftest/sim: $(RUNTIME_STAMP) rtl/enf_pkg.sv $(wildcard dv/model/*) dv/tb/enf_dpi.c
	$(call verilate,tb_model_selftest,--output-groups $(UNIT_OUTPUT_GROUPS) rtl/enf_pkg.sv $(DV_SHARED) +incdir+dv/model dv/model/enf_dv_pkg.sv \
	  dv/model/tb_model_selftest.sv dv/tb/enf_dpi.c)

# tests
# every test is a job of one make with the image builds and takes a job slot as a build does. the
# runner lists the tests longest first, with the build time of each image added to its longest
# test. test-jobs builds the first images, then runs their tests beside the builds of all other
# images, and starts the other tests once every image is built (.WAIT needs gnu make 4.4). make
# starts a test whose image is built late only on its next pass over the goals, after every job
# further down the list, so tests mixed with builds did not start longest first. a test whose
# image or test cores did not build is reported as not run.
TEST_RESULTS := $(TEST_DIR)/results
TEST_FLAGS = --suite $(SUITE) --images $(SIM_DIR) --logs $(TEST_DIR) --estimates $(SUITE_TIMES) \
  $(if $(COVERAGE_FLAGS),--estimate-prefix coverage:)
ifneq ($(filter test-jobs,$(MAKECMDGOALS)),)
TEST_PLAN := $(shell $(PYTHON) dv/run_suite.py $(TEST_FLAGS) --plan)
endif
test_name = $(firstword $(subst :, ,$(1)))
test_image = $(lastword $(subst :, ,$(1)))
test_results = $(foreach entry,$(1),$(TEST_RESULTS)/$(call test_name,$(entry)).tsv)
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
$(foreach entry,$(TEST_PLAN),$(eval $(TEST_RESULTS)/$(call test_name,$(entry)).tsv: \
  $(SIM_DIR)/$(call test_image,$(entry))/sim $(if $(filter top_%,$(call test_image,$(entry))),$(CORE_PATTERNS))))
FIRST_TESTS = $(foreach entry,$(TEST_PLAN),$(if $(filter $(FIRST_IMAGES),$(call test_image,$(entry))),$(entry)))
OTHER_TESTS = $(filter-out $(FIRST_TESTS),$(TEST_PLAN))
OTHER_IMAGES = $(call unique,$(foreach entry,$(OTHER_TESTS),$(call test_image,$(entry))))

.PHONY: test-jobs first-tests other-tests
test-jobs: $(FIRST_BUILDS) .WAIT first-tests other-tests
first-tests: $(call test_results,$(FIRST_TESTS))
other-tests: $(OTHER_IMAGES:%=$(SIM_DIR)/%/sim) .WAIT $(call test_results,$(OTHER_TESTS))

$(TEST_RESULTS)/%.tsv:
	@$(PYTHON) dv/run_suite.py $(TEST_FLAGS) --timeout $(TEST_TIMEOUT) --plusargs +core_patterns=$(CORE_DIR) \
	  $(if $(COVERAGE_FLAGS),--plusargs +verilator+coverage+file+$(COVERAGE_DATA)/$*.dat) --job --only $* --results $@

# without a job server from the calling make, the tests and builds run as TEST_JOBS jobs. with
# COVERAGE=1 the closing line goes into a stamp beside the coverage files once every test has
# ended, so that make coverage can report on them without running the suite again.
COVERAGE_STAMP := $(COVERAGE_DATA)/complete
SUITE_COUNTS := ^[0-9]+ passed, [0-9]+ failed$$

test:
	@rm -rf $(TEST_RESULTS) $(if $(COVERAGE_FLAGS),$(COVERAGE_DATA))
	@mkdir -p $(TEST_RESULTS) $(if $(COVERAGE_FLAGS),$(COVERAGE_DATA))
	+@$(MAKE) --no-print-directory -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(TEST_JOBS)) test-jobs || true
	@status=0; \
	$(PYTHON) dv/run_suite.py $(TEST_FLAGS) --summary $(TEST_RESULTS) > $(TEST_DIR)/summary.txt || status=$$?; \
	cat $(TEST_DIR)/summary.txt; \
	grep -h -E '^TARGET1 (node_latency_summary|status_latency)' $(TEST_DIR)/top_latency.log 2>/dev/null | \
	  sed -E 's/ header=[0-9a-f]+//' | sort | uniq -c; \
	grep -h -E '^TARGET[34] ' $(TEST_DIR)/bira_target3.log $(TEST_DIR)/fuse_target4.log \
	  $(TEST_DIR)/top_fuse_target4.log 2>/dev/null; \
	$(if $(COVERAGE_FLAGS),grep -E '$(SUITE_COUNTS)' $(TEST_DIR)/summary.txt | tail -n 1 \
	  > $(COVERAGE_STAMP).new && mv $(COVERAGE_STAMP).new $(COVERAGE_STAMP);) \
	exit $$status

# coverage
# the report takes the coverage files of the last make test COVERAGE=1 when its stamp is newer than
# every source of the images and the suite, and otherwise runs the suite with coverage first, unless
# COVERAGE_RUN=0. it fails on a missing or unreadable file, a figure below the minimum, an unhit
# cover property, and on data of a suite run in which a test failed.
COVERAGE_MINIMUM ?= 90
COVERAGE_RUN ?= 1
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_SOURCES = $(SUITE) $(DESIGN_DEPS) $(DV_SHARED) $(TB_LIST) $(TB_FILES) \
  $(wildcard dv/tb/* dv/model/* dv/unit/*/* dv/tests/cases/*.svh $(CORE_SOURCES)/*)

# with COVERAGE=1 on the same command line, test runs first and coverage reports on its files
coverage: $(if $(COVERAGE_FLAGS),test)
	@rm -rf $(COVERAGE_DIR)/report
	+@status=0; \
	newer=$$(find $(COVERAGE_SOURCES) -newer $(COVERAGE_STAMP) -print -quit 2> /dev/null); \
	if [ -f $(COVERAGE_STAMP) ] && [ -z "$$newer" ]; then \
	  echo "coverage: files of the last suite run with coverage ($$(cat $(COVERAGE_STAMP)))"; \
	elif [ "$(if $(COVERAGE_FLAGS),0,$(COVERAGE_RUN))" = 1 ]; then \
	  $(MAKE) --no-print-directory COVERAGE=1 test || status=1; \
	else \
	  reason=$${newer:+older than $$newer}; \
	  echo "coverage: the files of make test COVERAGE=1 are $${reason:-missing or incomplete} FAILED"; \
	  exit 1; \
	fi; \
	if ! grep -q -E '^[0-9]+ passed, 0 failed$$' $(COVERAGE_STAMP) 2> /dev/null; then \
	  echo "coverage: the suite run with coverage has failures ($$(cat $(COVERAGE_STAMP) 2> /dev/null || echo 'no closing line')) FAILED"; \
	  status=1; \
	fi; \
	$(PYTHON) dv/coverage/report.py --suite $(SUITE) --data $(COVERAGE_DATA) --output $(COVERAGE_DIR)/report \
	  --exclusions dv/coverage/exclusions.txt --checkers rtl/checkers --plan doc/verification.rst \
	  --minimum $(COVERAGE_MINIMUM) --verilator-coverage $(VERILATOR_COVERAGE) || status=1; \
	exit $$status

# target 2 runs 2.47 million cycles, about fifteen minutes at eight nodes and hours at 64, so it
# is kept out of test
targets: $(SIM_DIR)/top_default/sim $(SIM_DIR)/top_small/sim $(CORE_PATTERNS)
	@$(PYTHON) dv/run_suite.py --suite dv/tests/targets.txt --images $(SIM_DIR) --logs $(BUILD)/targets \
	  --jobs 2 --timeout 14400 --plusargs +core_patterns=$(CORE_DIR)
	@grep -h '^TARGET' $(BUILD)/targets/*.log

# the rows share the job slots of a calling make that runs with -j
mutants:
	+@BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh dv/mutants/mutants.tsv

# formal
# every sby file in dv/formal proves one property set on its own harness, and each of its tasks
# runs as a job of this make. a task passes only when sby writes PASS to its status file, so a
# failed, undecided, timed-out or missing proof fails the target.
SBY ?= sby
FORMAL_DIR := dv/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_SETS := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
formal_tasks = $(shell awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $$1}' \
  $(FORMAL_DIR)/$(1).sby)
FORMAL_TARGETS := $(foreach set,$(FORMAL_SETS),$(addprefix formal-$(set).,$(call formal_tasks,$(set))))
.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)
	@if [ -z "$(FORMAL_TARGETS)" ]; then echo "formal: no sby task found in $(FORMAL_DIR) FAILED"; exit 1; fi
	@echo "formal: $(words $(FORMAL_TARGETS)) tasks passed"

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@work=$(abspath $(BUILD)/formal/$*); \
	(cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$work $(basename $*).sby \
	  $(patsubst .%,%,$(suffix $*))) > $$work.log 2>&1; \
	status=$$(awk '{print $$1; exit}' $$work/status 2> /dev/null); \
	if [ "$$status" != PASS ]; then \
	  grep -E 'failed assertion|unreached cover|ERROR|Unknown|error:' $$work.log | head -n 10; \
	  echo "formal $*: FAILED ($${status:-no result}), log in $(BUILD)/formal/$*.log"; \
	  exit 1; \
	fi; \
	echo "formal $*: passed ($$(sed -n 's/.*summary: engine_[0-9]* (\(.*\)) returned [Pp][Aa][Ss][Ss].*/\1/p' $$work.log | head -n 1))"

# full-size default build through the flow's synthesis, timed at the slow corner, outside ci
synth:
	@bash syn/synth.sh $(BUILD)/syn

# gate-level checks, outside ci
# the top is synthesized flattened, with its nodes, at one node. gates-test runs top_unicast on the
# netlist in verilator, with the cells' liberty functions, and gates-reset starts the netlist from x
# in icarus with the platform's cell models. the bound checkers bind to modules that the netlist no
# longer has, so the image leaves them out, and the top wrapper places the hop monitors on flops.
GATES_NODE_COUNT := 1
GATES_DIR := $(BUILD)/gates
GATES_NETLIST := $(GATES_DIR)/results/asap7/enf/enf_top_$(GATES_NODE_COUNT)/1_2_yosys.v
GATES_MODEL := $(GATES_DIR)/enf_top_netlist.v
GATES_PROBE := $(GATES_DIR)/enf_gates_ring.svh
GATES_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_MODELS = $(wildcard $(GATES_CELLS)/*RVT*.v) $(GATES_CELLS)/empty.v
RTL_PACKAGES := $(filter %_pkg.sv,$(DESIGN_FILES))
MACRO_FILES := $(call list_files,$(MACRO_LIST))
IVERILOG ?= iverilog
VVP ?= vvp
.PHONY: gates gates-synth gates-test gates-reset

gates: gates-test gates-reset

# the flow's own make decides whether the netlist is out of date
gates-synth $(GATES_NETLIST): $(DESIGN_FILES) $(RTL_LIST) syn/config.mk syn/enf_top.sdc syn/gates.sh
	@bash syn/gates.sh synth $(GATES_DIR) $(GATES_NODE_COUNT)

$(GATES_MODEL): $(GATES_NETLIST)
	@bash syn/gates.sh model $(GATES_DIR) $(GATES_NODE_COUNT)

$(GATES_PROBE): $(GATES_NETLIST) dv/gates/enf_gates_ring.py
	@$(PYTHON) dv/gates/enf_gates_ring.py --netlist $(GATES_NETLIST) --node-count $(GATES_NODE_COUNT) \
	  --output $@ || { echo "gates: FAILED, no ring probes"; exit 1; }

# the flattened netlist took about four minutes for each group of c++ at -O1 on one core, and the
# test runs for seconds, so the image is compiled without optimization
$(GATES_DIR)/sim/top_gates/sim: SIM_OPT := -O0
$(GATES_DIR)/sim/top_gates/sim: $(RUNTIME_STAMP) $(GATES_MODEL) $(GATES_PROBE) $(wildcard dv/gates/* dv/tb/* dv/model/* \
  dv/tests/cases/*.svh) $(TB_FILES) $(CORE_NETLISTS)
	$(call verilate,tb_top,--output-groups $(TOP_OUTPUT_GROUPS) -GNODE_COUNT=$(GATES_NODE_COUNT) \
	  +define+ENF_GATES +define+ENF_GATES_NODE_COUNT=$(GATES_NODE_COUNT) +incdir+$(GATES_DIR) $(RTL_PACKAGES) \
	  $(MACRO_FILES) $(GATES_MODEL) dv/gates/enf_top_wrapper.sv $(DV_SHARED) -f $(TB_LIST) $(CORE_NETLISTS))

gates-test: $(GATES_DIR)/sim/top_gates/sim $(CORE_PATTERNS)
	@$(PYTHON) dv/run_suite.py --suite dv/tests/gates.txt --images $(GATES_DIR)/sim --logs $(GATES_DIR)/tests \
	  --jobs 1 --timeout $(TEST_TIMEOUT) --plusargs +core_patterns=$(CORE_DIR)

gates-reset: $(GATES_NETLIST) dv/gates/tb_gates_reset.sv
	@mkdir -p $(GATES_DIR)/reset
	@for tool in $(IVERILOG) $(VVP); do \
	  command -v $$tool > /dev/null || { echo "gates-reset: FAILED, $$tool not found"; exit 1; }; \
	done
	@if [ ! -f $(GATES_CELLS)/empty.v ] || [ -z "$(wildcard $(GATES_CELLS)/*RVT*.v)" ]; then \
	  echo "gates-reset: FAILED, no ASAP7 cell models in $(GATES_CELLS)"; exit 1; fi
	@echo "gates-reset: icarus"
	@$(IVERILOG) -g2012 -gno-specify -s tb_gates_reset -P tb_gates_reset.NODE_COUNT=$(GATES_NODE_COUNT) \
	  -o $(GATES_DIR)/reset/sim rtl/enf_pkg.sv dv/gates/tb_gates_reset.sv $(GATES_NETLIST) $(MACRO_FILES) \
	  $(GATES_CELL_MODELS) > $(GATES_DIR)/reset/build.log 2>&1 || { \
	  grep -i -m 20 error $(GATES_DIR)/reset/build.log; \
	  echo "gates-reset: FAILED to build, log in $(GATES_DIR)/reset/build.log"; exit 1; }
	@$(VVP) -n $(GATES_DIR)/reset/sim > $(GATES_DIR)/reset/run.log 2>&1; \
	grep -E '^(UNKNOWN|checked|unknown|TEST)' $(GATES_DIR)/reset/run.log | head -n 60; \
	grep -q '^TEST PASSED' $(GATES_DIR)/reset/run.log || { \
	  echo "gates-reset: FAILED, log in $(GATES_DIR)/reset/run.log"; exit 1; }

# the head and the node pieces through the flow's layout at both corners, outside ci
PIECES ?=
pnr:
	@PIECES="$(PIECES)" bash syn/pnr.sh $(BUILD)/pnr

clean:
	rm -rf $(BUILD)/sim $(BUILD)/elab $(BUILD)/tests $(BUILD)/mutants $(BUILD)/formal $(CORE_DIR) $(COVERAGE_DIR)
