# Arnsberg-FW units on ASAP7, one unit per run (SYN_UNIT)

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_DIR := $(abspath $(SYN_DIR)/..)
SYN_UNIT ?= port

PLATFORM_LIB = $(PLATFORM_DIR)/lib/NLDM
PLATFORM_LEF = $(PLATFORM_DIR)/lef
RTL_FILES := $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/arn_firewall.f))

export PLATFORM = asap7

ifeq ($(SYN_UNIT),port)
export DESIGN_NAME = arn_port_syn
export SYNTH_HIERARCHICAL = 1
# Map with ABC's area script, the lighter of the two. The area script usually gives less slack,
# not more.
export ABC_AREA = 1
else ifeq ($(SYN_UNIT),shared)
export DESIGN_NAME = arn_shared_syn
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1
else ifeq ($(SYN_UNIT),rsp_merger)
export DESIGN_NAME = arn_rsp_merger_syn
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1
else ifeq ($(SYN_UNIT),range_matcher)
export DESIGN_NAME = arn_range_matcher_syn

# Layout units at reduced sizes, each under 40,000 cells after synthesis
else ifeq ($(SYN_UNIT),receive)
export DESIGN_NAME = arn_flit_rx_syn
else ifeq ($(SYN_UNIT),tracker_small)
export DESIGN_NAME = arn_req_tracker_syn
export VERILOG_TOP_PARAMS = NumTags 32 NumFaultSlots 32 NumReadLines 32
else ifeq ($(SYN_UNIT),bridge)
export DESIGN_NAME = arn_axi_bridge_syn
# Build the address queues for 128 tags, whose back stores take eight register files. At 1,024
# tags they take 32 of 128x64 beside the 16 of the write data buffer.
export VERILOG_TOP_PARAMS = NumTags 128
# Spread the die and widen the channels between the register files, because global routing
# overflowed across the whole die at 40% utilization and a 2 um halo
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 5 5
else ifeq ($(SYN_UNIT),merger_small)
export DESIGN_NAME = arn_rsp_merger_syn
export VERILOG_TOP_PARAMS = NumTags 8 NumFaultSlots 8 NumReadLines 8 NumOrderSets 2 NumOrderWays 2 \
	NumOrderOverflow 2
# Widen the channels between the register files, whose pins all lie on one edge, because
# global routing overflowed there at a 2 um halo and 40% utilization
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 5 5
else ifeq ($(SYN_UNIT),table_small)
export DESIGN_NAME = arn_shared_table_syn
export VERILOG_TOP_PARAMS = NumRegions 8 NumWindows 4
else ifeq ($(SYN_UNIT),logger)
export DESIGN_NAME = arn_viol_logger_syn
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 5 5
# Raise the hold buffer limit after clock tree synthesis. The 48 register files of the 192-bit
# entries need about 12,000 buffers for the 40 ps hold margin, past the tool's limit of 20%.
export PRE_CTS_TCL = $(SYN_DIR)/hold_buffers.tcl
else ifeq ($(SYN_UNIT),matcher_small)
export DESIGN_NAME = arn_range_matcher_syn
export VERILOG_TOP_PARAMS = NumRegions 16
# Spread the die to fit the 3,218 pins of the table and request inputs on its edge. At 40% the
# edge holds about 3,100 pins at the placer's spacing of two tracks.
export CORE_UTILIZATION = 20
else ifeq ($(SYN_UNIT),regulator)
export DESIGN_NAME = arn_rate_regulator_syn
else ifeq ($(SYN_UNIT),translate_small)
export DESIGN_NAME = arn_addr_translate_syn
export VERILOG_TOP_PARAMS = NumWindows 16
# Spread the die to fit the 2,923 pins of the windows and the request pairs on its edge. At 40%
# the edge holds about 2,300 pins at the placer's spacing of two tracks, and at 15% about 3,700.
export CORE_UTILIZATION = 15
else
$(error SYN_UNIT must be port, shared, rsp_merger, range_matcher, receive, tracker_small,\
	bridge, merger_small, table_small, logger, matcher_small, translate_small or regulator)
endif

export DESIGN_NICKNAME = $(SYN_UNIT)
export VERILOG_FILES = $(RTL_FILES) $(SYN_DIR)/wrappers/$(DESIGN_NAME).sv
export VERILOG_DEFINES = -D ARN_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Register file macros behind arn_ram_1r1w
MACROS := fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_LEF)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_LIB)/$(macro).lib)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
# Repair hold to 40 ps above zero after clock tree synthesis and global routing. The routed clock
# wires reach the register files up to about 13 ps later than the global route estimates, and
# receive missed hold at BC by 11.1 ps without a margin.
export HOLD_SLACK_MARGIN = 40
export PLACE_DENSITY = 0.5

# Count routed nets and report every corner on its own after the final extraction
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
