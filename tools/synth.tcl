# gatesyn script: one top at the slow corner, netlist and timing reports
#
# gatesyn tools/synth.tcl TOP OUT_DIR SDC [-DNAME | -IDIR | -BMODULE | -KMODULE | LIST.f] ...
#
# -BMODULE keeps MODULE as a black box, for the equivalence check of the
# top's wiring with its units as boxes. -KMODULE keeps MODULE as a module of
# its own with the ports of its text, so that the netlist can be checked
# against the RTL module by module.

lassign $argv top out_dir sdc_file
set defines {}
set lists {}
set include_dirs {}
set boxes {}
set kept {}
foreach word [lrange $argv 3 end] {
  if {[string match -D* $word]} {
    lappend defines [string range $word 2 end]
  } elseif {[string match -B* $word]} {
    lappend boxes [string range $word 2 end]
  } elseif {[string match -K* $word]} {
    lappend kept [string range $word 2 end]
  } elseif {[string match -I* $word]} {
    lappend include_dirs [string range $word 2 end]
  } else {
    lappend lists $word
  }
}

# File lists
set sources {}
proc read_list {path} {
  global sources include_dirs
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    lappend words {*}[string trim $line]
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_list [lindex $words $index]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} { lappend include_dirs $dir }
      }
    } else {
      lappend sources $word
    }
  }
}
foreach list $lists { read_list $list }

# Libraries
# The cells come first because the first library sets the units (ps). The
# macros have one typical library only, which also serves the slow corner.
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [lsort [concat \
  [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]]

# The clock gate wrapper instantiates ICGx1 by name, so the pattern below only
# keeps synthesis from adding gates of its own.
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
read_liberty $macro_libs
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef -library [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef]

# Design
set read_args [list -top $top]
foreach dir $include_dirs { lappend read_args -include $dir }
foreach define $defines { lappend read_args -define $define }
foreach box $boxes { lappend read_args -blackbox $box }
read_rtl {*}$read_args {*}$sources
if {[llength $kept]} {
  set_keep_hierarchy -ports {*}$kept
}
set_reset_inputs rst_n
link_design $top
read_sdc $sdc_file

# Build
set_thread_count 2
synthesize -stages $out_dir/stages

# Reports
set prefix $out_dir/$top
write_netlist $prefix.v
report_results > $prefix.results
report_cell_usage > $prefix.cells
report_checks -digits 1 > $prefix.worst
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -digits 1 > $prefix.internal
report_checks -path_count 20 -format end -digits 1 > $prefix.ends
report_estimate -path_count 1 > $prefix.estimate

# Paths from an input port to an output port with no register on the way,
# one line for each pair of port buses with the worst slack of its bits.
# The reset has no input delay, so its paths are not timed and not listed.
set buses [dict create]
foreach port [all_inputs -no_clocks] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
  dict lappend buses $bus $port
}
set pairs [dict create]
set scratch $out_dir/ports.scratch
dict for {bus bits} $buses {
  report_checks -from $bits -to [all_outputs] -path_count 1000000 -format end -digits 1 > $scratch
  set handle [open $scratch]
  foreach line [split [read $handle] \n] {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
      if {[string match Endpoint* $line]} {
        error "port report line not understood: $line"
      }
      continue
    }
    regsub {\[[0-9]+\]$} $end {} end_bus
    set key [list $bus $end_bus]
    if {![dict exists $pairs $key] || $slack < [lindex [dict get $pairs $key] 0]} {
      dict set pairs $key [list $slack $start $end]
    }
  }
  close $handle
}
file delete $scratch
set handle [open $prefix.ports w]
puts $handle "paths from input to output ports: [dict size $pairs]"
foreach key [lsort [dict keys $pairs]] {
  lassign [dict get $pairs $key] slack start end
  puts $handle [format "%-32s %-32s %8s  %s -> %s" {*}$key $slack $start $end]
}
close $handle
