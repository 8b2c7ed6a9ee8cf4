# ============================================================================
# macro_hold.tcl : hold margin and hold report at SRAM macro pins
# ============================================================================

# ----------------------------------------------------------------------------
# Macro pins
# ----------------------------------------------------------------------------
proc atq_macro_pins {kind} {
  set pins {}
  foreach pin [all_registers -edge_triggered -$kind] {
    if {[string match RM_* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend pins $pin
    }
  }
  return $pins
}

# ----------------------------------------------------------------------------
# Repair margin
# ----------------------------------------------------------------------------
# A pin uncertainty replaces the clock uncertainty at that pin, so the value
# is the whole hold uncertainty of the macro checks.
proc atq_macro_hold_margin {uncertainty} {
  set clock_pins [atq_macro_pins clock_pins]
  if {[llength $clock_pins] == 0} {
    return
  }
  if {$uncertainty eq "off"} {
    unset_clock_uncertainty -hold $clock_pins
  } else {
    set_clock_uncertainty -hold $uncertainty $clock_pins
  }
  puts "macro hold uncertainty $uncertainty at [llength $clock_pins] clock pins"
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# One line per corner with the worst hold slack at a macro input, and the
# full path with its clock latency and slews in a second file.
proc atq_macro_hold_report {stage summary paths} {
  set data_pins [atq_macro_pins data_pins]
  set file [open $summary a]
  if {[llength $data_pins] == 0} {
    puts $file "macro $stage none"
    close $file
    return
  }

  foreach corner $::env(CORNERS) {
    set path [find_timing_paths -path_delay min -to $data_pins -scenes $corner -group_path_count 1]
    if {[llength $path] == 0} {
      puts $file "macro $stage $corner hold unconstrained"
      continue
    }
    set endpoint [get_full_name [get_property $path endpoint]]
    puts $file [format "macro %s %s hold %.3f %s" $stage $corner [get_property $path slack] $endpoint]
  }
  close $file

  foreach corner $::env(CORNERS) {
    set file [open $paths a]
    puts $file "\n==== $stage $corner macro hold"
    close $file
    report_checks -path_delay min -to $data_pins -scenes $corner -format full_clock_expanded \
      -fields {slew cap fanout} -digits 3 >> $paths
  }
}
