# ORFS design configuration for ura_top or one unit on IHP SG13G2

export DESIGN_NAME = $(URA_TOP)
export DESIGN_NICKNAME = $(URA_TOP)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(shell cat $(URA_SYN_BUILD)/files.txt 2>/dev/null)
export VERILOG_DEFINES = -D URA_SRAM_MACROS
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc

# slang reads the SystemVerilog. Without -noabc the generic pass turns adders
# into ripple chains before the speed script maps them. The SAT-based sharing
# pass is turned off, because on the whole design it ran for 55 minutes
# without finishing.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -noshare

# Unit modules keep their boundary so that cells and slack can be reported per
# unit. This costs optimization across unit ports only.
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES = $(if $(filter ura_top,$(URA_TOP)),ura_ports ura_vc ura_fmt ura_prs ura_itg ura_rty ura_lan)

# SRAM macros behind rtl/common/ura_ram_1p.sv and ura_ram_2p.sv
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_TYP_LIBS = $(ADDITIONAL_LIBS)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SYNTH_CANONICALIZE_TCL = $(dir $(DESIGN_CONFIG))canonicalize.tcl

