# Layout settings for OpenROAD-flow-scripts on ASAP7. make pnr passes the design name, the
# synthesized netlist and the work folder.
export PLATFORM = asap7
export DESIGN_NAME ?= nk_ntb_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
LAYOUT_DIR := $(dir $(DESIGN_CONFIG))
export SDC_FILE ?= $(LAYOUT_DIR)nk_ntb_top.sdc

# slow and fast corners, with the register-file macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros, which have no GDS of their own in the platform. The 128x64 one is
# read from make pnr's copy (MACRO_LEF_DIR), whose supply straps keep clear of the pins.
REGFILES = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MACRO_LEF_DIR ?= $(PLATFORM_DIR)/lef
export ADDITIONAL_LEFS = $(MACRO_LEF_DIR)/fakeregfile_128x64.lef \
  $(foreach macro,$(filter-out fakeregfile_128x64,$(REGFILES)),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The platform's list of cells not to use, with XOR2 and XNOR2 added, because at BC their
# timing groups do not match the WC library's and would go untimed. The platform sets the
# list with '=' after this file is read, so the override keeps ours.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* XOR2x*_ASAP7* XNOR2x*_ASAP7*

# Macros keep a 5 um channel on each side for their pin column, and are then moved onto the
# M4 and M5 tracks.
export MACRO_PLACE_HALO ?= 5 2
export MACRO_ROWS_HALO_X ?= 3
export MACRO_ROWS_HALO_Y ?= 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)macro_grid.tcl

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# The reset is timed from clock tree synthesis on, once placement has buffered it.
export PRE_CTS_TCL = $(LAYOUT_DIR)time_reset.tcl

# Hold is repaired to 20 ps beyond zero, so that the fast corner keeps some margin after
# routing. With 10 ps, a path into a register-file write port ended 1 ps short at BC.
export HOLD_SLACK_MARGIN ?= 20

# Hold and setup are repaired once more after detailed routing, timed on extracted
# parasitics, to the same hold margin. The route stage drops HOLD_SLACK_MARGIN from its
# environment, so its hook takes the margin under a name of its own.
export ROUTED_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)

# per-corner timing and unrouted nets for the layout check
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)final_checks.tcl
