# Synthesis and pre-placement timing on IHP SG13G2, of ura_top or of one unit (TOP=ura_prs)

FLOW_HOME ?= /opt/orfs/flow
PDK_ROOT ?= /opt/pdk
REPO := $(abspath ..)
SYN_DIR := $(abspath .)
TOP ?= ura_top
SYN_BUILD ?= $(REPO)/build/syn/$(TOP)
SNAPSHOT ?= /tmp/ura_syn_snapshot_$(TOP)
RTL_REV ?=
NUM_CORES ?= $(shell nproc)
OPENROAD ?= openroad
PYTHON ?= python3

# Yosys abc hangs when TMPDIR is long
export TMPDIR := /tmp
export FLOW_HOME PDK_ROOT NUM_CORES
export URA_SNAPSHOT := $(SNAPSHOT)
export URA_TOP := $(TOP)
export URA_SYN_BUILD := $(SYN_BUILD)

FLOW_CONFIG ?= config.mk
DESIGN_CONFIG := $(SYN_DIR)/$(FLOW_CONFIG)
include $(DESIGN_CONFIG)

ORFS := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(DESIGN_CONFIG) \
	WORK_HOME=$(SYN_BUILD)
RESULTS := $(SYN_BUILD)/results/ihp-sg13g2/$(TOP)/base
REPORTS := $(SYN_BUILD)/reports/ihp-sg13g2/$(TOP)/base

# A unit, or a module inside one, is read from the file list that holds it,
# behind the common one
UNIT_LIST := $(firstword $(shell cd $(REPO) && grep -l '/$(TOP)\.sv$$' rtl/*/*.f))
FILE_LISTS := $(if $(filter ura_top,$(TOP)),rtl/ura_top.f,rtl/common/common.f $(UNIT_LIST))
export URA_RESULTS := $(RESULTS)
export URA_REPORTS := $(REPORTS)

.PHONY: synth snapshot netlist timing submodules pnr pnr-resume layout layout-resume clean

synth: timing

# The RTL is copied first so that edits in the tree during a run cannot mix
# two versions of a file into one netlist. RTL_REV takes a commit instead of
# the working tree.
snapshot:
	rm -rf $(SNAPSHOT)
	mkdir -p $(SNAPSHOT) $(SYN_BUILD)
ifeq ($(RTL_REV),)
	cp -r $(REPO)/rtl $(SNAPSHOT)/rtl
	git -C $(REPO) rev-parse HEAD > $(SYN_BUILD)/snapshot_base.txt
	git -C $(REPO) status --short rtl >> $(SYN_BUILD)/snapshot_base.txt
else
	git -C $(REPO) archive $(RTL_REV) rtl | tar -x -C $(SNAPSHOT)
	git -C $(REPO) rev-parse $(RTL_REV) > $(SYN_BUILD)/snapshot_base.txt
endif
	cd $(SNAPSHOT) && for list in $(FILE_LISTS); do sh $(SYN_DIR)/expand_filelist.sh $$list; done \
		> $(SYN_BUILD)/files.txt

netlist: snapshot
	rm -rf $(RESULTS) $(SYN_BUILD)/logs $(REPORTS) $(SYN_BUILD)/objects
	$(ORFS) synth

timing: netlist
	mkdir -p $(REPORTS)
	cd $(SYN_BUILD) && $(OPENROAD) -no_init -exit \
		-log $(REPORTS)/sta.log $(SYN_DIR)/sta.tcl

# Generic-gate count of every sub-module of a unit, hierarchy kept, and the
# five largest by their own cells. Run it on a unit, not on ura_top; a unit
# of one module lists none.
SRAM_SLANG_ARGS := $(foreach m,$(SRAM_MACROS),--blackboxed-module $(m)) \
	$(addprefix $(REPO)/,$(shell cat $(SYN_DIR)/sram_models.f))

submodules: snapshot
	cd $(SYN_BUILD) && yosys -q -p "read_slang -D SYNTHESIS -D URA_SRAM_MACROS --keep-hierarchy \
		--ignore-assertions $(SRAM_SLANG_ARGS) --top $(TOP) $$(tr '\n' ' ' < files.txt); \
		hierarchy -top $(TOP); synth -top $(TOP) -noshare; tee -q -o submodules_stat.txt stat"
	awk '/^=== design hierarchy/ { exit } /^=== / { name = $$2 } / cells$$/ && name != "$(TOP)" { \
		print $$1, name; name = "" }' $(SYN_BUILD)/submodules_stat.txt | sort -rn | head -5 \
		| tee $(SYN_BUILD)/submodules.txt
	test -s $(SYN_BUILD)/submodules_stat.txt

# Layout of one module in build/pnr/<module>. Without TOP the modules of
# PNR_MODULES are laid out in turn, smallest first. The parser, the lanes and
# the ports are over the size we lay out whole, so their largest sub-modules
# stand in for them. The ports sub-modules come last, ranked by the flop and
# word-level cell bits of their elaborated RTL, because they have no cell count.
PNR_PORTS_MODULES := ura_prt_strm_out ura_prt_mgr_read ura_prt_sub_read ura_prt_sub_write \
	ura_prt_mgr_write ura_prt_regs ura_prt_strm_in
PNR_MODULES ?= ura_lan_rx_lane ura_rty ura_lan_health ura_lan_tx ura_prs_fifo ura_itg \
	ura_fmt ura_vc $(PNR_PORTS_MODULES)
PNR_BUILD = $(REPO)/build/pnr/$(TOP)
PNR_STEP ?= finish
PNR_ARGS = TOP=$(TOP) FLOW_CONFIG=pnr.mk SYN_BUILD=$(PNR_BUILD) \
	SNAPSHOT=/tmp/ura_pnr_snapshot_$(TOP) NUM_CORES=$(NUM_CORES)

ifeq ($(origin TOP),command line)
pnr:
	$(MAKE) layout $(PNR_ARGS)
else
pnr:
	failed=; for module in $(PNR_MODULES); do \
		$(MAKE) pnr TOP=$$module || failed="$$failed $$module"; done; \
	test -z "$$failed" || (echo "layout failed:$$failed"; exit 1)
endif

# Resume a layout run from its last finished step, with the same RTL snapshot
pnr-resume:
	$(MAKE) layout-resume $(PNR_ARGS)

layout-resume:
	$(ORFS) finish
	$(PYTHON) $(SYN_DIR)/pnr_report.py $(SYN_BUILD)

# PNR_STEP=place stops after placement, for a quick look at pins and density
layout: snapshot
	rm -rf $(SYN_BUILD)/results $(SYN_BUILD)/logs $(SYN_BUILD)/reports $(SYN_BUILD)/objects
	$(ORFS) $(PNR_STEP)
	$(if $(filter finish,$(PNR_STEP)),$(PYTHON) $(SYN_DIR)/pnr_report.py $(SYN_BUILD))

clean:
	rm -rf $(SYN_BUILD) $(SNAPSHOT)
