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
# The top-level testbench runs long tests, so it is compiled at -O1; the unit
# testbenches run briefly and build fastest at -O0 (measured on the whole run)
OPT_CFLAGS ?= -O1
UNIT_OPT_CFLAGS ?= -O0
VL_BASE := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
	--output-split 20000 --output-split-cfuncs 2000 -Wno-fatal -CFLAGS "-std=c++17"
VL_SIM := $(VL_BASE) -CFLAGS "$(OPT_CFLAGS)"
VL_UNIT := $(VL_BASE) -CFLAGS "$(UNIT_OPT_CFLAGS)"

.PHONY: all lint elab test test-one regress units unit synth pnr gls gls-x model mutants mutants-draw clean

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

# Top-level testbenches: the default format set, and the dense set (FORMAT=1)
TB_DEPS := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv dv/sva/*.sv dv/tb/*)

$(BUILD)/tb/Vtb_top: $(TB_DEPS)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) $(VL_SIM) --Mdir $(BUILD)/tb --top-module tb_top -o Vtb_top \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/tb/build.log 2>&1 || (tail -40 $(BUILD)/tb/build.log; exit 1)

$(BUILD)/tb_dense/Vtb_top: $(TB_DEPS)
	mkdir -p $(BUILD)/tb_dense
	$(VERILATOR) $(VL_SIM) --Mdir $(BUILD)/tb_dense --top-module tb_top -o Vtb_top -GFORMAT=1 \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/tb_dense/build.log 2>&1 || (tail -40 $(BUILD)/tb_dense/build.log; exit 1)

# One test: make test TEST=name SEED=n [FORMAT=dense]. Without TEST, the whole regression.
test:
ifeq ($(TEST),)
	$(MAKE) -j3 regress JOBS=4
else
	$(MAKE) test-one
endif

TB_DIR := $(if $(filter dense,$(FORMAT)),tb_dense,tb)

test-one: $(BUILD)/$(TB_DIR)/Vtb_top
	$(BUILD)/$(TB_DIR)/Vtb_top +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

regress: $(BUILD)/tb/Vtb_top $(BUILD)/tb_dense/Vtb_top units
	$(PYTHON) dv/run_regress.py --bin $(BUILD)/tb/Vtb_top --dense-bin $(BUILD)/tb_dense/Vtb_top \
		--list dv/tests/regress.list \
		--units "$(UNITS)" --build $(BUILD)

# Unit testbenches: dv/unit/<unit>/tb.f with top module tb_<unit>
units: $(addprefix unit-build-,$(UNITS))

unit-build-%:
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VL_UNIT) --Mdir $(BUILD)/unit/$* --top-module tb_$* -o Vtb_$* \
		-f dv/unit/$*/tb.f > $(BUILD)/unit/$*/build.log 2>&1 || (tail -40 $(BUILD)/unit/$*/build.log; exit 1)

unit: unit-build-$(UNIT)
	$(BUILD)/unit/$(UNIT)/Vtb_$(UNIT) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# Synthesis and timing on IHP SG13G2, outside CI
synth:
	$(MAKE) -C syn synth

# Layout of one module (TOP=ura_rty) or of the module list, outside CI
pnr:
	$(MAKE) -C syn pnr $(if $(TOP),TOP=$(TOP))

# Gate-level checks of the synthesized ura_top, outside CI. The cell models
# lose their specify blocks, whose delayed copies of the flop inputs Icarus
# does not drive.
PDK_ROOT ?= /opt/pdk
IVERILOG ?= iverilog
VVP ?= vvp
GLS_NETLIST ?= $(BUILD)/syn/ura_top/results/ihp-sg13g2/ura_top/base/1_2_yosys.v
GLS_TEST ?= read_single
CELL_V := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CELLS := $(BUILD)/gls/sg13g2_stdcell_functional.v

$(GLS_CELLS): $(CELL_V)/sg13g2_stdcell.v
	mkdir -p $(dir $@)
	sed -e '/^\s*specify/,/^\s*endspecify/d' -e 's/delayed_//g' $< > $@

# Both adapters of the top-level testbench run as netlists. The testbench
# reads only the packages of the RTL, the checkers bound into the RTL are left
# out, and the FORMAT parameter has no pin on the netlist, which keeps the
# default format. With GLS_UNIT set (GLS_UNIT=ura_rty), only that unit is a
# netlist and the rest of both adapters is RTL, without that unit's checker.
GLS_UNIT ?=
GLS_RTL = $(if $(GLS_UNIT),$(shell sh syn/expand_filelist.sh $(RTL_F) | \
	grep -v '/$(GLS_UNIT)\.sv$$'),$(shell sh syn/expand_filelist.sh $(RTL_F) | grep '_pkg\.sv$$'))
GLS_TB_FILES = $(shell grep -v $(if $(GLS_UNIT),'^dv/sva/$(GLS_UNIT)_checker\.sv$$','^dv/sva/') $(TB_F))
GLS_DIR = $(BUILD)/gls/tb$(if $(GLS_UNIT),_$(GLS_UNIT))

$(GLS_DIR)/Vtb_top: $(GLS_CELLS) $(GLS_NETLIST) $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM) --Mdir $(dir $@) --top-module tb_top -o Vtb_top \
		-Wno-PINNOTFOUND $(GLS_RTL) -f $(MACRO_F) $(GLS_CELLS) $(CELL_V)/sg13g2_udp.v \
		$(GLS_NETLIST) $(GLS_TB_FILES) > $(dir $@)/build.log 2>&1 || (tail -40 $(dir $@)/build.log; exit 1)

gls: $(GLS_DIR)/Vtb_top
	$< +TEST=$(GLS_TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# The reset check runs on ura_top, or with GLS_UNIT=ura_rty on that unit alone
GLS_X_TB = tb_gls_reset$(if $(GLS_UNIT),_$(patsubst ura_%,%,$(GLS_UNIT)))
GLS_X_LOG = $(BUILD)/gls/$(GLS_X_TB).log

gls-x: $(GLS_CELLS)
	@test -f $(GLS_NETLIST) || (echo "no netlist at $(GLS_NETLIST), run make synth"; exit 1)
	$(IVERILOG) -g2012 -o $(BUILD)/gls/$(GLS_X_TB).vvp -s $(GLS_X_TB) rtl/common/ura_pkg.sv \
		-f $(MACRO_F) $(GLS_CELLS) $(CELL_V)/sg13g2_udp.v $(GLS_NETLIST) dv/gls/$(GLS_X_TB).sv
	$(VVP) -n $(BUILD)/gls/$(GLS_X_TB).vvp | tee $(GLS_X_LOG)
	grep -q '^PASS' $(GLS_X_LOG)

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
