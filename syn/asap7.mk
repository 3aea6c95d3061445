# ASAP7 libraries for synthesis, at the slow corner (SS, 0.63 V, 100 C) with regular-Vt cells.
# The register-file macros come last because their Liberty files count time in ns and the
# cell libraries in ps, and the first library read sets the units.
# The flow's folder, which holds the ASAP7 platform, comes from the environment.
ifndef FLOW_HOME
FLOW_HOME = $(error FLOW_HOME is not set: it names the OpenROAD-flow-scripts folder with the ASAP7 platform)
endif
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

SYN_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYN_MACRO_NAMES = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_MACRO_LIBS = $(foreach macro,$(SYN_MACRO_NAMES),$(ASAP7_LIB_DIR)/$(macro).lib)
SYN_MACRO_MODELS = $(foreach macro,$(SYN_MACRO_NAMES),syn/models/$(macro).sv)

# The platform's own list: the smallest drive strengths congest the router, and scan and
# clock-gate cells are not used. XOR2 and XNOR2 are left out too, because the fast library's
# A-to-Y and B-to-Y groups of those cells do not match the slow library's, so the timer skips
# them at BC and a hold failure through them would go unseen.
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* XOR2x*_ASAP7* XNOR2x*_ASAP7*

SYN_SDC = syn/nk_ntb_top.sdc

# cells of a routed netlist without logic: taps, fill and decap
ASAP7_PHYSICAL_CELLS = TAPCELL_ASAP7_75t_R FILLER_ASAP7_75t_R FILLERxp5_ASAP7_75t_R \
  $(foreach size,1 2 4 6 10,DECAPx$(size)_ASAP7_75t_R)

# cell models for gate-level simulation, without timing
ASAP7_SIM_MODELS = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
