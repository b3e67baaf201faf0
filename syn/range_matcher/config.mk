# Range matcher alone at full size, ASAP7

SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_DIR := $(abspath $(SYN_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = arn_range_matcher_syn
export DESIGN_NICKNAME = range_matcher

export VERILOG_FILES = $(REPO_DIR)/rtl/arn_pkg.sv \
	$(REPO_DIR)/rtl/arn_req_if.sv \
	$(REPO_DIR)/rtl/arn_table_if.sv \
	$(REPO_DIR)/rtl/arn_epoch_if.sv \
	$(REPO_DIR)/rtl/arn_dec_if.sv \
	$(REPO_DIR)/rtl/arn_src_check.sv \
	$(REPO_DIR)/rtl/arn_range_matcher.sv \
	$(SYN_DIR)/arn_range_matcher_syn.sv
export SDC_FILE = $(SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
