# Murter-DPC layout settings for OpenROAD-flow-scripts
#
# The whole four-domain block is laid out from its synthesized netlist and timed
# at the slow (WC) and fast (BC) corners against syn/mrt_dpc_top.sdc.

export DESIGN_NAME = mrt_dpc_top
export DESIGN_NICKNAME = mrt_dpc_top
export PLATFORM = asap7

MRT_SYN_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))
export SDC_FILE = $(MRT_SYN_DIR)/mrt_dpc_top.sdc
export VERILOG_FILES = $(MRT_SYN_DIR)/../rtl/dpc/top/mrt_dpc_top.sv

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

# Repair
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# Sign-off figures of each corner, read by syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(MRT_SYN_DIR)/dpc_signoff.tcl
