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

# Coverage. The default top-level build and the unit testbenches count lines,
# branches and cover points, and every run writes its own data file, so the
# regression runs once for both test and coverage. The dense build stays plain.
COVERAGE ?= 1
COV_DIR := $(BUILD)/coverage
VL_COV := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
cov_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DIR)/data/$(1).dat)

.PHONY: all lint elab test test-one regress units unit coverage formal synth pnr gls gls-x model mutants mutants-draw clean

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

# Top-level testbenches: the default format set, the dense set (FORMAT=1) and
# the sequenced set (FORMAT=2)
TB_DEPS := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv dv/sva/*.sv dv/tb/*)

$(BUILD)/tb/Vtb_top: $(TB_DEPS)
	mkdir -p $(BUILD)/tb
	$(VERILATOR) $(VL_SIM) $(VL_COV) --Mdir $(BUILD)/tb --top-module tb_top -o Vtb_top \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/tb/build.log 2>&1 || (tail -40 $(BUILD)/tb/build.log; exit 1)

$(BUILD)/tb_dense/Vtb_top: $(TB_DEPS)
	mkdir -p $(BUILD)/tb_dense
	$(VERILATOR) $(VL_SIM) --Mdir $(BUILD)/tb_dense --top-module tb_top -o Vtb_top -GFORMAT=1 \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/tb_dense/build.log 2>&1 || (tail -40 $(BUILD)/tb_dense/build.log; exit 1)

$(BUILD)/tb_seq/Vtb_top: $(TB_DEPS)
	mkdir -p $(BUILD)/tb_seq
	$(VERILATOR) $(VL_SIM) --Mdir $(BUILD)/tb_seq --top-module tb_top -o Vtb_top -GFORMAT=2 \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/tb_seq/build.log 2>&1 || (tail -40 $(BUILD)/tb_seq/build.log; exit 1)

# One test: make test TEST=name SEED=n [FORMAT=dense|seq]. Without TEST, the whole regression.
test:
ifeq ($(TEST),)
	$(MAKE) -j3 regress JOBS=4
else
	$(MAKE) test-one
endif

TB_DIR := $(if $(filter dense,$(FORMAT)),tb_dense,$(if $(filter seq,$(FORMAT)),tb_seq,tb))

test-one: $(BUILD)/$(TB_DIR)/Vtb_top
	mkdir -p $(COV_DIR)/data
	$(BUILD)/$(TB_DIR)/Vtb_top +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		$(if $(filter tb,$(TB_DIR)),$(call cov_file,$(TEST)_$(SEED)))

regress: $(BUILD)/tb/Vtb_top $(BUILD)/tb_dense/Vtb_top $(BUILD)/tb_seq/Vtb_top units
	$(PYTHON) dv/run_regress.py --bin $(BUILD)/tb/Vtb_top --dense-bin $(BUILD)/tb_dense/Vtb_top \
		--list dv/tests/regress.list \
		--seq-bin $(BUILD)/tb_seq/Vtb_top --seq-list dv/tests/regress_seq.list \
		--units "$(UNITS)" --build $(BUILD) $(if $(filter 1,$(COVERAGE)),--coverage $(COV_DIR)/data)

# Unit testbenches: dv/unit/<unit>/tb.f with top module tb_<unit>
units: $(addprefix unit-build-,$(UNITS))

unit-build-%:
	mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VL_UNIT) $(VL_COV) --Mdir $(BUILD)/unit/$* --top-module tb_$* -o Vtb_$* \
		-f dv/unit/$*/tb.f > $(BUILD)/unit/$*/build.log 2>&1 || (tail -40 $(BUILD)/unit/$*/build.log; exit 1)

unit: unit-build-$(UNIT)
	mkdir -p $(COV_DIR)/data
	$(BUILD)/unit/$(UNIT)/Vtb_$(UNIT) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		$(call cov_file,unit_$(UNIT)_$(SEED))

# Coverage report of what the last test runs wrote; runs the regression when
# there is no data
coverage:
	@if ! ls $(COV_DIR)/data/*.dat > /dev/null 2>&1; then $(MAKE) test; fi
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/data --out $(COV_DIR) \
		--exclusions dv/coverage/exclusions.txt --cover-list dv/coverage/cover_points.txt --target 90

# Formal proofs: every dv/formal/*/*.sby, run in $(BUILD)/formal
formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal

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
