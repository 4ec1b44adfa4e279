# laypnr hook before the floorplan of a unit that keeps its submodules

# Steps give a kept module no new ports, and every copy of a module gets the
# same cells, so the routed netlist holds each module once and can be checked
# against the RTL module by module. The setting is stored in the design and
# holds for every later step.
set_opt_config -share_modules 1

# Some outputs of the kept modules are read only by the bound checkers of
# simulation, so the unit leaves them open. The floorplan's
# eliminate_dead_logic and the rebuilding of logic in repair_timing take
# their drivers out, because nothing in the flat design reads them, and the
# module in the routed netlist then fails its check against the RTL.
# Their drivers and nets are kept as they are (dont_touch).
proc glc_keep_open_outputs {} {
  set block [ord::get_db_block]
  set kept 0
  foreach modinst [[$block getTopModule] getChildren] {
    foreach moditerm [$modinst getModITerms] {
      set modbterm [$moditerm getChildModBTerm]
      if { [$modbterm getIoType] != "OUTPUT" } {
        continue
      }

      # Open in the parent
      set outside [$moditerm getModNet]
      if { $outside != "NULL" } {
        set readers [expr { [llength [$outside getITerms]] + [llength [$outside getBTerms]] \
          + [llength [$outside getModITerms]] - 1 }]
        if { $readers > 0 } {
          continue
        }
      }

      # Driver inside the module
      set inside [$modbterm getModNet]
      if { $inside == "NULL" } {
        continue
      }
      foreach iterm [$inside getITerms] {
        if { [$iterm getIoType] == "OUTPUT" } {
          [$iterm getInst] setDoNotTouch 1
          set net [$iterm getNet]
          if { $net != "NULL" } {
            $net setDoNotTouch 1
          }
          incr kept
        }
      }
    }
  }
  puts "glc_keep_open_outputs: $kept drivers of open module outputs kept"
}
glc_keep_open_outputs
