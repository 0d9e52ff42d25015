# Layout of one tdr unit on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = tdr_$(TDR_UNIT)
export DESIGN_NICKNAME = tdr_$(TDR_UNIT)

export VERILOG_FILES = $(sort $(wildcard $(TDR_ROOT)/rtl/*.sv))
export VERILOG_INCLUDE_DIRS = $(TDR_ROOT)/rtl
export SDC_FILE = $(TDR_ROOT)/syn/constraint.sdc

# Both corners: setup is closed at WC, hold at BC
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros of the RAM wrapper
include $(TDR_ROOT)/syn/asap7.mk
export ADDITIONAL_LEFS += $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS += $(ASAP7_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement, with the unit's own settings after them
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# The unit ports take the clock tree budget, and resets are timed once
# placement has buffered them. The clock tree step writes the constraints that
# the later steps read, so they keep both.
export PRE_CTS_TCL = $(TDR_ROOT)/syn/clock_tree.tcl

# Nets left without wires, the slack of each corner and the port delays are
# written for the summary
export POST_DETAIL_ROUTE_TCL = $(TDR_ROOT)/syn/check_routed.tcl
export POST_FINAL_REPORT_TCL = $(TDR_ROOT)/syn/signoff_report.tcl

-include $(TDR_ROOT)/syn/units/$(TDR_UNIT).mk
