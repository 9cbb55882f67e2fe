# =============================================================================
# config.mk
# Layout settings for the flow, one block a run
# =============================================================================

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# The block and its netlist come from the command line, so one file serves
# either variant or a single unit laid out on its own.
ifeq ($(MWS_TOP),)
  $(error MWS_TOP must name the block to lay out)
endif
ifeq ($(MWS_NETLIST),)
  $(error MWS_NETLIST must name the synthesized netlist)
endif

export PLATFORM            = asap7
export DESIGN_NAME         = $(MWS_TOP)
export DESIGN_NICKNAME     = $(MWS_TOP)
export VERILOG_FILES       = $(MWS_NETLIST)
export SYNTH_NETLIST_FILES = $(MWS_NETLIST)
export SDC_FILE            = $(dir $(DESIGN_CONFIG))mws.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Setup is closed at the slow corner, where synthesis was timed.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Register file and shared-memory macros
# -----------------------------------------------------------------------------
# The blocks of Malvasia-LSU (mws_lsu_*) take the shared-memory macro.
ifneq ($(filter mws_lsu_%,$(MWS_TOP)),)
  export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
  export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
else
  export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
  export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
endif
export MACRO_PLACE_HALO = 2 2

# The macros have no GDS of their own.
export GDS_ALLOW_EMPTY  = fake.*

# The register file unit places its 128 macros in arrays by bank
# (macro_place.tcl), in a die sized for that array with a ring of about 10 um
# for the port buffers. The same die serves both variants. Its pins stay on M4
# and M5 two tracks apart, as in the trial layouts of one bank that routed clean.
ifeq ($(MWS_TOP),mws_rf)
  export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
  export RF_MACRO_COUNT      = 128
  export RF_CHANNEL_WIDTH    = 10
  export RF_ROW_GAP          = 0.96
  export DIE_AREA            = 0 0 316 300
  export CORE_AREA           = 2 2 314 298
  export CORE_UTILIZATION    =
  export IO_PLACER_H         = M4
  export IO_PLACER_V         = M5
  export PLACE_PINS_ARGS     =
endif

# The shared memory of Malvasia-LSU places its 32 macros the same way, each
# bank a stack of its two macros with a channel on its right, 8 banks to a row.
ifeq ($(MWS_TOP),mws_lsu_smem)
  export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
  export MACRO_NAME_PATTERN  = g_bank.([0-9]+).*g_macro.([0-9]+).*u_macro
  export RF_MACRO_COUNT      = 32
  export RF_CHANNEL_WIDTH    = 10
  export RF_ROW_GAP          = 0.96
  export DIE_AREA            = 0 0 180 200
  export CORE_AREA           = 2 2 178 198
  export CORE_UTILIZATION    =
  export IO_PLACER_H         = M4
  export IO_PLACER_V         = M5
  export PLACE_PINS_ARGS     =
endif

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# Macros take about half of the cell area, so the core is sized loosely. The
# dispatch and collector units and the glue between the units get a larger
# core, because their edges must hold their ports (mws_dispatch has 12,793 port
# bits in variant A and 21,364 in B, mws_opc 9,529 and 19,018, mws_glue 2,471
# and 3,600). One figure serves both variants.
UNIT_UTILIZATION_mws_dispatch = 14
UNIT_UTILIZATION_mws_opc      = 35
UNIT_UTILIZATION_mws_glue     = 15

# Of Malvasia-LSU, the AXI manager has 2,440 port bits on 3,599 cells, and the
# glue has 32 ports on 30 cells.
UNIT_UTILIZATION_mws_lsu_axi  = 20
UNIT_UTILIZATION_mws_lsu_glue = 1

export CORE_UTILIZATION      ?= $(or $(UNIT_UTILIZATION_$(MWS_TOP)),40)
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Pins go on every track of two layers each way, because the port bits of some
# units outnumber the tracks of one layer along their edges.
export IO_PLACER_H     ?= M4 M6
export IO_PLACER_V     ?= M5 M7
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to a slack of 20 ps, because detailed route moved a register
# loop of one unit 0.3 ps below zero at BC where no margin was set.
export HOLD_SLACK_MARGIN = 20

# Some blocks hold nearly every register through a feedback mux, so most of
# their ends need a hold buffer: the instruction buffer and the fault queue of
# the core, and the line tracker and AXI manager of Malvasia-LSU, whose tables
# and channel registers miss the margin at 9,293 and 2,289 ends before repair.
# Hold repair stopped at its default cap of 20 % of the cells in these, and BC
# hold failed after route (mws_ibuffer of variant A by 4.03 ps, mws_lsu_tracker
# by 4.62 ps, mws_lsu_axi by 0.52 ps) or passed by 0.56 ps (mws_fault_queue of
# variant A). They get a second hold repair after the clock tree with the cap
# raised (hold_repair.tcl). Each figure serves both variants of the core.
UNIT_HOLD_BUFFER_PERCENT_mws_ibuffer     = 50
UNIT_HOLD_BUFFER_PERCENT_mws_fault_queue = 50
UNIT_HOLD_BUFFER_PERCENT_mws_lsu_tracker = 50
UNIT_HOLD_BUFFER_PERCENT_mws_lsu_axi     = 50

ifneq ($(UNIT_HOLD_BUFFER_PERCENT_$(MWS_TOP)),)
  export MWS_HOLD_BUFFER_PERCENT = $(UNIT_HOLD_BUFFER_PERCENT_$(MWS_TOP))
  export POST_CTS_TCL            = $(dir $(DESIGN_CONFIG))hold_repair.tcl
endif

# -----------------------------------------------------------------------------
# Port delays after the clock tree
# -----------------------------------------------------------------------------
# The flow clears SDC_FILE before this step, so the hook reads the figures from
# its own copy of the path.
export MWS_SDC_FILE = $(SDC_FILE)
export PRE_CTS_TCL  = $(dir $(DESIGN_CONFIG))port_reference.tcl

# -----------------------------------------------------------------------------
# Sign-off report
# -----------------------------------------------------------------------------
# Timing by corner, routed nets and port constraints, read by check_layout.py
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
