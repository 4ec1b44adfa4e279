# laypnr hook before the floorplan of a unit that keeps its submodules

# Steps give a kept module no new ports, and every copy of a module gets the
# same cells, so the routed netlist holds each module once and can be checked
# against the RTL module by module. The setting is stored in the design and
# holds for every later step.
set_opt_config -share_modules 1
