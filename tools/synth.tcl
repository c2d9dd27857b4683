# full-design synthesis with the units kept, so that the estimate gives the latest paths of each
# arguments: top, file list, constraints, output folder, unit modules
# environment: SYNTH_LIB_FILES (cells first, macros last), SYNTH_DONT_USE, SYNTH_DEFINES,
# SYNTH_THREADS, and SYNTH_MARGIN, setup time in ps that the build must leave on every path
lassign $argv top file_list sdc out units

proc list_files {path} {
  set files {}
  set words [regexp -all -inline {\S+} [read [open $path]]]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend files {*}[list_files [lindex $words $i]]
    } elseif {[string match "+incdir+*" $word]} {
      read_rtl -include [string range $word 8 end]
    } else {
      lappend files $word
    }
  }
  return $files
}

foreach lib $::env(SYNTH_LIB_FILES) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
foreach define $::env(SYNTH_DEFINES) {
  read_rtl -define $define
}
read_rtl -top $top {*}[list_files $file_list]
set_keep_hierarchy {*}$units
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count $::env(SYNTH_THREADS)
read_sdc $sdc

# instances of modules are objects only before synthesis, and their paths then are those of the
# netlist, so each unit is found here by its module, also where it lies below the top's level
foreach unit $units {
  set places($unit) {}
  foreach instance [get_cells -quiet -hierarchical -filter "ref_name == $unit" *] {
    lappend places($unit) [get_full_name $instance]
  }
  if {[llength $places($unit)] == 0} {
    error "no instance of $unit"
  }
}

# the margin is added to the 100 ps setup uncertainty of the constraints, for this build only
if {$::env(SYNTH_MARGIN) != 0} {
  set_clock_uncertainty -setup [expr {100 + $::env(SYNTH_MARGIN)}] [all_clocks]
}
synthesize
if {$::env(SYNTH_MARGIN) != 0} {
  set_clock_uncertainty -setup 100 [all_clocks]
}

write_netlist $out/$top.v
report_cell_usage > $out/stat.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_results

# worst endpoints of each unit at the clock of the constraints, by the plain timer, which buffers
# no net and repairs nothing, so its slacks fall below those of the estimate
foreach unit $units {
  set cells {}
  foreach place $places($unit) {
    lappend cells {*}[get_cells -quiet $place/*]
  }
  if {[llength $cells] == 0} {
    error "no cells of $unit"
  }
  report_checks -to $cells -group_path_count 3 -format end > $out/paths_$unit.txt
}
