## Layout

`make pnr` runs the OpenROAD flow for IHP SG13G2 from `syn/config.mk` and
`syn/atq.sdc` through placement, clock tree, routing, fill and the final
report, in its own folder under `build/pnr`. `syn/signoff.tcl` then reads the
routed design with its extracted parasitics and reports the worst setup and
hold slack at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners, and
`syn/pnr_report.sh` prints one row per run. A run passes when every net is
routed, the detailed router reports no DRC violation and no slack is negative
at either corner. A run that stops before its final report fails and is listed
with the last stage that it reached.

The port budgets of `syn/atq.sdc` are listed in the following table. Each
side of a unit boundary gets a fifth of the 12.5 ns period.

| Constraint | Inputs | Outputs |
|---|---|---|
| Maximum delay | 2.50 ns | 2.50 ns |
| Minimum delay | 0.30 ns | 0.10 ns |
| Drive or load | `sg13g2_buf_4` | 10 fF |

The 8-port build is not laid out whole, because it is far past 40,000 cells.
`make pnr` lays out the 16-port build unit by unit. The units of about 11,000
cells (`atq_egs`, `atq_flush`) are laid out whole at 16 ports, and every other
unit at 4 ports, the smallest size that elaborates.

RESULTS_LAYOUT

## Gate-level checks

`make gate-test` and `make gate-reset` simulate the synthesized netlists of
the `atq_egs` and `atq_flush` layout runs (16 ports) with the cell models of
the PDK. Icarus 13 rejects the `ifnone` edge paths of the cell models, and
their flops see clock and data only through the delayed nets of `$setuphold`,
so both targets use a copy of the models without specify blocks, with the
pins connected directly. Their results are listed in the following table.

| Target | Netlist | Testbench and simulator | Result |
|---|---|---|---|
| `make gate-test` | `atq_egs`, 16 ports, 11,212 cells | egress smoke test with `atq_rasm` as RTL, Verilator, seed 1 | passed (76 packets delivered, 24 discarded, 35,534 cycles) |
| `make gate-reset` | `atq_egs` and `atq_flush`, 16 ports | `dv/gate/tb_gate_reset.v`, Icarus, every flop unknown at the start, reset for 8 cycles | passed: the 95 control output bits (valids, readies, event pulses and flush states), all unknown at the start, are known in each of the 200 cycles after reset |

No netlist of a whole build was simulated. The top-level testbench needs
Verilator, and the whole 8-port build has not completed synthesis.

## Synthesis

RESULTS_SYNTH

## Area

RESULTS_AREA
