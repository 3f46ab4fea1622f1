# Layout of one unit of lnt_top under OpenROAD-flow-scripts, on ASAP7. The
# unit, its netlist and its SDC come from syn/pnr/pnr.mk as PNR_UNIT,
# PNR_NETLIST and PNR_SDC.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Synthesis runs ahead of the flow, so the flow takes its netlist as it is
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# RAM macros
PNR_MACROS = fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, with the slow one for the steps that take one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT = 100

# Hold is repaired to 10 ps above zero, because a repair to zero left
# lnt_loop 0.5 ps short at the fast corner after extraction
export HOLD_SLACK_MARGIN = 10

# Setup is repaired to 20 ps above zero, because the hold buffers of that
# margin on the input ports left lnt_meas 4.8 ps short of setup at the slow
# corner on a port path into a 32-bit subtraction
export SETUP_SLACK_MARGIN = 20

# Hooks
export POST_MACRO_PLACE_TCL = $(PNR_DIR)/macro_grid.tcl
export PRE_CTS_TCL = $(PNR_DIR)/reset_delays.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/unit_report.tcl
