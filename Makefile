# Arnsberg-FW build and test

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

RTL_LIST := rtl/arn_firewall.f
CHECKER_LIST := rtl/arn_checkers.f
UNITS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

VERILATOR_SIM := verilator --binary --timing --assert -j $(JOBS) \
	-Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique
SIM_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint test elab unit model clean

all: lint test elab

# Unit testbenches
unit: $(addprefix unit-,$(UNITS))

unit-%:
	@echo "== unit $*"
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR_SIM) -Mdir $(BUILD)/unit-$* -o sim -f dv/unit/$*/tb.f > $(BUILD)/unit-$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit-$*/build.log; exit 1)
	$(BUILD)/unit-$*/sim $(SIM_RUN_FLAGS)

test: unit

clean:
	rm -rf $(BUILD)
