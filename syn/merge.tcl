# ============================================================================
# merge.tcl : kept modules and merged instance copies
# ============================================================================
# read_slang elaborates every instance as a module of its own, so the 32
# elements of a plane would be mapped 32 times. Instances whose parameters
# are equal are pointed at one copy here, and that copy is kept as a module,
# so that each distinct module is mapped once.
#
# Each rule names a module and the part of the instance path that sets its
# parameters. Copies with equal parts take the same parameters from the RTL
# (atq_se takes the stage, atq_twin_lookup its stage, the others none that
# differ between instances). ATQ_KEEP_MODULES lists the modules that are
# kept, merged where a rule exists and kept as elaborated otherwise.
set merge_rules {
  atq_se           {g_stage\[[0-9]+\]}
  atq_twin_lookup  {g_lookup_stage\[[0-9]+\]}
  atq_twin_ingress {}
  atq_ing          {}
  atq_rasm         {}
  atq_egs          {}
  atq_rsv_egress   {}
  atq_rsv_pick     {}
  atq_rsv_sched    {}
  atq_rsv_replica  {}
}

# ----------------------------------------------------------------------------
# Module list
# ----------------------------------------------------------------------------
set module_names {}
foreach line [split [tee -q -s result.string ls] "\n"] {
  set name [string trim $line]
  if {[regexp {^atq_} $name]} {
    lappend module_names $name
  }
}

# Cell counts of a module, with the instance suffix of every submodule type
# taken out, so that two copies of one module give the same text
proc module_profile { name } {
  set text [tee -q -s result.string stat $name]
  set profile {}
  foreach line [split $text "\n"] {
    if {[regexp {^===|Printing statistics} $line]} {
      continue
    }
    regsub -all {(\w)\$\S+} $line {\1} line
    if {[string trim $line] ne ""} {
      lappend profile [string trim $line]
    }
  }
  return $profile
}

# ----------------------------------------------------------------------------
# Merge and keep
# ----------------------------------------------------------------------------
foreach base $::env(ATQ_KEEP_MODULES) {
  set copies [lsort [lsearch -all -inline -regexp $module_names "^${base}(\\$|$)"]]
  if {[llength $copies] == 0} {
    continue
  }

  if {![dict exists $merge_rules $base]} {
    foreach copy $copies {
      setattr -mod -set keep_hierarchy 1 $copy
    }
    puts "merge: $base kept as [llength $copies] modules"
    continue
  }

  set key_pattern [dict get $merge_rules $base]
  set groups [dict create]
  foreach copy $copies {
    set key ""
    if {$key_pattern ne ""} {
      if {![regexp $key_pattern $copy key]} {
        error "merge: no key in the instance path of $copy"
      }
    }
    dict lappend groups $key $copy
  }

  dict for {key members} $groups {
    set kept [lindex $members 0]
    set profile [module_profile $kept]
    foreach member [lrange $members 1 end] {
      if {[module_profile $member] ne $profile} {
        error "merge: $member differs from $kept"
      }
      chtype -map "\\$member" "\\$kept"
    }
    setattr -mod -set keep_hierarchy 1 $kept
    puts "merge: $base $key, [llength $members] instances on $kept"
  }
}

# Copies left without instances are dropped here
hierarchy -top $::env(DESIGN_NAME)
