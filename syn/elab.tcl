# ============================================================================
# elab.tcl : Yosys elaboration and structural checks
# ============================================================================
set ports $::env(ATQ_PORTS)
set top   atq_top
if {[info exists ::env(ATQ_TOP)]} {
  set top $::env(ATQ_TOP)
}

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
# The SECDED position function is unrolled once per call, which exceeds the
# default unroll limit of read_slang.
yosys read_slang -f rtl/atq.f --top $top -G N_PORTS=$ports --unroll-limit=1000000
yosys hierarchy -check -top $top
yosys proc

# ----------------------------------------------------------------------------
# Structural checks
# ----------------------------------------------------------------------------
# Latches are checked before any optimization so that none is hidden. The
# wires they drive are listed first, because the cell names alone do not
# locate them in a flat netlist.
yosys select -list t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u %co w:* %i
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# read_slang elaborates into one flat module, so the loop check also covers
# paths that cross unit boundaries.
yosys opt_clean
yosys check -assert

yosys log ATQ_ELAB_DONE $top N_PORTS=$ports
