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
OUTPUT_SPLIT ?= 20000
OUTPUT_SPLIT_CFUNCS ?= 2000
VL_FLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	--output-split $(OUTPUT_SPLIT) --output-split-cfuncs $(OUTPUT_SPLIT_CFUNCS) -Wno-fatal \
	-CFLAGS "-std=c++17"
VL_BASE := $(VL_FLAGS) -j $(JOBS)

# The simulation builds compile under the jobserver of the make that started
# them, so several builds and the test runs share $(JOBS) slots. Verilator
# passes no -j of its own to that make, and the + on its line hands it the
# jobserver. The C++ is joined into twice as many files as there are slots.
# On 8 slots that leaves the file of the csr_counters test, a fifth of the
# compile time of a top-level build, nearly alone in its group, so it ends
# the build no later than it must.
OUTPUT_GROUPS ?= $(shell echo $$((2 * $(JOBS))))
VL_SIM := $(VL_FLAGS) --verilate-jobs $(JOBS) --output-groups $(OUTPUT_GROUPS)

# A build of one testbench starts a jobserver of $(JOBS) slots, or joins the
# one it runs under (the mutant runs share one)
JOBS_FLAG = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# C++ optimisation. Verilator puts the code that runs once (constructors and
# the time-zero settle of the whole design, a fifth of a top-level build) in
# its slow files, which build at -O0; only the per-cycle code of the top-level
# testbenches is optimised. The unit testbenches run briefly and build fastest
# at -O0 throughout.
TB_OPT_CFLAGS ?= -O1
GATE_OPT_CFLAGS ?= -O1
UNIT_OPT_CFLAGS ?= -O0
opt_flags = -MAKEFLAGS "OPT_FAST=$(1) OPT_GLOBAL=$(1) OPT_SLOW=-O0"
VL_COV := --coverage-line --coverage-user dv/tb/coverage.vlt

# The tests that depend on the format set, which the gate runs on the dense
# and sequenced builds
FORMAT_TESTS := $(sort $(shell sed 's/\#.*//' dv/tests/regress_seq.list | awk 'NF { print $$1 }'))
SEQ_LIST := dv/tests/regress_seq.list

.PHONY: all lint lint-verilator lint-verilator-macros lint-slang lint-slang-macros elab test test-one gate regress units cov-units unit coverage formal synth pnr gls gls-x model mutants mutants-draw clean

all: lint test elab

# Lint: Verilator -Wall and slang on the behavioural and the macro build, the
# four at once
LINTS := lint-verilator lint-verilator-macros lint-slang lint-slang-macros

lint:
	$(MAKE) -j$(JOBS) --output-sync=target $(LINTS)

lint-verilator:
	$(VERILATOR) --lint-only $(VL_COMMON)

lint-verilator-macros:
	$(VERILATOR) --lint-only $(VL_COMMON) +define+URA_SRAM_MACROS -f $(MACRO_F)

lint-slang:
	$(SLANG) --top ura_top -f $(RTL_F)

lint-slang-macros:
	$(SLANG) --top ura_top -D URA_SRAM_MACROS -f $(RTL_F) -f $(MACRO_F)

# Elaboration check: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Top-level testbenches. Every build has all the checkers. tb, tb_dense and
# tb_seq hold every test of the default, dense (FORMAT=1) and sequenced
# (FORMAT=2) format sets; the gate's dense and sequenced builds hold only the
# tests of regress_seq.list, and cov/tb is the default build with coverage.
TB_DEPS := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.f rtl/*/*.sv dv/sva/*.sv dv/tb/* dv/sram/*.sv) $(MACRO_F)

# The dense builds run the RAM wrappers on the SRAM macro models, with their
# falling-edge input copies, and the other builds on the behavioural arrays.
MACRO_BUILD := +define+URA_SRAM_MACROS -f $(MACRO_F)

# $(1) build folder, $(2) C++ optimisation, $(3) further Verilator options
define TB_BUILD
$(BUILD)/$(1)/Vtb_top: $(TB_DEPS) $(if $(findstring TESTS,$(3)),$(SEQ_LIST))
	mkdir -p $(BUILD)/$(1)
	+$(VERILATOR) $(VL_SIM) $(call opt_flags,$(2)) $(3) --Mdir $(BUILD)/$(1) --top-module tb_top -o Vtb_top \
		-f $(RTL_F) -f $(TB_F) > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call TB_BUILD,tb,$(TB_OPT_CFLAGS),))
$(eval $(call TB_BUILD,tb_dense,$(TB_OPT_CFLAGS),-GFORMAT=1 $(MACRO_BUILD)))
$(eval $(call TB_BUILD,tb_seq,$(TB_OPT_CFLAGS),-GFORMAT=2))
$(eval $(call TB_BUILD,tb_dense_gate,$(GATE_OPT_CFLAGS),-GFORMAT=1 -GTESTS='"$(FORMAT_TESTS)"' $(MACRO_BUILD)))
$(eval $(call TB_BUILD,tb_seq_gate,$(GATE_OPT_CFLAGS),-GFORMAT=2 -GTESTS='"$(FORMAT_TESTS)"'))
$(eval $(call TB_BUILD,cov/tb,$(TB_OPT_CFLAGS),$(VL_COV)))

# make test is the gate: every unit testbench and every top-level test once in
# the default build, and the format tests in the dense and sequenced builds.
# make test TEST=name SEED=n [FORMAT=dense|seq] runs one test.
test:
ifeq ($(TEST),)
	$(MAKE) gate
else
	$(MAKE) test-one
endif

FORMAT_DIR := $(if $(filter dense,$(FORMAT)),tb_dense,$(if $(filter seq,$(FORMAT)),tb_seq,tb))
TB_DIR := $(FORMAT_DIR)$(if $(and $(FORMAT),$(filter $(TEST),$(FORMAT_TESTS))),_gate)

test-one:
	$(MAKE) $(JOBS_FLAG) $(BUILD)/$(TB_DIR)/Vtb_top
	$(BUILD)/$(TB_DIR)/Vtb_top +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# run_regress.py builds every testbench of a run list through REGRESS_MAKE,
# all at once, and starts the runs of each as soon as it is built. Builds and
# runs share $(JOBS) slots.
REGRESS_MAKE = $(MAKE) --no-print-directory BUILD=$(BUILD) JOBS=$(JOBS)
REGRESS = $(PYTHON) dv/run_regress.py --build $(BUILD) --jobs $(JOBS) --make "$(REGRESS_MAKE)"

gate:
	$(REGRESS) --one-seed --unit-seeds 1 --units "$(UNITS)" \
		--bin $(BUILD)/tb/Vtb_top --list dv/tests/regress.list \
		--dense-bin $(BUILD)/tb_dense_gate/Vtb_top --dense-list $(SEQ_LIST) \
		--seq-bin $(BUILD)/tb_seq_gate/Vtb_top --seq-list $(SEQ_LIST)

# The whole regression, every listed seed on the three full builds; run before
# landing, outside CI
regress:
	$(REGRESS) --units "$(UNITS)" \
		--bin $(BUILD)/tb/Vtb_top --list dv/tests/regress.list \
		--dense-bin $(BUILD)/tb_dense/Vtb_top \
		--seq-bin $(BUILD)/tb_seq/Vtb_top --seq-list $(SEQ_LIST)

# Unit testbenches: dv/unit/<unit>/tb.f with top module tb_<unit>, plain in
# $(BUILD)/unit and with coverage in $(BUILD)/cov/unit
units: $(addprefix unit-build-,$(UNITS))
cov-units: $(addprefix cov-unit-build-,$(UNITS))

unit-build-%:
	mkdir -p $(BUILD)/unit/$*
	+$(VERILATOR) $(VL_SIM) $(call opt_flags,$(UNIT_OPT_CFLAGS)) --Mdir $(BUILD)/unit/$* --top-module tb_$* -o Vtb_$* \
		-f dv/unit/$*/tb.f > $(BUILD)/unit/$*/build.log 2>&1 || (tail -40 $(BUILD)/unit/$*/build.log; exit 1)

cov-unit-build-%:
	mkdir -p $(BUILD)/cov/unit/$*
	+$(VERILATOR) $(VL_SIM) $(call opt_flags,$(UNIT_OPT_CFLAGS)) $(VL_COV) --Mdir $(BUILD)/cov/unit/$* --top-module tb_$* \
		-o Vtb_$* -f dv/unit/$*/tb.f > $(BUILD)/cov/unit/$*/build.log 2>&1 || (tail -40 $(BUILD)/cov/unit/$*/build.log; exit 1)

unit:
	$(MAKE) $(JOBS_FLAG) unit-build-$(UNIT)
	$(BUILD)/unit/$(UNIT)/Vtb_$(UNIT) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# Coverage: its own instrumented builds run every unit testbench and every
# default-build test once, then the data is merged and checked
COV_DIR := $(BUILD)/coverage

coverage:
	$(REGRESS) --logs $(BUILD)/cov/logs --no-field-checks \
		--one-seed --unit-seeds 1 --units "$(UNITS)" --unit-bin-dir $(BUILD)/cov/unit --unit-target 'cov-unit-build-{}' \
		--bin $(BUILD)/cov/tb/Vtb_top --list dv/tests/regress.list --coverage $(COV_DIR)/data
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
gls_netlist = $(BUILD)/syn/$(1)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
GLS_NETLIST ?= $(call gls_netlist,ura_top)
GLS_KEEP := ura_ports ura_vc ura_fmt ura_prs ura_itg ura_rty ura_lan
GLS_TEST ?= read_single
GLS_OPT_CFLAGS ?= -O0
CELL_V := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CELLS := $(BUILD)/gls/sg13g2_stdcell_functional.v

$(GLS_CELLS): $(CELL_V)/sg13g2_stdcell.v
	mkdir -p $(dir $@)
	sed -e '/^\s*specify/,/^\s*endspecify/d' -e 's/delayed_//g' $< > $@

# Verilator runs the reset flops on their own edge-triggered models instead of
# the PDK primitive, whose table it evaluates out of order with the flops
# that feed it (doc/synthesis.rst). Icarus keeps the PDK models.
GLS_FLOPS := dv/gls/sg13g2_flops_verilator.v
GLS_VL_CELLS := $(BUILD)/gls/sg13g2_stdcell_verilator.v

$(GLS_VL_CELLS): $(GLS_CELLS)
	awk '/^module sg13g2_dfrbpq?_[12] / { skip = 1 } !skip { print } /^endmodule/ { skip = 0 }' $< > $@

# Verilator inlines cell instances in a time that grows much faster than their
# number, so Yosys replaces the cells of a unit netlist by their functions
# first. It reads the PDK models of the gates and the flop models above. It
# cannot read the UDP tables of the muxes, so their functions come from the
# Liberty file. Any other cell, and the SRAM macros, stay instances.
GLS_LIBERTY := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
GLS_SRAM_LIBERTY := $(foreach macro,$(basename $(notdir $(shell cat $(MACRO_F)))), \
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(macro)_typ_1p20V_25C.lib)
GLS_YS_CELLS := $(BUILD)/gls/sg13g2_stdcell_yosys.v

$(GLS_YS_CELLS): $(GLS_VL_CELLS)
	awk '/^module / { text = ""; udp = 0 } { text = text $$0 "\n" } /ihp_/ { udp = 1 } \
		/^endmodule/ { if (!udp) printf "%s", text }' $< > $@.gates
	muxes=$$(awk '/^module / { name = $$2; mux = 0; state = 0 } /ihp_mux/ { mux = 1 } \
		/ihp_(dff|latch)/ { state = 1 } /^endmodule/ { if (mux && !state) printf "%s ", name }' $<); \
		test -n "$$muxes" && $(YOSYS) -q -p "read_liberty -ignore_miss_func $(GLS_LIBERTY); \
		select $$muxes; write_verilog -noattr -selected $@.muxes"
	cat $@.gates $@.muxes > $@

# Both adapters of the top-level testbench run as netlists. The testbench
# reads only the packages of the RTL, the checkers bound into the RTL and the
# cover module, which reads RTL signals, are left out, and the FORMAT
# parameter has no pin on the netlist, which keeps the default format. With
# GLS_UNITS set (GLS_UNITS="ura_itg ura_rty"), only those units are netlists,
# each from its own make -C syn netlist TOP=<unit>, and the rest of both
# adapters is RTL without their checkers.
#
# Every unit netlist, its cells mapped as above, is verilated on its own into
# a library, which both adapters share and later builds reuse. Verilator's hierarchical mode would
# do the same, but its first pass reads the whole design and held 8 GB on the
# seven unit netlists. The ura_top netlist is split into one file per module.
GLS_UNIT ?=
GLS_UNITS ?= $(GLS_UNIT)
GLS_BLOCKS = $(or $(GLS_UNITS),$(GLS_KEEP))
GLS_SPLIT := $(BUILD)/gls/top
GLS_LIB_DIR = $(BUILD)/gls/$(if $(GLS_UNITS),unit,top_lib)
gls_source = $(if $(GLS_UNITS),$(call gls_netlist,$(1)),$(GLS_SPLIT)/$(1).v)
GLS_LIBS = $(foreach unit,$(GLS_BLOCKS),$(GLS_LIB_DIR)/$(unit)/lib$(unit).a)
GLS_RTL = $(shell sh syn/expand_filelist.sh $(RTL_F) | \
	$(if $(GLS_UNITS),grep -v $(foreach unit,$(GLS_UNITS),-e '/$(unit)\.sv$$'),grep '_pkg\.sv$$'))
GLS_TB_FILES = $(shell grep -v -e '^dv/tb/ura_tb_cover\.sv$$' \
	$(if $(GLS_UNITS),$(foreach unit,$(GLS_UNITS),-e '^dv/sva/$(unit)_checker\.sv$$'),-e '^dv/sva/') $(TB_F))
GLS_SUFFIX = $(subst $(eval) ,,$(patsubst ura_%,_%,$(GLS_UNITS)))
GLS_DIR = $(BUILD)/gls/tb$(GLS_SUFFIX)
# Verilator otherwise joins the C++ into one file per build job, and one such
# file of the ura_prs netlist held 3.5 GB in the compiler for over 12 minutes
GLS_VL_LIB = $(filter-out --binary --timing,$(VL_BASE)) --cc --build --output-groups 0 $(call opt_flags,$(GLS_OPT_CFLAGS))

# One awk run writes every module file, so they are one grouped target and a
# new netlist rebuilds every unit library
$(GLS_SPLIT)/ura_top.v $(addprefix $(GLS_SPLIT)/,$(addsuffix .v,$(GLS_KEEP))) &: $(GLS_NETLIST)
	mkdir -p $(GLS_SPLIT)
	awk -v dir=$(GLS_SPLIT)/ '/^module /{ name = $$2; sub(/\(.*/, "", name); out = dir name ".v" } \
		out != "" { print > out } /^endmodule/ { close(out); out = "" }' $<

define GLS_LIB
$(GLS_LIB_DIR)/$(1)/$(1)_gates.v: $(call gls_source,$(1)) $(GLS_YS_CELLS) $(GLS_FLOPS)
	mkdir -p $$(dir $$@)
	$(YOSYS) -q -l $$(dir $$@)/gates.log -p "read_verilog $(GLS_YS_CELLS) $(GLS_FLOPS); \
		read_liberty -lib -nooverwrite $(GLS_LIBERTY) $(GLS_SRAM_LIBERTY); read_verilog -noautowire $$<; \
		hierarchy -check -top $(1); proc; flatten -noscopeinfo; opt_clean -purge; write_verilog -noattr $$@"

$(GLS_LIB_DIR)/$(1)/lib$(1).a: $(GLS_LIB_DIR)/$(1)/$(1)_gates.v $(GLS_VL_CELLS) $(GLS_FLOPS)
	$(VERILATOR) $(GLS_VL_LIB) --lib-create $(1) --top-module $(1) --Mdir $$(dir $$@) -f $(MACRO_F) \
		$(GLS_VL_CELLS) $(GLS_FLOPS) $(CELL_V)/sg13g2_udp.v $$< > $$(dir $$@)/build.log 2>&1 || (tail -40 $$(dir $$@)/build.log; exit 1)
endef
$(foreach unit,$(GLS_BLOCKS),$(eval $(call GLS_LIB,$(unit))))

$(GLS_DIR)/Vtb_top: $(GLS_LIBS) $(if $(GLS_UNITS),,$(GLS_SPLIT)/ura_top.v) $(TB_DEPS)
	mkdir -p $(dir $@)
	$(VERILATOR) $(VL_BASE) $(call opt_flags,$(GLS_OPT_CFLAGS)) --Mdir $(dir $@) --top-module tb_top -o Vtb_top \
		-Wno-PINNOTFOUND $(GLS_RTL) -f $(MACRO_F) $(GLS_VL_CELLS) $(GLS_FLOPS) $(CELL_V)/sg13g2_udp.v \
		$(if $(GLS_UNITS),,$(GLS_SPLIT)/ura_top.v) $(foreach unit,$(GLS_BLOCKS),$(GLS_LIB_DIR)/$(unit)/$(unit).sv) \
		$(abspath $(GLS_LIBS)) $(GLS_TB_FILES) > $(dir $@)/build.log 2>&1 || (tail -40 $(dir $@)/build.log; exit 1)

gls: $(GLS_DIR)/Vtb_top
	$< +TEST=$(GLS_TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# The reset check runs on the ura_top netlist, on ura_top's RTL around the
# seven unit netlists (GLS_UNITS="$(GLS_KEEP)"), or on ura_rty alone
# (GLS_UNITS=ura_rty). Icarus cannot evaluate the formatter image function, so
# the RTL is read without the format parameters, which the netlist lacks too.
GLS_NETLISTS = $(if $(GLS_UNITS),$(foreach unit,$(GLS_UNITS),$(call gls_netlist,$(unit))),$(GLS_NETLIST))
GLS_X_WIRING := $(BUILD)/gls/ura_top_wiring.sv
GLS_X_TB = tb_gls_reset$(if $(filter-out ura_rty,$(GLS_UNITS)),,$(if $(GLS_UNITS),_rty))
GLS_X_RTL = rtl/common/ura_pkg.sv $(if $(filter-out ura_rty,$(GLS_UNITS)),$(GLS_X_WIRING))
GLS_X_LOG = $(BUILD)/gls/reset$(GLS_SUFFIX).log

$(GLS_X_WIRING): rtl/ura_top.sv
	mkdir -p $(dir $@)
	sed -e '/^#($$/,/^) ($$/c\(' -e '/^  ura_fmt #($$/,/^  ) u_fmt ($$/c\  ura_fmt u_fmt (' $< > $@

gls-x: $(GLS_CELLS) $(GLS_X_WIRING)
	@for netlist in $(GLS_NETLISTS); do test -f $$netlist || { echo "no netlist at $$netlist"; exit 1; }; done
	$(IVERILOG) -g2012 -o $(GLS_X_LOG:.log=.vvp) -s $(GLS_X_TB) $(GLS_X_RTL) \
		-f $(MACRO_F) $(GLS_CELLS) $(CELL_V)/sg13g2_udp.v $(GLS_NETLISTS) dv/gls/$(GLS_X_TB).sv
	$(VVP) -n $(GLS_X_LOG:.log=.vvp) | tee $(GLS_X_LOG)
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
