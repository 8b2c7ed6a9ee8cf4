# ============================================================================
# merge.tcl : kept modules and merged instance copies
# ============================================================================
# read_slang elaborates every instance as a module of its own, so the 32
# elements of a plane would be mapped 32 times. Copies whose content is equal
# (syn/module_classes.py) are pointed at one of them here, and that copy is
# kept as a module, so that each distinct module is mapped once. Copies that
# differ, such as those of a unit with a port index parameter, are kept
# apart. ATQ_KEEP_MODULES lists the modules that are kept.
set script_dir [file dirname [file normalize [info script]]]
set design_file $::env(OBJECTS_DIR)/atq_merge.rtlil
set class_file  $::env(OBJECTS_DIR)/atq_merge_classes.txt

# ----------------------------------------------------------------------------
# Content classes
# ----------------------------------------------------------------------------
write_rtlil $design_file
exec $::env(PYTHON_EXE) $script_dir/module_classes.py $design_file > $class_file
file delete $design_file

set class_of [dict create]
set module_names {}
set file [open $class_file r]
while {[gets $file line] >= 0} {
  # Split by hand, because a list read would take the backslash of the
  # RTLIL name as an escape
  set name [string range $line 1 [expr {[string first " " $line] - 1}]]
  set digest [string range $line [expr {[string last " " $line] + 1}] end]
  if {[regexp {^atq_} $name]} {
    dict set class_of $name $digest
    lappend module_names $name
  }
}
close $file

# ----------------------------------------------------------------------------
# Merge and keep
# ----------------------------------------------------------------------------
foreach base $::env(ATQ_KEEP_MODULES) {
  set copies [lsort [lsearch -all -inline -regexp $module_names "^${base}(\\$|$)"]]
  if {[llength $copies] == 0} {
    continue
  }

  set groups [dict create]
  foreach copy $copies {
    dict lappend groups [dict get $class_of $copy] $copy
  }

  dict for {digest members} $groups {
    set kept [lindex $members 0]
    foreach member [lrange $members 1 end] {
      chtype -map "\\$member" "\\$kept"
    }
    setattr -mod -set keep_hierarchy 1 $kept
    puts "merge: $base, [llength $members] instances on $kept"
  }
}

# Copies left without instances are dropped here
hierarchy -top $::env(DESIGN_NAME)
