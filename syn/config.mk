# Murter-COT layout settings for OpenROAD-flow-scripts
#
# The flow starts from the synthesized netlist of the full build and times the
# slow (WC) and fast (BC) corners against syn/mrt_top.sdc.

export DESIGN_NAME = mrt_top
export DESIGN_NICKNAME = mrt_top
export PLATFORM = asap7

MRT_SYN_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))
export SDC_FILE = $(MRT_SYN_DIR)/mrt_top.sdc
export VERILOG_FILES = $(MRT_SYN_DIR)/../rtl/top/mrt_top.sv

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Hooks
export PRE_FLOORPLAN_TCL = $(MRT_SYN_DIR)/pnr_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(MRT_SYN_DIR)/pnr_pins.tcl

# Repair
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# Sign-off figures of each corner, read by syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(MRT_SYN_DIR)/pnr_signoff.tcl
