export DESIGN_NAME ?= mtf_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

MTF_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
MTF_FILE_LIST ?= $(MTF_ROOT)/rtl/mtf_top.f

# SOURCES
# The Verilog files are the rtl/*.v lines of the file list, read by slang
# with the macro branch of the RAM wrappers.
export VERILOG_FILES = $(addprefix $(MTF_ROOT)/,$(shell sed -n 's|^\(rtl/[A-Za-z0-9_]*\.v\)$$|\1|p' $(MTF_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(MTF_ROOT)/rtl
export VERILOG_DEFINES = -DMTF_IHP_MACRO
export SDC_FILE = $(MTF_ROOT)/syn/constraint.sdc

# SYNTHESIS
# Without -noabc the coarse pass maps adders to ripple chains. SAT-based
# resource sharing is left out because on mtf_kf it had not finished after
# half an hour.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -noshare

# TIMING
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# SRAM MACROS
# The macros that mtf_ram_1p and mtf_ram_1r1w can choose.
MTF_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MTF_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(MTF_MACROS),$(MTF_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(MTF_MACROS),$(MTF_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(MTF_MACROS),$(MTF_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(MTF_MACROS),$(MTF_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(MTF_MACROS),$(MTF_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# PLACE AND ROUTE
# MTF_SIZE=small builds the formal configuration (MTF_SMALL in mtf_defs.vh).
ifeq ($(MTF_SIZE),small)
export VERILOG_DEFINES += -DMTF_SMALL
endif

# The power ring on TopMetal1 and TopMetal2 needs 20 um between die and core.
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(MTF_ROOT)/syn/macros.tcl
export PDN_TCL = $(MTF_ROOT)/syn/pdn.tcl

# Decap cells break the metal 1 spacing rule of the kit's DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
