# Layout of the bridge at the layout size on asap7

GLC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = glc_top
export DESIGN_NICKNAME = glc
export PLATFORM = asap7

# Sources
# The file lists nest with -f, so they are opened here the same way the lint
# and synthesis steps open them.
# The flow exports every variable, which expands this one without a list, so
# an empty argument must read nothing.
glc_list = $(if $(1),$(foreach word,$(shell sed -e 's|//.*||' $(GLC_ROOT)/$(1)),\
  $(if $(filter -f,$(word)),,\
  $(if $(filter %.f,$(word)),$(call glc_list,$(word)),\
  $(if $(filter %.v %.sv,$(word)),$(GLC_ROOT)/$(word))))))

export VERILOG_FILES := $(call glc_list,rtl/glc.f)
export VERILOG_INCLUDE_DIRS = $(GLC_ROOT)/rtl
export VERILOG_DEFINES = -DGLC_USE_MACROS -DGLC_PNR_SIZE
export SDC_FILE = $(GLC_ROOT)/syn/constraints.sdc

# Macros
# At the layout size the directory banks tile onto fakeram7_64x256 and the
# router and replay buffers onto fakeregfile_64x64. The line buffers fit in
# flops there.
GLC_MACROS = fakeram7_64x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(GLC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GLC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 4
export PLACE_DENSITY = 0.55

# Hooks
export PRE_CTS_TCL = $(GLC_ROOT)/syn/reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GLC_ROOT)/syn/global_route.tcl
export POST_FINAL_REPORT_TCL = $(GLC_ROOT)/syn/signoff_report.tcl
