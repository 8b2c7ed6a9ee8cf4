# Antequera-SF

Antequera-SF is a dual-plane cell switch for the regenerative on-board
processor of a broadband satellite. It switches packets between 16 ports (or 8
in the smaller build) of 128-bit AXI4-Stream at 10.24 Gb/s in each direction,
on one 80 MHz clock. Packets are cut into 80-byte cells, reserved through a
cyclic-reservation-interval scheduler against egress credits, carried over
two baseline planes of buffered 2x2 switch elements, resequenced and
reassembled at the egress, and scheduled out. APB4 registers, 64-bit counters
and an interrupt control it.

```
 s_axis[0..N-1]                                                m_axis[0..N-1]
      |                                                              ^
  atq_ing --grants-- atq_rsv <--credits-- atq_egs <-- atq_rasm <-- atq_rsq
      |                 | send schedule                               ^  ^
  atq_dc <--------------+                                 plane 0 ----+  |
      +------------------> atq_plane 0 (log2 N stages of atq_se) -----+  |
      +------------------> atq_plane 1 --------------------------------- +
                           atq_pmon checks every outlet cell
  APB4 <-> atq_csr (registers, counters, interrupt)
```

## Features

| Feature | Status |
|---|---|
| Segmentation, 1,024-cell SECDED ingress buffer, 64 linked-list VOQs, admission with every drop reason counted | built |
| Cyclic-reservation-interval scheduler with class WRR, search depth, split credits, held quota increases and weighted allowances | built |
| Pair grants and replica picks for protected cells, two credits per pair, outstanding pair-send limit | built |
| Cell header, CRC-32, SECDED sideband, plane choice by inlet queue length, error injector | built |
| Original and replica on the two planes, twin records (16 per ingress), second-copy cancel rule after a quarantine | built |
| Two baseline planes of 2x2 elements with per-output offers, RCES contention with roles and distances, aging, lag drop | built |
| Outlet CRC and sideband checks, windowed error counts, quarantine, failover and re-admission | built |
| Resequencing over a 1,024-cell SECDED egress buffer, twin elimination, late-cell drop, gap recovery after a loss | built |
| Reassembly with 64 contexts, readout CRC check, class and ingress DRR, token buckets, port shaper | built |
| APB4 registers, 40 64-bit counters per port, interrupts, port disable | built |
| Egress flush with credit restore (recovers a credit lost with a cell of no identity) | built |
| Ingress flush, including a VOQ whose oldest ungranted cell is inside a packet | built |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
ccache and GNU make. `.ci/run` installs what is missing from Debian and calls
`make ci`.

| Target | What it does | In CI |
|---|---|---|
| `make ci` | `lint`, `elab`, `formal`, every unit testbench, the top-level CI set on both builds, `mutants` and `mutants-top8`, sharing one job pool, then the coverage report of the unit and 8-port runs, with a final `N passed, M failed` line | yes |
| `make lint` | the Verible format check, then Verilator `-Wall` and slang on the 16-port and 8-port builds | yes |
| `make format` | `verible-verilog-format` in place with the options of `.verible-format.flags` | no |
| `make elab` | Yosys elaboration of both builds: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches, then the top-level CI set on both builds | yes, through `make ci` |
| `make mutants` | the mutant rows whose test is a unit testbench, each applied to a copy (`dv/mutants/`) | yes |
| `make mutants-top8` | the mutant rows whose test is an 8-port top-level test, each copy compiling only what its mutant changes through the compiler cache of the 8-port build | yes |
| `make unit NAME=<name>` | one unit testbench from `dv/unit/<name>` | no |
| `make test-top TOP_PORTS=8 TOP_TESTS=smoke` | chosen top-level tests | no |
| `make measure` | the full-length measurement runs of the stated targets | no |
| `make coverage` | line and branch coverage per unit and the cover points of the unit testbenches and the 8-port CI set | yes, through `make ci` |
| `make formal` | SymbiYosys proofs at 4 ports (`formal/`) | yes |
| `make model` | Murphi models of the egress ordering protocol (`model/`, needs `rumur`) | no |
| `make synth` | OpenROAD synthesis and pre-placement timing on IHP SG13G2 (`syn/`) | no |

One run of `.ci/run` on a clean clone of this release with an empty HOME
took 975 s (16 min 15 s) on 8 cores, with 62 passed and 0 failed, while two
synthesis runs and a 16-port measurement shared the machine. The previous
release's CI run took 859 s on the CI machine. The two tb_top builds set
the length: in an earlier run of the same tests at 16 ports, Verilator took
256 s and the C++ compile 627 s of wall time. Each model build prints its Verilator and
C++ times, and each test its wall and processor time.

A test that is listed in `dv/top/known_failures.txt` is run and reported but
does not fail `make test`. A surviving mutant listed there as `mutant_<id>`
does not fail `make mutants`, and an equivalent one is waived in
`dv/mutants/waived.tsv`. `make pnr` is not provided yet. The 8-port build is
to be laid out whole and the 16-port build unit by unit.

## Measured results

The figures below were measured with replication on, on the 16-port build
with seed 1, by the runs that `make measure` makes (16 ports, the test's own
full length). The load, latency and hot-spot rows were measured on this
release's RTL. The other rows were measured on earlier RTL, before the
resequencer pipelining and the per-plane copy report, and were not run
again.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Delivered fraction, uniform, 512-byte packets, 85 % load, 20 % protected | at least 99.5 %, no fabric drop | 100 % delivered, no fabric drop | `make measure` (`m_load85`) |
| Protected-cell latency, 99.9th percentile, 80 % load | at most 320 cycles | 1,170 cycles (median 299) over 7,720 protected cells: missed | `make measure` (`m_latency`) |
| Hot spot, 60 % load, half to one egress | at least 99 % to cold egresses, share within 5 % of weight | cold egresses 91.55 %: missed; worst share 0.52 % from its weight: met, over 314,549 cycles | `make measure` (`m_hotspot`) |
| One plane quarantined by CRC errors at 70 % load | no protected loss, duplicate or misorder | met: 22,424 protected cells delivered once and in order while each plane in turn was quarantined and re-admitted, and 16 of 13,937 unprotected packets lost with 19 corrupted cells | `make measure` (`m_failover`) |
| Single-flow throughput, 1,536-byte packets | no target | 65.3 % of line rate at the default quota (36), 100 % at the line-rate quota (56) | `make measure` (`m_single`) |
| Sequence number wrap during a gap timeout | later packets in order | met: 2,760 of 2,761 packets delivered in order, one gap declared across the wrap | `make measure` (`seq_wrap`) |

`make formal` passes every proof at 4 ports. The proofs were run in parts:
the scheduler proofs on this release's scheduler RTL, the others on RTL
that this release did not change. The element proofs, the plane
route and cell-count proofs, the scheduler table proof and the four
scheduler credit proofs close by induction. The resequencer proof
that no sequence number is released twice per flow is bounded at 20 cycles.
`make model` finds no error in either Murphi model, and the pipeline model
follows the pipelined resequencer. The proofs, depths and
times are listed in section 6 of the verification plan.

## Synthesis

`make synth` runs the OpenROAD flow for IHP SG13G2 through synthesis and the
pre-placement timing estimate at 80 MHz (12.5 ns) on the slow corner (1.08
V), with the cell RAMs and the counter RAM mapped to the PDK's SRAM macros
through the RAM wrappers. `syn/report.sh` prints one row per run. The
estimated slack is after the flow's buffering estimate, because the
floorplan slack before buffering is dominated by unbuffered high-fanout
nets. The rows below were measured by `make synth`.

| Run | Cells | Flops | Macros | Area (um2) | Estimated worst slack (ns) | Worst path |
|---|---|---|---|---|---|---|
| atq_csr, 16 ports | 194,245 | 16,925 | 2 | 2,878,255 | 1.57 | APB address to the registered old quota pair |
| atq_dc, 16 ports | 72,011 | 6,817 | 0 | 1,011,870 | 1.20 | fetch VOQ input through the fetch decision to the twin phantom register |
| atq_egs, 16 ports | 11,212 | 1,462 | 0 | 189,050 | 2.02 | |
| atq_flush, 16 ports | 11,727 | 624 | 0 | 138,462 | 5.92 | twin credit input to the twin pop register |
| atq_ing, 16 ports | 145,401 | 11,208 | 12 | 4,949,909 | 0.71 | grant link RAM read through the cell count to the VOQ cells-left register |
| atq_pmon, 16 ports | 129,629 | 2,775 | 0 | 1,381,972 | 1.92 | |
| atq_rasm, 16 ports | 94,511 | 9,287 | 2 | 1,751,407 | 0.91 | flush to the context queue counts |
| atq_rsq, 16 ports | 141,933 | 10,233 | 18 | 5,920,443 | 0.87 | release pick to the held-cell bitmap, 18 levels |
| atq_rsv, 8 ports | 237,251 | 7,294 | 0 | 2,367,621 | -0.22 | QUOTA input to the applied quota register of the credit block, 25 levels |
| atq_plane, 16 ports | 1,562,630 | 175,568 | 0 | 23,045,864 | not reached | |

The atq_egs, atq_pmon, atq_rasm, atq_rsq and atq_plane rows are from the
previous release's RTL, whose units did not change since. The atq_rsq and
atq_plane runs used Yosys's SAT-based share pass, which `syn/config.mk` now
skips because it did not end on atq_twin. The atq_rsv row
is at 8 ports, where the run takes about 70 minutes. Before this release's
pick pipelining the same run gave -1.40 ns (217,209 cells) with the worst
paths from the flush state and TAU through the pick to the grant outputs.
Pick depth grows with log2 N in the pointer rotation, the window prefix
count and the first-eligible search, so the 16-port pick is expected to be
about four gate levels deeper. The quota raise of the credit block is an OR
of 2N sign bits.

The 16-port atq_rsv run on the previous release's RTL (-1.92 ns) took over
two hours, and its run on this release's RTL did not end in time for it.
The atq_plane run ended synthesis, but the flow's floorplan step did not end
within an hour, so `make synth` now times atq_plane, atq_twin and the whole
8-port build from the synthesized netlist in a bare core area. On the
atq_plane netlist of the previous release (its RTL is unchanged) the slack
before buffering is -84.24 ns, and all of the 20 worst paths start at the
slot phase input, through a net with a fanout of 2,327 and 9 cells. OpenROAD
then crashed with a segmentation fault twice, right after buffering the
ports, so atq_plane has no buffered estimate. The atq_twin run and the whole
8-port run were stopped when the shared machine ran short of memory, so
neither has a timing figure.
The whole 8-port build has not completed synthesis, so there is no figure
yet on whether it fits one machine of 24 GB.

## Known issues

| Item | Reason |
|---|---|
| Protected latency misses its target | 1,170 cycles at the 99.9th percentile against 320 (`make measure`, `m_latency`, 16 ports, seed 1, this release's RTL), with a median of 299 over 7,720 cells. The latency probe of `m_latency` puts the slowest 0.1 percent in one packet (ingress 13 to egress 4), whose cells waited 439 to 966 cycles between admission and the original grant of their VOQ, and whose early cells then waited up to 569 cycles for the packet's last cell. Separate allowances for protected and other cells were tried and withdrawn: the full run gave 1,350 cycles, and the `atq_rsv` unit test found an ingress with backlog and no grant for 256 slots. The pair-send limit and the protected quota per (ingress, egress) are the next suspects and were not tried |
| `twin_exhaust` fails on both builds | no send waits for a twin record under congestion alone, although four held egresses are flooded with singles at AGING 255; at most 11 pairs of one ingress were seen in the planes at once. The wait is reached at top level by `twin_unid`, through copies lost with no identity, on both builds |
| `late_window` fails on the 8-port build | RSQ_LATE counts 11 where 1 is expected (seed 1) after a forced gap of a full window; the interface specification does not state the outcome for a cell of the flow that arrives while the held cells are released, so the specification or the design must be settled. It passes on the 16-port build |
| The hot spot misses its cold-egress target | 91.55 % of the packets offered to cold egresses are delivered against 99 % (`make measure`, `m_hotspot`, 16 ports, seed 1, 314,549 cycles); the fraction fell from 100 % in 10,000 cycles and 98.86 % in 48,000 as the run grew, and no packet was lost in the fabric, so the shortfall is admission drops at ingresses whose buffer fills with cells for the hot egress. Which drop reasons were counted was not read. The shares of the hot egress are met (worst 0.52 % from its weight) |
| Not yet at 80 MHz | atq_rsv at 8 ports (-0.22 ns by `make synth`, the QUOTA input to the applied quota register); atq_rsv at 16 ports and atq_twin have no timing figure, and atq_plane has only one before buffering (-84.24 ns, set by a slot phase net with a fanout of 2,327), because OpenROAD crashed in its buffered estimate; the whole 8-port build has not completed synthesis |
| CI takes longer than ten minutes | 975 s for `.ci/run` on 8 cores shared with other runs (859 s for the previous release on the CI machine); the two tb_top builds dominate, with 318 MB of C++ at 16 ports, of which atq_ing_voq is about 36 MB, atq_rsq_flow 25 MB and the two twin record classes 19 MB each |
| A copy left in a plane for more than 8,192 slots can disturb a reused record | its record is released by the record timer, and its moves and lag drops then reach the next pair with the same identifier; its outlet verdict is stale and it is eliminated |
| An ingress flush of a partly granted packet completes only when that packet's last cell is granted | the packets behind it are discarded then, so a held egress also holds the flush |
| A flow that receives cells on both planes in one slot gets one release step in that slot | the resequencer skips release steps on a flow in its lookup cycle as well as in its handling cycle |
| Cells carrying 48 bytes or fewer leave idle cycles on the egress port | cells are read at most once per four cycles |
| A gap is declared up to 8N cycles after GAP_AGE | the gap timers are visited one flow per cycle |
| Ingress and egress ECC events count cells, not words | one event per cycle per counter |
| LAG_DROP counts each drop with its credit return | several copies of one ingress can be dropped in one cycle, so the count can lag the drop by up to 16 cycles |
| A cover point of the test plan is never hit | the runs of `make coverage` (8 ports, seed 1) reach every unit at or above 90 % of lines and branches (lowest: atq_rsv, 92.9 % of lines), and hit 31 of the 32 cover points; `cover_reset_mid_packet` cannot fire, because its flag is raised only while `rst_n` is low, where the cover points are disabled |
| The resequencer no-repeat proof is bounded at 20 cycles | its induction step fails from unreachable states of the free list, and the invariants that tie the free list, the held-address table and the flow tables together are not written |
| The counter high word, 64-bit wrap and sideband count saturation are not exercised | they need about 2^32 events |
| The files are not all in Verible's format | `make lint` fails its format check until the tree is formatted with `make format` in one commit |

## Documents

The interface specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. The register header for software
is `sw/atq_regs.h`.
