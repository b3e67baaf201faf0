# Arnsberg-FW build and test

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

TOP := arn_firewall
RTL_LIST := rtl/arn_firewall.f
CHECKER_LIST := rtl/arn_checkers.f
LINT_WAIVERS := rtl/lint_waivers.vlt
SMALL_PARAMS := -GNumRegions=8 -GNumTags=8 -GNumFaultSlots=8 -GNumReadLines=8 \
	-GNumOrderSets=2 -GNumOrderWays=2 -GNumOrderOverflow=2 -GRxDepth=4 -GWdbDepth=4 -GDqDepth=8
SLANG_SMALL := -G NumRegions=8 -G NumTags=8 -G NumFaultSlots=8 -G NumReadLines=8 \
	-G NumOrderSets=2 -G NumOrderWays=2 -G NumOrderOverflow=2 -G RxDepth=4 -G WdbDepth=4 -G DqDepth=8

UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

VERILATOR_SIM := verilator --binary --timing --assert -j $(JOBS) \
	-Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique
SIM_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint test elab unit top-run mutants synth-matcher synth-merger model clean
.PRECIOUS: $(BUILD)/unit-%/sim

all: lint test elab

# Lint every shipped build
lint:
	@echo "== lint: verilator full size"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module $(TOP)
	@echo "== lint: verilator proof size"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module $(TOP) $(SMALL_PARAMS)
	@echo "== lint: slang full size"
	slang -Werror -f $(RTL_LIST) --top $(TOP)
	@echo "== lint: slang proof size"
	slang -Werror -f $(RTL_LIST) --top $(TOP) $(SLANG_SMALL)
	@echo "lint passed"

# Elaborate in Yosys and reject latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD)
	@echo "== elab: yosys full size"
	yosys -q -l $(BUILD)/elab.log -p "read_slang -f $(RTL_LIST) --top $(TOP); \
		hierarchy -check -top $(TOP); proc; opt_clean; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
		check -assert -noinit"
	@echo "elab passed"

# Unit testbenches
unit: $(addprefix unit-,$(UNITS))

.SECONDEXPANSION:
$(BUILD)/unit-%/sim: $(wildcard rtl/*.sv) dv/unit/%/tb.f $$(wildcard dv/unit/$$*/*.sv dv/unit/$$*/*.svh)
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR_SIM) -Mdir $(BUILD)/unit-$* -o sim -f dv/unit/$*/tb.f > $(BUILD)/unit-$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit-$*/build.log; exit 1)

unit-%: $(BUILD)/unit-%/sim
	@echo "== unit $*"
	$(BUILD)/unit-$*/sim $(SIM_RUN_FLAGS)

# Top-level testbench
$(BUILD)/top/sim: $(RTL_LIST) $(CHECKER_LIST) dv/tb/tb.f $(wildcard rtl/*.sv dv/tb/*.sv dv/tb/*.svh)
	@echo "== build top-level testbench"
	@mkdir -p $(BUILD)/top
	$(VERILATOR_SIM) -Mdir $(BUILD)/top -o sim -f dv/tb/tb.f > $(BUILD)/top/build.log 2>&1 \
		|| (tail -40 $(BUILD)/top/build.log; exit 1)

# Single top-level test, for example make top-run TEST=smoke SEED=3
top-run: $(BUILD)/top/sim
	$(BUILD)/top/sim $(SIM_RUN_FLAGS) +test=$(TEST) +seed=$(SEED)

# Every unit and top-level test, known failures excepted
test:
	BUILD=$(BUILD) JOBS=$(JOBS) bash dv/run_tests.sh

# One-line RTL faults against their tests
mutants:
	BUILD=$(BUILD) bash dv/mutants/run.sh

# Range matcher alone at full size, synthesis and slow-corner timing, outside CI
MATCHER_WORK = $(abspath $(BUILD))/syn/range_matcher
MATCHER_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_SS*.lib*)

synth-matcher:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/range_matcher/config.mk) \
		WORK_HOME=$(MATCHER_WORK) synth
	NETLIST=$(MATCHER_WORK)/results/asap7/range_matcher/base/1_2_yosys.v \
		LIB_FILES="$(MATCHER_LIBS)" sta -exit syn/range_matcher/sta.tcl

# Response merger alone at full size, with the large RAMs on register-file macros, outside CI
MERGER_WORK = $(abspath $(BUILD))/syn/rsp_merger
MERGER_LIBS = $(MATCHER_LIBS) $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*x64.lib)

synth-merger:
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/rsp_merger/config.mk) \
		WORK_HOME=$(MERGER_WORK) synth
	NETLIST=$(MERGER_WORK)/results/asap7/rsp_merger/base/1_2_yosys.v \
		LIB_FILES="$(MERGER_LIBS)" sta -exit syn/rsp_merger/sta.tcl

# Protocol models, outside CI
MODELS := arn_order arn_pipeline

model: $(addprefix model-,$(MODELS))

model-%:
	@mkdir -p $(BUILD)/model
	@echo "== model $*"
	rumur dv/model/$*.m -o $(BUILD)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	$(BUILD)/model/$*

clean:
	rm -rf $(BUILD)
