# =============================================================================
# config.mk : layout of one demodulator unit on ASAP7
# =============================================================================

# The Makefile passes UNIT, UNIT_NETLIST and UNIT_SDC.
SYN_HOME := $(dir $(DESIGN_CONFIG))
include $(SYN_HOME)macros.mk

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES       = $(UNIT_NETLIST)
export SDC_FILE            = $(UNIT_SDC)

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------
export CORNER          = WC
export CORNERS         = WC BC
export ADDITIONAL_LEFS = $(RAM_MACRO_LEFS)
export ADDITIONAL_LIBS = $(RAM_MACRO_LIBS)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 20
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_HOME)macro_place.tcl

# The equalizer reads its 54 register files as one array, so the read and
# write buses of every column cross the others. With 16 um channels the
# router left thousands of via faults at the pin edges. Pin edges half an M5
# track off the grid of the others also failed (macro_place.tcl).
ifeq ($(UNIT),cdm_eqm)
export MACRO_CHANNEL_MAX = 32
export MACRO_EDGE_PITCH  = 10.8
endif

# -----------------------------------------------------------------------------
# Reset timing
# -----------------------------------------------------------------------------
# The SDC leaves reset paths untimed while the reset net is unbuffered. Each
# step from resize on reads the floorplan's SDC again, so each takes the
# exception back. The clock tree step writes the SDC that routing reads.
export PRE_RESIZE_TCL                   = $(SYN_HOME)time_reset.tcl
export PRE_DETAIL_PLACE_TCL             = $(SYN_HOME)time_reset.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SYN_HOME)time_reset.tcl
export PRE_CTS_TCL                      = $(SYN_HOME)time_reset.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_HOME)corner_report.tcl
