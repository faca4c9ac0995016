# OpenROAD flow configuration of one unit of syn/units.tsv. The pnr target of
# the top Makefile sets PNR_REPO, PNR_UNIT, PNR_TOP, PNR_PARAMS,
# PNR_UTILIZATION and PNR_SETUP_MARGIN.

export PLATFORM = asap7

export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources in the order of rtl/cmb_top.f
export VERILOG_FILES = $(addprefix $(PNR_REPO)/rtl/,$(filter %.v,$(shell cat $(PNR_REPO)/rtl/cmb_top.f)))
export VERILOG_INCLUDE_DIRS = $(PNR_REPO)/rtl/include

# "GROUP=0 COLLAR=4" becomes the Tcl dict "GROUP 0 COLLAR 4"
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))

export SDC_FILE = $(PNR_REPO)/syn/pnr/cmb_pnr.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Corners, with the slow one driving the optimization
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.2
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Setup is repaired at CTS and global routing to the margin of the unit's
# row in syn/pnr/units.tsv (ps over zero slack)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_MARGIN)

# Hold is repaired on placement and global route parasitics. The margin keeps
# it from going negative on the routed parasitics at the fast corner.
export HOLD_SLACK_MARGIN = 10

# Reset ports get their delays once placement has buffered the reset nets.
# Both hooks raise the hold repair's buffer limit.
export PRE_CTS_TCL = $(PNR_REPO)/syn/pnr/reset_delays.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_REPO)/syn/pnr/repair_limits.tcl

# Figures of the routed unit
export POST_FINAL_REPORT_TCL = $(PNR_REPO)/syn/pnr/signoff.tcl
