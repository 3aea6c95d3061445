# Layout settings for OpenROAD-flow-scripts on ASAP7. make pnr passes the design name, the
# synthesized netlist and the work folder.
export PLATFORM = asap7
export DESIGN_NAME ?= nk_ntb_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE ?= $(dir $(DESIGN_CONFIG))nk_ntb_top.sdc

# slow and fast corners, with the register-file macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# register-file macros, which have no GDS of their own in the platform
REGFILES = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
