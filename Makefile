# Uranophane-D2D build, lint and test targets

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)
TEST ?=
SEED ?= 1
UNIT ?=

RTL_F := rtl/ura_top.f
MACRO_F := syn/sram_models.f
TB_F := dv/tb/tb.f
UNITS := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))

VL_COMMON := -Wall --top-module ura_top rtl/lint.vlt -f $(RTL_F)
OPT_CFLAGS ?= -O1
VL_SIM := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
	--output-split 20000 --output-split-cfuncs 2000 \
	-Wno-fatal -CFLAGS "$(OPT_CFLAGS)" -CFLAGS "-std=c++17"

.PHONY: all lint elab test test-one regress units unit synth model mutants mutants-draw clean

all: lint test elab

# Lint: Verilator -Wall and slang on the behavioural and the macro build
lint:
	$(VERILATOR) --lint-only $(VL_COMMON)
	$(VERILATOR) --lint-only $(VL_COMMON) +define+URA_SRAM_MACROS -f $(MACRO_F)
	$(SLANG) --top ura_top -f $(RTL_F)
	$(SLANG) --top ura_top -D URA_SRAM_MACROS -f $(RTL_F) -f $(MACRO_F)

# Elaboration check: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Top-level testbench
TB_DEPS := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv dv/sva/*.sv dv/tb/*)

$(BUILD)/tb/Vtb_top: $(TB_DEPS)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) $(VL_SIM) --Mdir $(BUILD)/tb --top-module tb_top -o Vtb_top \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/tb/build.log 2>&1 || (tail -40 $(BUILD)/tb/build.log; exit 1)

# One test: make test TEST=name SEED=n. Without TEST, the whole regression.
test:
ifeq ($(TEST),)
	$(MAKE) -j4 regress
else
	$(MAKE) test-one
endif

test-one: $(BUILD)/tb/Vtb_top
	$(BUILD)/tb/Vtb_top +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

regress: $(BUILD)/tb/Vtb_top units
	$(PYTHON) dv/run_regress.py --bin $(BUILD)/tb/Vtb_top --list dv/tests/regress.list \
		--units "$(UNITS)" --build $(BUILD)

# Unit testbenches: dv/unit/<unit>/tb.f with top module tb_<unit>
units: $(addprefix unit-build-,$(UNITS))

unit-build-%:
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VL_SIM) --Mdir $(BUILD)/unit/$* --top-module tb_$* -o Vtb_$* \
		-f dv/unit/$*/tb.f > $(BUILD)/unit/$*/build.log 2>&1 || (tail -40 $(BUILD)/unit/$*/build.log; exit 1)

unit: unit-build-$(UNIT)
	$(BUILD)/unit/$(UNIT)/Vtb_$(UNIT) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# Synthesis and timing on IHP SG13G2, outside CI
synth:
	$(MAKE) -C syn synth

# Murphi protocol models, outside CI
model:
	$(MAKE) -C model

# Mutation runs
mutants-draw:
	$(PYTHON) dv/mutants/draw.py

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
