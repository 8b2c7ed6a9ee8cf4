# ============================================================================
# hold_margin_set.tcl : macro hold margin for clock tree and route repair
# ============================================================================
source [file join [file dirname [info script]] macro_hold.tcl]
atq_macro_hold_margin $::env(ATQ_MACRO_HOLD_UNCERTAINTY)
