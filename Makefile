# Arnsberg-FW build and test

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

TOP := arn_firewall
RTL_LIST := rtl/arn_firewall.f
CHECKER_LIST := rtl/arn_checkers.f
LINT_WAIVERS := rtl/lint_waivers.vlt
SMALL_PARAMS := -GNumRegions=8 -GNumWindows=4 -GNumRegulators=2 -GNumTags=8 -GNumFaultSlots=8 \
	-GNumReadLines=8 -GNumOrderSets=2 -GNumOrderWays=2 -GNumOrderOverflow=2 -GRxDepth=4 -GWdbDepth=4 \
	-GDqDepth=8
SLANG_SMALL := -G NumRegions=8 -G NumWindows=4 -G NumRegulators=2 -G NumTags=8 -G NumFaultSlots=8 \
	-G NumReadLines=8 -G NumOrderSets=2 -G NumOrderWays=2 -G NumOrderOverflow=2 -G RxDepth=4 \
	-G WdbDepth=4 -G DqDepth=8

UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

# Line and user (covergroup) coverage in every simulator, COVERAGE=0 to leave it out
COVERAGE ?= 1
COVERAGE_ON_FLAGS := --coverage-line --coverage-user
COVERAGE_FLAGS := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_ON_FLAGS))
COVERAGE_DIR = $(BUILD)/coverage

SIM_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
VERILATOR_SIM := verilator --binary -j $(JOBS) $(SIM_FLAGS) $(COVERAGE_FLAGS)
SIM_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Compile the simulators through ccache when it is installed, so that builds of
# the same sources in other folders (mutant copies) reuse the objects
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all lint draws test elab unit top-run coverage formal mutants synth synth-matcher synth-merger top-macros model \
	pnr gate-netlist gate-smoke gate-xcheck clean
.PRECIOUS: $(BUILD)/unit-%/sim

all: lint test elab

# Lint every shipped build
lint:
	@echo "== lint started at $$(date +%T)"
	@echo "== lint: verilator full size"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module $(TOP)
	@echo "== lint: verilator proof size"
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_LIST) --top-module $(TOP) $(SMALL_PARAMS)
	@echo "== lint: slang full size"
	slang -Werror -f $(RTL_LIST) --top $(TOP)
	@echo "== lint: slang proof size"
	slang -Werror -f $(RTL_LIST) --top $(TOP) $(SLANG_SMALL)
	@echo "== lint: register header"
	cc -std=c99 -Wall -Werror -fsyntax-only sw/arn_firewall_regs.h
	@$(MAKE) --no-print-directory draws BUILD=$(BUILD)
	@echo "lint passed"

# Random draws of the testbenches as Verilator writes them with and without coverage, which
# must be the same, so that a seed gives the same stimulus in both builds. Translate a unit
# testbench with the flags of its own build and with the design, because Verilator places the
# design's code in the same functions as the testbench's and so merges them differently.
DRAWS_DIR = $(BUILD)/draws
DRAWS_FILES := rtl/arn_pkg.sv $(filter dv/tb/%_if.sv,$(wildcard dv/tb/*.sv)) dv/tb/arn_tb_pkg.sv
DRAWS_UNIT_FLAGS := --cc --exe --main $(SIM_FLAGS)

define DRAWS_UNIT
	@echo "-- draws of unit $(1)"
	@mkdir -p $(DRAWS_DIR)/unit-$(1)
	verilator $(DRAWS_UNIT_FLAGS) $(UNIT_FLAGS_$(1)) -Mdir $(DRAWS_DIR)/unit-$(1)/plain -f dv/unit/$(1)/tb.f \
		> $(DRAWS_DIR)/unit-$(1)/plain.log 2>&1 || (tail -40 $(DRAWS_DIR)/unit-$(1)/plain.log; exit 1)
	verilator $(DRAWS_UNIT_FLAGS) $(COVERAGE_ON_FLAGS) $(UNIT_FLAGS_$(1)) -Mdir $(DRAWS_DIR)/unit-$(1)/coverage \
		-f dv/unit/$(1)/tb.f > $(DRAWS_DIR)/unit-$(1)/coverage.log 2>&1 \
		|| (tail -40 $(DRAWS_DIR)/unit-$(1)/coverage.log; exit 1)
	python3 dv/draws/compare_draws.py $(DRAWS_DIR)/unit-$(1)/plain $(DRAWS_DIR)/unit-$(1)/coverage \
		|| echo "unit-$(1)" >> $(DRAWS_DIR)/differ.txt

endef

draws:
	@echo "== lint: testbench draws with and without coverage"
	@rm -rf $(DRAWS_DIR)
	@mkdir -p $(DRAWS_DIR)/top
	@echo "-- draws of the top-level testbench"
	@printf 'module arn_tb_draws;\n  import arn_tb_pkg::*;\nendmodule\n' > $(DRAWS_DIR)/top/arn_tb_draws.sv
	verilator --cc $(SIM_FLAGS) $(TOP_SIM_FLAGS) +incdir+dv/tb --top-module arn_tb_draws \
		-Mdir $(DRAWS_DIR)/top/plain $(DRAWS_FILES) $(DRAWS_DIR)/top/arn_tb_draws.sv \
		> $(DRAWS_DIR)/top/plain.log 2>&1 || (tail -40 $(DRAWS_DIR)/top/plain.log; exit 1)
	verilator --cc $(SIM_FLAGS) $(TOP_SIM_FLAGS) $(COVERAGE_ON_FLAGS) +incdir+dv/tb --top-module arn_tb_draws \
		-Mdir $(DRAWS_DIR)/top/coverage $(DRAWS_FILES) $(DRAWS_DIR)/top/arn_tb_draws.sv \
		> $(DRAWS_DIR)/top/coverage.log 2>&1 || (tail -40 $(DRAWS_DIR)/top/coverage.log; exit 1)
	python3 dv/draws/compare_draws.py $(DRAWS_DIR)/top/plain $(DRAWS_DIR)/top/coverage \
		|| echo "top" >> $(DRAWS_DIR)/differ.txt
	$(foreach unit,$(UNITS),$(call DRAWS_UNIT,$(unit)))
	@if [ -s $(DRAWS_DIR)/differ.txt ]; then \
		echo "draws differ between the builds in: $$(tr '\n' ' ' < $(DRAWS_DIR)/differ.txt)"; exit 1; fi
	@echo "draws alike in the top-level testbench and $(words $(UNITS)) unit testbenches"

# Elaborate in Yosys and reject latches, loops and bad drivers
elab:
	@echo "== elab started at $$(date +%T)"
	@mkdir -p $(BUILD)
	@echo "== elab: yosys full size"
	yosys -q -l $(BUILD)/elab.log -p "read_slang -f $(RTL_LIST) --top $(TOP); \
		hierarchy -check -top $(TOP); proc; opt_clean; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
		check -assert -noinit"
	@echo "elab passed"

# Unit testbenches
unit: $(addprefix unit-,$(UNITS))

# Group a unit's C++ files in eight whatever JOBS is, so that the mutant builds, which run
# with their own job count, find the objects of make test in the compiler cache. A range
# matcher mutant then recompiles in 27 s of CPU time instead of 77 s with two groups.
UNIT_GROUPS := --output-groups 8

# Build the check pipeline without DFG, which folds the region compare at 128 regions into
# one function of 16 MB that takes most of the compile time
UNIT_FLAGS_range_matcher := -fno-dfg

.SECONDEXPANSION:
$(BUILD)/unit-%/sim: $(wildcard rtl/*.sv) dv/unit/%/tb.f $$(wildcard dv/unit/$$*/*.sv dv/unit/$$*/*.svh)
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR_SIM) $(UNIT_GROUPS) $(UNIT_FLAGS_$*) -Mdir $(BUILD)/unit-$* -o sim -f dv/unit/$*/tb.f \
		> $(BUILD)/unit-$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit-$*/build.log; exit 1)

unit-%: $(BUILD)/unit-%/sim
	@echo "== unit $*"
	@mkdir -p $(COVERAGE_DIR)
	$(BUILD)/unit-$*/sim $(SIM_RUN_FLAGS) +verilator+coverage+file+$(COVERAGE_DIR)/unit-$*.dat

# Top-level testbench. Build it without DFG, which folds the range matcher's region compare
# into four functions of about 17 MB. Those take about half of the build's CPU time and need
# nearly 3 GB per compiler job. Without DFG the long tests give the same checks and coverage
# at about the same speed. Split the generated functions at 4,000 statements, because the
# evaluation functions otherwise reach 3 MB each and the compiler slows on them more than in
# proportion. The split takes about 15% off the build's CPU time at the same test speed.
TOP_SIM_FLAGS ?= -fno-dfg --output-split-cfuncs 4000

# Compile the top-level C++ in 16 groups whatever JOBS is, so that a mutant build finds all
# but the group of its changed line in the compiler cache of make test. With the default of
# one group per job it recompiled half the model, about 250 s of CPU time instead of 90 s.
TOP_GROUPS := --output-groups 16

$(BUILD)/top/sim: $(RTL_LIST) $(CHECKER_LIST) dv/tb/tb.f $(wildcard rtl/*.sv dv/tb/*.sv dv/tb/*.svh)
	@echo "== build top-level testbench"
	@mkdir -p $(BUILD)/top
	$(VERILATOR_SIM) $(TOP_SIM_FLAGS) $(TOP_GROUPS) -Mdir $(BUILD)/top -o sim -f dv/tb/tb.f \
		> $(BUILD)/top/build.log 2>&1 \
		|| (tail -40 $(BUILD)/top/build.log; exit 1)

# Single top-level test, for example make top-run TEST=smoke SEED=3
top-run: $(BUILD)/top/sim
	@mkdir -p $(COVERAGE_DIR)
	$(BUILD)/top/sim $(SIM_RUN_FLAGS) +test=$(TEST) +seed=$(SEED) \
		+verilator+coverage+file+$(COVERAGE_DIR)/top-$(TEST)-$(SEED).dat

# Top-level testbench on the register file models that ARN_ASAP7_MACROS maps to
MACRO_MODELS := $(wildcard dv/macros/*.sv)
MACRO_TESTS := smoke:1 random:4 latency:20

$(BUILD)/top-macros/sim: $(RTL_LIST) $(CHECKER_LIST) dv/tb/tb.f $(MACRO_MODELS) $(wildcard rtl/*.sv dv/tb/*.sv dv/tb/*.svh)
	@echo "== build top-level testbench with macro models"
	@mkdir -p $(BUILD)/top-macros
	$(VERILATOR_SIM) +define+ARN_ASAP7_MACROS -Mdir $(BUILD)/top-macros -o sim -f dv/tb/tb.f $(MACRO_MODELS) \
		> $(BUILD)/top-macros/build.log 2>&1 || (tail -40 $(BUILD)/top-macros/build.log; exit 1)

top-macros: $(BUILD)/top-macros/sim
	@for entry in $(MACRO_TESTS); do \
		test=$${entry%%:*}; seed=$${entry##*:}; \
		echo "== top-level $$test seed $$seed on macro models"; \
		$(BUILD)/top-macros/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
			+test=$$test +seed=$$seed \
			+verilator+coverage+file+$(BUILD)/top-macros/coverage-$$test-$$seed.dat || exit 1; \
	done

# Every unit and top-level test, known failures excepted
test:
	@echo "== test started at $$(date +%T)"
	BUILD=$(BUILD) JOBS=$(JOBS) bash dv/run_tests.sh

# Line and branch coverage of the shipped RTL and the test plan's cover points, from make test
coverage:
	@echo "== coverage started at $$(date +%T)"
	python3 dv/coverage/coverage.py $(BUILD)

# One-line RTL faults against their tests. They are built with the flags of make test, so
# that every C++ file a fault does not reach comes from the compiler cache of its unit build.
mutants:
	@echo "== mutants started at $$(date +%T)"
	BUILD=$(BUILD) bash dv/mutants/run.sh

# SymbiYosys proofs of one port at the proof size
formal:
	@echo "== formal started at $$(date +%T)"
	BUILD=$(BUILD) JOBS=$(JOBS) bash dv/formal/run.sh

# Synthesis of each unit at full size on ASAP7 with slow-corner timing, outside CI
SYN_UNITS := port shared range_matcher rsp_merger regulator
SYN_WORK = $(abspath $(BUILD))/syn
SYN_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_SS*.lib*) \
	$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib)
SYN_TOP_port := arn_port_syn
SYN_TOP_shared := arn_shared_syn
SYN_TOP_range_matcher := arn_range_matcher_syn
SYN_TOP_rsp_merger := arn_rsp_merger_syn
SYN_TOP_logger := arn_viol_logger_syn
SYN_TOP_regulator := arn_rate_regulator_syn
SYN_SUMMARY_port := --round-trip

synth: $(addprefix synth-,$(SYN_UNITS))

synth-matcher: synth-range_matcher

synth-merger: synth-rsp_merger

synth-%:
	@echo "== synth $*"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) SYN_UNIT=$* \
		WORK_HOME=$(SYN_WORK) synth
	@mkdir -p $(SYN_WORK)/sta/$*
	@echo "== timing $*"
	DESIGN_NAME=$(SYN_TOP_$*) NETLIST=$(SYN_WORK)/results/asap7/$*/base/1_2_yosys.v \
		LIB_FILES="$(SYN_LIBS)" REPORT_DIR=$(SYN_WORK)/sta/$* PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
		openroad -no_init -exit syn/sta.tcl > $(SYN_WORK)/sta/$*/sta.log 2>&1 || (cat $(SYN_WORK)/sta/$*/sta.log; exit 1)
	@cat $(SYN_WORK)/sta/$*/sta.log
	python3 syn/summary.py $(SYN_WORK)/reports/asap7/$*/base/synth_stat.txt $(SYN_WORK)/sta/$*/sta.log \
		$(SYN_SUMMARY_$*)

# Layout of each unit at reduced size on ASAP7, outside CI
PNR_UNITS := merger_small logger table_small receive matcher_small tracker_small bridge translate_small \
	regulator
PNR_WORK = $(abspath $(BUILD))/pnr
PNR_CORES ?= 3

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 syn/layout_summary.py $(PNR_WORK) $(PNR_UNITS)

pnr-%:
	@echo "== layout $*: synthesis"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) SYN_UNIT=$* \
		WORK_HOME=$(PNR_WORK) synth
	python3 syn/layout_summary.py --synth $(PNR_WORK) $*
	@echo "== layout $*: floorplan to final report"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) SYN_UNIT=$* \
		WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)

# Netlist of the top at proof size with full receive buffers, simulated at gate level, outside CI
GATE_DIR = $(abspath $(BUILD))/gate
GATE_PARAMS := NumRegions 8 NumWindows 4 NumRegulators 2 NumTags 8 NumFaultSlots 8 NumReadLines 8 \
	NumOrderSets 2 NumOrderWays 2 NumOrderOverflow 2 RxDepth 64 WdbDepth 4 DqDepth 8
GATE_TB_PARAMS := -GNumRegions=8 -GNumWindows=4 -GNumRegulators=2 -GNumTags=8 -GNumFaultSlots=8 \
	-GNumReadLines=8 -GNumOrderSets=2 -GNumOrderWays=2 -GRxDepth=64 -GWdbDepth=4 -GDqDepth=8
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
TB_FILES := $(filter dv/tb/%,$(shell cat dv/tb/tb.f))

$(GATE_DIR)/arn_firewall.v: $(RTL_LIST) $(wildcard rtl/*.sv) syn/gate.tcl
	@echo "== gate-level netlist at proof size"
	@mkdir -p $(GATE_DIR)
	GATE_DIR=$(GATE_DIR) GATE_PARAMS="$(GATE_PARAMS)" PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
		yosys -c syn/gate.tcl > $(GATE_DIR)/synth.log 2>&1 || (tail -40 $(GATE_DIR)/synth.log; exit 1)
	@grep -E "cells$$|Chip area" $(GATE_DIR)/stat.txt

gate-netlist: $(GATE_DIR)/arn_firewall.v

# The netlist has its sizes built in, so the testbench's size parameters find no match in it.
# Build without coverage, which would count every flop of the netlist, and compile the model
# without optimization, because the smoke test runs only a few thousand cycles.
GATE_VERILATOR := $(filter-out $(COVERAGE_FLAGS),$(VERILATOR_SIM)) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

$(GATE_DIR)/smoke/sim: $(GATE_DIR)/arn_firewall.v dv/gate/arn_gate.vlt $(MACRO_MODELS) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@echo "== build top-level testbench on the netlist"
	@mkdir -p $(GATE_DIR)/smoke
	$(GATE_VERILATOR) -Wno-PINNOTFOUND +define+ARN_GATE_NETLIST -Mdir $(GATE_DIR)/smoke -o sim --top-module arn_tb_top \
		$(GATE_TB_PARAMS) +incdir+dv/tb dv/gate/arn_gate.vlt rtl/arn_pkg.sv $(GATE_DIR)/arn_firewall_sim.v \
		$(MACRO_MODELS) $(TB_FILES) > $(GATE_DIR)/smoke/build.log 2>&1 || (tail -40 $(GATE_DIR)/smoke/build.log; exit 1)

# Tests on the netlist as test:seed. xlat_ports gives every port its own identity and
# translation enables, so it fails when the rotation in syn/gate.tcl hands a port the select
# of another port. reg_ports gives regulators 0 and 1 of every port their own settings and
# reads their words while traffic runs, so it fails when a port's traffic or a register
# access reaches the regulators of another port.
GATE_TESTS := smoke:1 xlat_ports:910 reg_ports:925

gate-smoke: $(GATE_DIR)/smoke/sim
	@for entry in $(GATE_TESTS); do \
		test=$${entry%%:*}; seed=$${entry##*:}; \
		echo "== top-level $$test seed $$seed on the netlist"; \
		$(GATE_DIR)/smoke/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
			+test=$$test +seed=$$seed || exit 1; \
	done

gate-xcheck: $(GATE_DIR)/arn_firewall.v
	@echo "== reset from X on the netlist"
	@mkdir -p $(GATE_DIR)/xcheck
	iverilog -g2012 -o $(GATE_DIR)/xcheck/sim -s arn_gate_xcheck_tb dv/gate/arn_gate_xcheck_tb.sv \
		$(GATE_DIR)/arn_firewall.v $(MACRO_MODELS) $(GATE_CELLS) > $(GATE_DIR)/xcheck/build.log 2>&1 \
		|| (tail -40 $(GATE_DIR)/xcheck/build.log; exit 1)
	vvp -n $(GATE_DIR)/xcheck/sim | tee $(GATE_DIR)/xcheck/run.log
	@grep -q "^xcheck passed" $(GATE_DIR)/xcheck/run.log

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
