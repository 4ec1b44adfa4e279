# Layout of one unit of the bridge at the layout size on asap7

GLC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# GLC_UNIT names the unit (ht for glc_ht), and every setting below that
# differs between units is chosen by that name
ifeq ($(GLC_UNIT),)
$(error GLC_UNIT must name the unit to lay out, such as GLC_UNIT=ht)
endif

export DESIGN_NAME = glc_$(GLC_UNIT)
export DESIGN_NICKNAME = glc_$(GLC_UNIT)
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

export VERILOG_FILES := $(call glc_list,rtl/common/common.f) $(call glc_list,rtl/$(GLC_UNIT)/$(GLC_UNIT).f)
export VERILOG_INCLUDE_DIRS = $(GLC_ROOT)/rtl
export VERILOG_DEFINES = -DGLC_USE_MACROS -DGLC_PNR_SIZE
export SDC_FILE = $(GLC_ROOT)/syn/constraints.sdc

# Floorplan and placement per unit
# A unit that has few cells behind many ports gets a fixed die, large enough
# for its pins on M4 and M5. The rest are sized by utilization.
glc_utilization = 40
glc_density = 0.55

# The router's 30 register files bring 208 pins each on one edge, and at 40%
# the nets around those of input 0 asked for more tracks than global routing
# had. The router gets a larger core, a looser placement and a wider halo
# on the pin side.
glc_utilization_rtr = 25
glc_density_rtr = 0.45
glc_halo = 2 2
glc_halo_rtr = 6 3

glc_die_sp = 0 0 140 140
glc_core_sp = 4 4 136 136
glc_die_link = 0 0 110 110
glc_core_link = 4 4 106 106

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 4
ifneq ($(glc_die_$(GLC_UNIT)),)
export DIE_AREA = $(glc_die_$(GLC_UNIT))
export CORE_AREA = $(glc_core_$(GLC_UNIT))
else
export CORE_UTILIZATION = $(or $(glc_utilization_$(GLC_UNIT)),$(glc_utilization))
endif
export PLACE_DENSITY = $(or $(glc_density_$(GLC_UNIT)),$(glc_density))

# Hierarchy
# The trackers keep their submodules from synthesis to the routed netlist,
# so that the netlist can be checked against the RTL module by module.
glc_hierarchical_ht = 1
glc_hierarchical_rt = 1
export OPENROAD_HIERARCHICAL = $(or $(glc_hierarchical_$(GLC_UNIT)),0)

# Global placement of the trackers
# With some 225,000 instances, each timing-driven round of global placement
# sizes and buffers the whole netlist again, and one run was still placing
# after 24 minutes. The trackers are placed for wire length and routability
# alone, and their timing is repaired after placement and clock tree
# synthesis as in every other unit.
glc_timing_driven_ht = 0
glc_timing_driven_rt = 0
export GPL_TIMING_DRIVEN = $(or $(glc_timing_driven_$(GLC_UNIT)),1)

# Macros
# At the layout size the directory banks and the push buffer tile onto
# fakeram7_64x256, and the router input and replay buffers onto
# fakeregfile_64x64. The line buffers and every other array fit in flops.
glc_macros_dir = fakeram7_64x256
glc_macros_rt = fakeram7_64x256
glc_macros_rtr = fakeregfile_64x64
glc_macros_link = fakeregfile_64x64
GLC_MACROS = $(glc_macros_$(GLC_UNIT))
export ADDITIONAL_LEFS = $(foreach macro,$(GLC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GLC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = $(or $(glc_halo_$(GLC_UNIT)),$(glc_halo))
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair
# Repair aims 20 ps past zero hold slack, because the estimates that it works
# on differ from the extracted wires of sign-off by a few picoseconds. With
# this margin, 69 of the router's outputs missed hold at BC by up to 14 ps
# after detailed routing, some 40 ps below the estimate after global routing,
# so the router's repair aimed 50 ps past zero. In a later layout with 50 ps,
# two of its outputs driven straight from a register (rtr_link_flit[507] and
# rtr_idle) missed hold at BC by 9.9 ps and 1.6 ps. The estimate after global
# routing had every end at +50 ps, so these outputs lost up to 60 ps to
# sign-off, and the router now gets 80 ps. The requester tracker missed hold
# at BC by 39 ps with 20 ps and gets 80 ps. The home tracker missed by 129 ps,
# and with 160 ps its hold buffers congested global routing, because that
# margin had the repair pad 53,596 ends, most of them between registers. The
# socket port missed by 5 ps on one output with 20 ps, 25 ps below its
# estimate after global routing, and gets 50 ps, the router's margin at the
# time. The message layer missed by 0.3 ps with 20 ps on one output driven
# straight from a register (msg_rt_dat_addr[1]), at least 28 ps below its
# estimate after global routing, which had every end at +28.2 ps or more, and
# gets 50 ps as the socket port does.
glc_hold_margin = 20
glc_hold_margin_rtr = 80
glc_hold_margin_sp = 50
glc_hold_margin_msg = 50
glc_hold_margin_rt = 80
export HOLD_SLACK_MARGIN = $(or $(glc_hold_margin_$(GLC_UNIT)),$(glc_hold_margin))

# Every end that the home tracker missed at BC was an output. From the
# estimate after the clock tree to sign-off its outputs lost up to 71 ps of
# hold, some 30 ps because the extracted tree reaches their registers sooner
# and the rest because sizing before detailed routing shrank their hold
# buffers, while its paths between registers kept their slack. Its outputs
# alone are aimed 80 ps further (output_hold.tcl).
glc_output_hold_margin = 0
glc_output_hold_margin_ht = 80
export GLC_OUTPUT_HOLD_MARGIN = $(or $(glc_output_hold_margin_$(GLC_UNIT)),$(glc_output_hold_margin))

# The home tracker's outputs that share their net with its own logic get a
# buffer of their own before hold repair (clock_tree.tcl). The other units
# met hold without it and were laid out without it.
glc_output_buffers = 0
glc_output_buffers_ht = 1
export GLC_OUTPUT_BUFFERS = $(or $(glc_output_buffers_$(GLC_UNIT)),$(glc_output_buffers))

# Hooks
export PRE_CTS_TCL = $(GLC_ROOT)/syn/reset_timing.tcl
export POST_CTS_TCL = $(GLC_ROOT)/syn/clock_tree.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GLC_ROOT)/syn/route_hold_on.tcl
export POST_GLOBAL_ROUTE_TCL = $(GLC_ROOT)/syn/route_hold_off.tcl
export POST_FINAL_REPORT_TCL = $(GLC_ROOT)/syn/signoff_report.tcl
