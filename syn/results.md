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

No layout run has passed yet. The two 16-port runs were started on this
release's RTL and had not finished routing when this table was written, so
both count as failed. Their figures after global routing are listed in the
following table. The slack there is the flow's estimate from global-route
parasitics, the worst over both corners, and not the routed sign-off figure.

| Run | Cells | Area (um2) | Utilization | Setup slack after global routing (ns) | Hold slack after global routing (ns) | Stage reached | Result |
|---|---|---|---|---|---|---|---|
| atq_egs, 16 ports | 15,393 | 238,285 | 50.7 % | 0.60 | 0.21 | detailed routing, first pass at 10 % with no violation | failed, not finished |
| atq_flush, 16 ports | 11,659 | 142,234 | 41.3 % | 5.04 | 0.20 | detailed routing, pin access | failed, not finished |

The atq_egs run was placed in 13 minutes and spent 40 minutes in global
routing and 50 minutes in the pin access of detailed routing, on 2 cores
of a machine with a load average of about 40 on 8 cores. The 4-port runs of
the larger units were not started, because none of them would have
finished, so the SRAM macro grid of `syn/pdn.tcl` has not been exercised.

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

The rows below were measured by `make synth` on this release's RTL. They
match the earlier rows of the same units exactly.

| Run | Cells | Flops | Macros | Area (um2) | Estimated worst slack (ns) | Worst path |
|---|---|---|---|---|---|---|
| atq_egs, 16 ports | 11,212 | 1,462 | 0 | 189,050 | 2.02 | shaper configuration input to the shaper token register |
| atq_flush, 16 ports | 11,727 | 624 | 0 | 138,462 | 5.92 | twin credit input to the twin pop register |
| atq_pmon, 16 ports | 129,629 | 2,775 | 0 | 1,381,972 | 1.92 | slot phase input to the CRC check flag of link 16 |

The atq_rasm, atq_csr and atq_rsq runs were not made again, so their rows
are those of the earlier runs.

The whole 8-port build is now synthesized hierarchically (`SYNTH_HIERARCHICAL`,
every module kept), because the flat run outgrew the memory of the shared
machine. The hierarchical run did not complete. Yosys read and elaborated
the design in 5 minutes with a peak of 1.09 GB, and it was stopped for time
after 35 minutes in the coarse passes, at 0.64 GB. The machine had a load
average of about 40 on 8 cores at the time. There is still no figure for
the whole 8-port build.

## Area

The cell counts, flops, SRAM macros and cell area of every unit at 16 ports
are listed in the following table, with the number of instances of each
unit in each build. The figures were measured by `make synth`. The atq_egs,
atq_flush and atq_pmon rows were measured again on this release's RTL and
match the earlier runs exactly. The other rows are those of the synthesis table in
this README.

| Unit | Instances, 16-port build | Instances, 8-port build | Cells | Flops | Macros | Area (um2) |
|---|---|---|---|---|---|---|
| atq_ing | 16 | 8 | 145,401 | 11,208 | 12 | 4,949,909 |
| atq_rsv | 1 | 1 | not measured | | | |
| atq_dc | 16 | 8 | 72,011 | 6,817 | 0 | 1,011,870 |
| atq_plane | 2 | 2 | 1,562,630 | 175,568 | 0 | 23,045,864 |
| atq_pmon | 1 | 1 | 129,629 | 2,775 | 0 | 1,381,972 |
| atq_twin | 1 | 1 | not measured | | | |
| atq_flush | 1 | 1 | 11,727 | 624 | 0 | 138,462 |
| atq_rsq | 16 | 8 | 141,933 | 10,233 | 18 | 5,920,443 |
| atq_rasm | 16 | 8 | 94,511 | 9,287 | 2 | 1,751,407 |
| atq_egs | 16 | 8 | 11,212 | 1,462 | 0 | 189,050 |
| atq_csr | 1 | 1 | 194,245 | 16,925 | 2 | 2,878,255 |
| 16-port build without atq_rsv and atq_twin | | | 10,901,949 | 995,572 | 514 | 271,653,281 |

The 16-port atq_rsv and atq_twin runs have no figures, so the 16-port total
leaves them out. The units shrink with the port count, so the 8-port total
cannot be formed from these rows, and the hierarchical synthesis of the
whole 8-port build did not complete (see Synthesis).
