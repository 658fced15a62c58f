export FLOW_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export PROJECT_ROOT := $(abspath $(FLOW_CONFIG_DIR)/..)

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = rwz_bank
export DESIGN_NICKNAME = rwz_bank$(BANK_INDEX)
export SYNTH_NETLIST_FILES = $(BANK_NETLIST)
export SDC_FILE = $(PROJECT_ROOT)/syn/rwz_bank.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Register file macros for the two-port arrays, one-port RAM macros for the LLC data sub-arrays
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeregfile_128x64.lef fakeram7_256x256.lef \
  fakeram7_256x32.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,fakeregfile_128x64.lib fakeram7_256x256.lib \
  fakeram7_256x32.lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# The LLC data macros are about half of the bank's area. At 50% the cells keep about a third of the
# space the macros and their halos leave, close to the density of the banks without the slice.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# HOOKS
# The reset leaves synthesis as one unbuffered net to every flop of the bank. The floorplan repair and
# the timing-driven placement would see its recovery and removal checks as one failing path of huge
# delay, so they time data pins only. The reset is timed again from clock tree synthesis on, after the
# placer's repair has buffered it.
export PRE_FLOORPLAN_TCL = $(FLOW_CONFIG_DIR)/reset_untimed.tcl
# The LLC data macros are placed in columns with their pin edges toward the cells, each with a blockage
# in front of its pins (flow/macro_columns.tcl), and the macro placer places the other macros around
# them. Left to the macro placer, every data macro had its pin edge within 2.3 to 15.4 um of another
# macro.
export MACRO_PLACEMENT_TCL = $(FLOW_CONFIG_DIR)/macro_columns.tcl
# The register file and RAM macros have their M4 pins on one side edge, and their M4 rails end 48 nm
# inside it. Where an M5 or M3 track falls just inside that edge, the router finds no clean access to the
# pins and leaves hundreds of violations there. After macro placement each macro is moved along x by less than
# 0.1 um, so that an M5 track lies 16 nm outside the pin edge and no M3 track lies 2 to 16 nm inside it.
export POST_MACRO_PLACE_TCL = $(FLOW_CONFIG_DIR)/macro_align.tcl
export PRE_CTS_TCL = $(FLOW_CONFIG_DIR)/reset_timed.tcl
# Hold repair aims 10 ps above zero, because detailed routing moves hold at BC by a few ps after the last
# repair. With no margin one bank ended at -2.9 ps.
export HOLD_SLACK_MARGIN = 10
# The router stops once its count of violations no longer falls. A mending pass, where the router has
# one (ROUTE_MEND_TCL), takes what is left, and the DRC report is then written from a full check.
export POST_DETAIL_ROUTE_TCL = $(FLOW_CONFIG_DIR)/route_check.tcl
export POST_FINAL_REPORT_TCL = $(FLOW_CONFIG_DIR)/signoff_report.tcl
