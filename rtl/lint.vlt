// ============================================================================
// lint.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// APB4 protection bits are ignored by the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/atq_csr.v" -match "*'s_apb_pprot'*"

// APB byte address bits 1:0 are ignored, registers are word aligned
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/atq_csr.v" -match "*'s_apb_paddr'[1:0]*"

// Open output pins are named on purpose; an open input is undriven and is
// caught by the elaboration checks
lint_off -rule PINCONNECTEMPTY

// Every unit takes N_PORTS and its own index so that instance lists stay
// uniform across units, whether or not a unit uses them
lint_off -rule UNUSEDPARAM
