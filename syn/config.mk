export PLATFORM = asap7
export DESIGN_NAME = vhn_top
export DESIGN_NICKNAME = vhn

# the netlist comes from the project's own synthesis run
export VERILOG_FILES =
export SDC_FILE = $(DESIGN_DIR)/constraints.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
export MACRO_NAMES = fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# hooks
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/signoff.tcl

# the units keep their boundaries, so the routed netlist can be checked unit by unit
export OPENROAD_HIERARCHICAL = 1
