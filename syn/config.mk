export PLATFORM = asap7

# make synth runs the flow twice: once for the node, which every ring position shares, and once
# for the top with the node as a black box, and then times the two netlists linked together
SYN_TOP ?= enf_top
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = enf
export FLOW_VARIANT = $(SYN_TOP)

export ENF_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(ENF_HOME)/,$(shell cat $(ENF_HOME)/rtl/enf_rtl.f))
export SDC_FILE = $(ENF_HOME)/syn/enf_top.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# make gates takes the top flattened, with its nodes, at the ring size given here
SYN_NODE_COUNT ?=
ifneq ($(SYN_NODE_COUNT),)
export FLOW_VARIANT = $(SYN_TOP)_$(SYN_NODE_COUNT)
export VERILOG_TOP_PARAMS = NODE_COUNT $(SYN_NODE_COUNT)
else ifeq ($(SYN_TOP),enf_top)
export SYNTH_BLACKBOXES = enf_node
endif

# arrays above 4096 bits go to this register file through the ram wrapper. Both settings are
# fixed here because a larger limit or mocked memories from the environment would pass the check
export SYNTH_MEMORY_MAX_BITS = 4096
export SYNTH_MOCK_LARGE_MEMORIES = 0
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5

# make pnr lays out the head (enf_head) and the node in pieces, each a block of its own under the
# same clock and port budget, and each a module of the design. Every piece takes the flow's own
# steps, with timing-driven and routability-driven placement and timing repair after the clock
# tree and after global route. Hold is repaired with a margin of 20 ps.
PNR_TOPS = enf_head enf_node_aon enf_node_scan enf_mbist enf_bira enf_node_store
ifneq ($(filter $(PNR_TOPS),$(SYN_TOP)),)
export HOLD_SLACK_MARGIN = 20
export POST_FINAL_REPORT_TCL = $(ENF_HOME)/syn/pnr_corners.tcl

# pieces with many ports for their cells get a larger core, so that the ports find room on the
# edge tracks of M4 and M5 two tracks apart (about 0.03 um of core side for every port bit)
PNR_UTILIZATION_enf_node_aon = 8
PNR_UTILIZATION_enf_node_store = 10
PNR_UTILIZATION_enf_mbist = 20
PNR_UTILIZATION_enf_bira = 30
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(SYN_TOP)),40)

# the head's router did not converge at 40 % and a density of 0.5, with about 10,000 violations
# left after its first pass, so its cells are spread over a larger core
PNR_UTILIZATION_enf_head = 30
PNR_DENSITY_enf_head = 0.4

# the memory test's router left about 17,000 violations after its first pass at 25 % and a
# density of 0.5 and still 13,000 in its second, so its cells are spread over a larger core at
# a lower density
PNR_DENSITY_enf_mbist = 0.35
export PLACE_DENSITY = $(or $(PNR_DENSITY_$(SYN_TOP)),0.5)
endif
