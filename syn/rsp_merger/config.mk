# Response merger alone at full size, ASAP7

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_DIR := $(abspath $(SYN_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = arn_rsp_merger_syn
export DESIGN_NICKNAME = rsp_merger

export VERILOG_FILES = $(REPO_DIR)/rtl/arn_pkg.sv \
	$(REPO_DIR)/rtl/arn_alloc_if.sv \
	$(REPO_DIR)/rtl/arn_done_if.sv \
	$(REPO_DIR)/rtl/arn_retire_if.sv \
	$(REPO_DIR)/rtl/arn_epoch_if.sv \
	$(REPO_DIR)/rtl/arn_flit_if.sv \
	$(REPO_DIR)/rtl/arn_ram_1r1w.sv \
	$(REPO_DIR)/rtl/arn_fifo.sv \
	$(REPO_DIR)/rtl/arn_merger_event_lane.sv \
	$(REPO_DIR)/rtl/arn_merger_event_queue.sv \
	$(REPO_DIR)/rtl/arn_merger_wide_fifo.sv \
	$(REPO_DIR)/rtl/arn_merger_slot_ram.sv \
	$(REPO_DIR)/rtl/arn_merger_order_table.sv \
	$(REPO_DIR)/rtl/arn_merger_slot_state.sv \
	$(REPO_DIR)/rtl/arn_merger_flit_packer.sv \
	$(REPO_DIR)/rtl/arn_rsp_merger.sv \
	$(SYN_DIR)/arn_rsp_merger_syn.sv
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Large RAMs map onto the platform register files, and the order-list table stays in flops
export VERILOG_DEFINES = -D ARN_ASAP7_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export SYNTH_MEMORY_MAX_BITS = 131072

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
