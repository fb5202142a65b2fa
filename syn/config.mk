export DESIGN_NAME ?= mtf_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

MTF_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
MTF_FILE_LIST ?= $(MTF_ROOT)/rtl/mtf_top.f

# SOURCES
# The Verilog files are the rtl/*.v lines of the file list and of the lists
# it reads with -f, read by slang with the macro branch of the RAM wrappers
# and the list's +define+ lines (MTF_WIDE in rtl/mtf_top_wide.f).
mtf_list_lines = $(shell sed -n -e 's|^\(rtl/[A-Za-z0-9_]*\.v\)$$|\1|p' \
  -e 's|^-f \(rtl/[A-Za-z0-9_]*\.f\)$$|\1|p' -e 's|^+define+\([A-Za-z0-9_]*\)$$|-D\1|p' $(1))
mtf_list = $(foreach line,$(call mtf_list_lines,$(1)),$(if $(filter %.f,$(line)),$(call mtf_list,$(MTF_ROOT)/$(line)),$(line)))
MTF_LIST_ITEMS := $(call mtf_list,$(MTF_FILE_LIST))
MTF_LIST_DEFINES := $(filter -D%,$(MTF_LIST_ITEMS))
export VERILOG_FILES = $(addprefix $(MTF_ROOT)/,$(filter %.v,$(MTF_LIST_ITEMS)))
export VERILOG_INCLUDE_DIRS = $(MTF_ROOT)/rtl
export VERILOG_DEFINES = $(strip -DMTF_IHP_MACRO $(MTF_LIST_DEFINES))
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
# A list that defines MTF_SMALL itself (rtl/mtf_top_wide_small.f) must come
# with MTF_SIZE=small, because the geometry below is chosen by MTF_SIZE.
ifeq ($(MTF_SIZE),small)
ifeq ($(filter -DMTF_SMALL,$(MTF_LIST_DEFINES)),)
export VERILOG_DEFINES += -DMTF_SMALL
endif
else ifneq ($(filter -DMTF_SMALL,$(MTF_LIST_DEFINES)),)
$(error $(MTF_FILE_LIST) defines MTF_SMALL, so MTF_SIZE must be small)
endif

# The power ring on TopMetal1 and TopMetal2 needs 20 um between die and core.
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(MTF_ROOT)/syn/macros.tcl
export PDN_TCL = $(MTF_ROOT)/syn/pdn.tcl
export POST_GLOBAL_ROUTE_TCL = $(MTF_ROOT)/syn/antenna.tcl
export PRE_CTS_TCL = $(MTF_ROOT)/syn/repair_cap.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MTF_ROOT)/syn/repair_cap.tcl
export MTF_REPAIR_ROUNDS ?= 4

ifeq ($(DESIGN_NAME)-$(MTF_SIZE),mtf_stub_fmt-small)
# GEOMETRY BANKS
# The eight RAM tiles (784 um wide) sit in rows of two whose pin edges face
# two logic bands, so the core is two tiles wide (see macro_rows.tcl). Each
# row gets a placement blockage after macro placement. The I/O pins stay on
# the left and right edges beside the bands.
export DIE_AREA = 0 0 1690 760
export CORE_AREA = 20 20 1670 740
export CORE_UTILIZATION =
export MACRO_PLACEMENT_TCL = $(MTF_ROOT)/syn/macro_rows.tcl
export MTF_PLACE_MACRO = 1
export POST_MACRO_PLACE_TCL = $(MTF_ROOT)/syn/macro_blockage.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* \
  -exclude left:0-115 -exclude left:295-475 -exclude left:650-760 \
  -exclude right:0-115 -exclude right:295-475 -exclude right:650-760

# The macros cover Metal1 to Metal3 and about half of Metal4, so up to the
# default top layer (Metal5) there is almost no vertical track over them.
# TopMetal1 is opened for signals to give the router those tracks.
export MAX_ROUTING_LAYER = TopMetal1

# Setup is repaired to 0.5 ns of slack. With no margin, the worst path
# (s_raw_stub to a macro write enable) went from +1.15 ns after clock-tree
# synthesis to -0.01 ns once global routing had added its antenna jumpers.
export SETUP_SLACK_MARGIN = 0.5

# After its first detailed route at 0 violations, the router's antenna
# repair added diodes on 33 nets and the re-route then stayed at 4 to 27
# violations for 58 iterations. The diodes of global routing get a larger
# margin here so that the router has none left to add.
export MTF_ANTENNA_MARGIN = 60
else ifeq ($(DESIGN_NAME)-$(MTF_SIZE),mtf_stub_buf-full)
# LANE RAMS
# Each lane's five 256x16 tiles form one row of macro_rows.tcl, so the core
# is five tiles wide and twelve rows tall. Each of the six logic bands holds
# the slot counts and write address of the two lanes that face it, so a
# macro and its logic share the branches of the clock tree. With every macro
# in one column at the edge of the core, the macros got a tree of their own
# and missed hold by 0.835 ns at the fast corner after clock-tree synthesis.
# The 2,171 ports go beside the bands on Metal3 and Metal5, because on Metal3
# alone they would take 92 % of the slots. The pin exclusions follow the rows
# in the macro placement log and must move with the die.
export DIE_AREA = 0 0 2260 2960
export CORE_AREA = 20 20 2240 2940
export CORE_UTILIZATION =
export MACRO_PLACEMENT_TCL = $(MTF_ROOT)/syn/macro_rows.tcl
export POST_MACRO_PLACE_TCL = $(MTF_ROOT)/syn/macro_blockage.tcl
export IO_CONSTRAINTS = $(MTF_ROOT)/syn/stub_buf_pins.tcl
export IO_PLACER_H = Metal3 Metal5
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* \
  -exclude left:0-175 -exclude left:364-658 -exclude left:847-1142 -exclude left:1331-1625 \
  -exclude left:1814-2108 -exclude left:2297-2592 -exclude left:2781-2960 \
  -exclude right:0-175 -exclude right:364-658 -exclude right:847-1142 -exclude right:1331-1625 \
  -exclude right:1814-2108 -exclude right:2297-2592 -exclude right:2781-2960

# CLOCK INSERTION
# In the top the flops that drive and take the ports sit at the end of a
# clock tree balanced with this one, so the ports are timed against a clock
# 0.8 ns after the clock port (see constraint.sdc). The figure is our budget
# for the insertion delay to the far macros, and the clock-tree run must
# report at least that much at the fast corner. Only the layout gets it,
# because synthesis writes its unit models for a top timed with an ideal
# clock.
ifeq ($(MTF_LAYOUT),1)
export MTF_IO_CLOCK_LATENCY = 0.8
endif
else ifeq ($(DESIGN_NAME)-$(MTF_SIZE),mtf_ht-small)
# The readout's window and rank logic is dense in wires. At the common density
# detailed routing still had thousands of violations after three passes.
export CORE_UTILIZATION = 28
export PLACE_DENSITY = 0.48
export CORE_ASPECT_RATIO = 1
else ifeq ($(if $(filter mtf_rz_% mtf_kf%,$(DESIGN_NICKNAME)),piece)-$(MTF_SIZE),piece-small)
# The r-z and Kalman pieces are multiplier datapaths. At the common density
# mtf_rz_seed still had 2,500 Metal2 shorts and spacing faults after three
# detailed-routing passes, with global routing at 16 % of Metal2. The pieces
# go by their nickname, so the engine's RAMs (mtf_kf_*_ram) and the r-z
# copies of the view stages are placed the same way.
export CORE_UTILIZATION = 28
export PLACE_DENSITY = 0.48
export CORE_ASPECT_RATIO = 1

# Less global-routing capacity on Metal2 and Metal3 (see fastroute.tcl).
export FASTROUTE_TCL = $(MTF_ROOT)/syn/fastroute.tcl

# A parent with its children as shells has a port on every child pin
# (mtf_rz_filter 5,117, mtf_kf 3,640), more than one layer per edge holds at
# the die that its cells give, so its pins use two layers each way.
ifneq ($(strip $(MTF_SHELLS)),)
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
endif

# mtf_rz_filter with its sixteen seeds as shells: at 28 % its layout under
# the port budget of constraint.sdc stopped in global routing with
# congestion (GRT-0116), after hold repair had buffered its 5,117 ports, so
# its core is larger.
ifeq ($(DESIGN_NICKNAME),mtf_rz_filter)
export CORE_UTILIZATION = 22
endif

# mtf_kf_update is the wiring between its stages, 3,936 cells and 7,182
# ports, so its die is set by the pins rather than by the cells.
# mtf_kf with its engines, preparation and reciprocal as shells stopped in
# global routing with congestion (GRT-0116) at 28 % and at 22 %, because the
# placer still packs its glue to the piece density. Its cells are spread
# over a die set by hand at a lower density.
ifeq ($(DESIGN_NICKNAME),mtf_kf)
export DIE_AREA = 0 0 1500 1500
export CORE_AREA = 20 20 1480 1480
export CORE_UTILIZATION =
export PLACE_DENSITY = 0.30
endif

ifeq ($(DESIGN_NICKNAME),mtf_kf_update)
export DIE_AREA = 0 0 1200 1200
export CORE_AREA = 20 20 1180 1180
export CORE_UTILIZATION =

# Its hold paths run from input ports straight into the first pipeline
# flops. With the common 0.2 ns margin, repair after clock-tree synthesis
# stopped at its buffer cap (171 buffers) with every hold slack already
# above +0.118 ns, so the margin is 0.1 ns here.
export HOLD_SLACK_MARGIN = 0.1
endif
else ifeq ($(DESIGN_NAME)-$(MTF_SIZE),mtf_z0_hist-small)
# WIRE LOADS
# ABC sizes and buffers with the wire-load model that the typical library
# selects by the area of the mapped logic. The histogram maps to 462,000 um^2
# before buffering, which selects "100k" (44 fF on a net with one sink, 267 fF
# on one with five), and buffering then added 57,357 buffers to 44,578 gates.
# Synthesis reads a copy of the library without the selection, so ABC uses
# the library's default model "1k" (2 fF and 12 fF) instead. The layout reads
# the slow and fast libraries (CORNERS) and is not affected.
MTF_TYP_LIB = $(FLOW_HOME)/platforms/$(PLATFORM)/lib/sg13g2_stdcell_typ_1p20V_25C.lib
export LIB_FILES = $(WORK_HOME)/sg13g2_stdcell_typ_1k.lib $(ADDITIONAL_TYP_LIBS)

%/sg13g2_stdcell_typ_1k.lib: $(MTF_TYP_LIB)
	mkdir -p $(@D)
	grep -q default_wire_load_selection $<
	sed '/default_wire_load_selection/d' $< > $@

export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO ?= 1
else
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO ?= 1
endif

# Decap cells break the metal 1 spacing rule of the kit's DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
