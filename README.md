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
| `make ci` | `lint`, `elab`, every unit testbench, the top-level CI set on both builds, `mutants` and `mutants-top8`, sharing one job pool, with a final `N passed, M failed` line | yes |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 8-port builds | yes |
| `make elab` | Yosys elaboration of both builds: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches, then the top-level CI set on both builds | yes, through `make ci` |
| `make mutants` | the mutant rows whose test is a unit testbench, each applied to a copy (`dv/mutants/`) | yes |
| `make mutants-top8` | the mutant rows whose test is an 8-port top-level test, each copy compiling only what its mutant changes through the compiler cache of the 8-port build | yes |
| `make unit NAME=<name>` | one unit testbench from `dv/unit/<name>` | no |
| `make test-top TOP_PORTS=8 TOP_TESTS=smoke` | chosen top-level tests | no |
| `make measure` | the full-length measurement runs of the stated targets | no |
| `make coverage` | line coverage and cover points of the top-level CI set on the 8-port build, per unit | no |
| `make formal` | SymbiYosys proofs at 4 ports (`formal/`) | no |
| `make model` | Murphi models of the egress ordering protocol (`model/`, needs `rumur`) | no |
| `make synth` | OpenROAD synthesis and pre-placement timing on IHP SG13G2 (`syn/`) | no |

One run of `.ci/run` on a clean clone with an empty HOME took 30 min 42 s on
8 cores while a second CI run and synthesis runs shared the machine, with 57
passed and 0 failed. The previous release's CI run took 626 s.

A test that is listed in `dv/top/known_failures.txt` is run and reported but
does not fail `make test`. A surviving mutant listed there as `mutant_<id>`
does not fail `make mutants`, and an equivalent one is waived in
`dv/mutants/waived.tsv`. `make pnr` is not provided yet. The 8-port build is
to be laid out whole and the 16-port build unit by unit.

## Measured results

The figures below were measured with replication on, on the 16-port build
with seed 1, by the runs that `make measure` makes (16 ports, the test's own
full length). The latency figure is from the release's RTL, run with the
command that `make measure` uses. The other rows
were measured on the RTL of this release before the resequencer pipelining
and the per-plane copy report were merged, and were not run again after.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Delivered fraction, uniform, 512-byte packets, 85 % load, 20 % protected | at least 99.5 %, no fabric drop | 100 % delivered, no fabric drop | `make measure` (`m_load85`) |
| Protected-cell latency, 99.9th percentile, 80 % load | at most 320 cycles | 1,170 cycles (median 299) over 7,720 protected cells: missed | `make measure` (`m_latency`) |
| Hot spot, 60 % load, half to one egress | at least 99 % to cold egresses, share within 5 % of weight | cold egresses 100 %; worst share 5.61 % from its weight, undecided because one packet moves a share by 5.3 % in the test's window | `make measure` (`m_hotspot`) |
| One plane quarantined by CRC errors at 70 % load | no protected loss, duplicate or misorder | met: 22,424 protected cells delivered once and in order while each plane in turn was quarantined and re-admitted, and 16 of 13,937 unprotected packets lost with 19 corrupted cells | `make measure` (`m_failover`) |
| Single-flow throughput, 1,536-byte packets | no target | 65.3 % of line rate at the default quota (36), 100 % at the line-rate quota (56) | `make measure` (`m_single`) |
| Sequence number wrap during a gap timeout | later packets in order | met: 2,760 of 2,761 packets delivered in order, one gap declared across the wrap | `make measure` (`seq_wrap`) |

`make formal` passes every proof at 4 ports. The element proofs, the plane
route proof, the scheduler table proof and the four scheduler credit proofs
close by induction. The plane cell-count proof and the resequencer proof that
no sequence number is released twice per flow are bounded at 20 cycles.
`make model` finds no error in either Murphi model. The proofs, depths and
times are listed in section 6 of the verification plan.

## Synthesis

`make synth` runs the OpenROAD flow for IHP SG13G2 through synthesis and the
pre-placement timing estimate at 80 MHz (12.5 ns) on the slow corner (1.08
V), with the cell RAMs and the counter RAM mapped to the PDK's SRAM macros
through the RAM wrappers. `syn/report.sh` prints one row per run. The
estimated slack is after the flow's buffering estimate, because the
floorplan slack before buffering is dominated by unbuffered high-fanout
nets. The rows below were measured by `make synth` on the 16-port units,
each on the RTL named in the last column.

| Run | Cells | Flops | Macros | Area (um2) | Estimated worst slack (ns) | Worst path |
|---|---|---|---|---|---|---|
| atq_csr, 16 ports | 194,245 | 16,925 | 2 | 2,878,255 | 1.57 | APB address to the registered old quota pair |
| atq_dc, 16 ports | 69,968 | 6,812 | 0 | 1,064,294 | -1.59 | slot count to the link data register, 35 cells |
| atq_egs, 16 ports | 11,212 | 1,462 | 0 | 189,050 | 2.02 | |
| atq_ing, 16 ports | 141,185 | 10,988 | 12 | 4,946,376 | -3.37 | fetched VOQ to the VOQ state, through a decode net with a fanout of 496 |
| atq_pmon, 16 ports | 129,629 | 2,775 | 0 | 1,381,972 | 1.92 | |
| atq_rasm, 16 ports | 94,511 | 9,287 | 2 | 1,751,407 | 0.91 | flush to the context queue counts |
| atq_rsq, 16 ports | 141,933 | 10,233 | 18 | 5,920,443 | 0.87 | release pick to the held-cell bitmap, 18 levels |
| atq_plane, 16 ports | 1,562,630 | 175,568 | 0 | 23,045,864 | not reached | the floorplan step had not ended after an hour |
| atq_rsv, 16 ports, previous release | 597,096 | 23,392 | 0 | 6,328,418 | -1.92 | VOQ pending flags through the picks to the credit counters |

The atq_rsv row is from the previous release, before replica picks and
before the credit update was moved to the cycle after the pick. Its run
takes over two hours, and the run on this release's RTL was stopped
unfinished. A quicker Yosys and OpenROAD estimate of atq_rsv at 8 ports,
which is not `make synth` and varied by up to 1.6 ns between two runs of the
same RTL, moved the worst path from -5.98 ns to -1.09 ns with the pipelined
credit update. The atq_twin run was stopped in technology mapping after an
hour, when the shared machine ran short of memory, so it has no figure. The atq_csr, atq_rsq, atq_plane and atq_rsv runs used
Yosys's SAT-based share pass, which `syn/config.mk` now skips because it did
not end on atq_twin.

The whole 8-port build (`atq_top_8`) has not completed synthesis. Its run
was stopped during flattening after 20 minutes at 3.2 GB, because it shared
the machine with the runs above and with simulation builds, so there is no
figure yet on whether it fits one machine of 24 GB.

## Known issues

| Item | Reason |
|---|---|
| Protected latency misses its target | 1,170 cycles at the 99.9th percentile against 320 (`make measure`, `m_latency`, 16 ports, seed 1), with a median of 299. The latency probe of `m_latency`, run for 4,000 cycles (`+cycles=4000`) on the same RTL, puts the slowest cells' delay between admission and the original grant of their VOQ (776 of 958 cycles), where a protected VOQ can wait for an allowance round that the other classes have used up. Separate allowances for protected and other cells cut that short run to 496 cycles, but the full `make measure` run gave 1,350 cycles (median 296, 7,720 cells), still with 886 cycles before the original grant in the slowest 0.1 percent, and the `atq_rsv` unit test found an 8-port ingress with backlog and no grant for 256 slots, so the change was withdrawn |
| `twin_exhaust` fails on both builds | no send waits for a twin record at top level, although four held egresses are flooded with singles at AGING 255; at most 11 pairs of one ingress were seen in the planes at once, so the DR-03 wait is shown only by the `atq_dc` unit test |
| `reset_first_apb` is not yet run on the 16-port build | it passes on the 8-port build (`make test-top TOP_PORTS=8`, seed 1) since `atq_csr` takes an APB setup held over reset in the last reset cycle; the 16-port build was not run with that change |
| The hot-spot share is undecided | see Measured results; the test's window is too short |
| Not yet at 80 MHz | atq_ing (-3.37 ns) and atq_dc (-1.59 ns) by `make synth`, both worse than in the previous release after the ingress flush rework, the VOQ array rewrite and the per-plane copy report; atq_rsv (-1.92 ns in the previous release) not measured again at 16 ports; atq_plane and atq_twin have no timing figure; the whole 8-port build has not completed synthesis |
| atq_flush uses the scheduler's pick outputs without a register | its timing has not been measured on its own |
| A copy left in a plane for more than 8,192 slots can disturb a reused record | its record is released by the record timer, and its moves and lag drops then reach the next pair with the same identifier; its outlet verdict is stale and it is eliminated |
| An ingress flush of a partly granted packet completes only when that packet's last cell is granted | the packets behind it are discarded then, so a held egress also holds the flush |
| A flow that receives cells on both planes in one slot gets one release step in that slot | the resequencer skips release steps on a flow in its lookup cycle as well as in its handling cycle |
| Cells carrying 48 bytes or fewer leave idle cycles on the egress port | cells are read at most once per four cycles |
| A gap is declared up to 8N cycles after GAP_AGE | the gap timers are visited one flow per cycle |
| Ingress and egress ECC events count cells, not words | one event per cycle per counter |
| LAG_DROP counts each drop with its credit return | several copies of one ingress can be dropped in one cycle, so the count can lag the drop by up to 16 cycles |
| Coverage misses its target in two units | the common library (66.4 % of lines, 84.5 % of branches) and atq_rsq (86.0 % of branches), and `cover_twin_wait`, `cover_late_cell` and `cover_first_cycle_apb` are never hit (`make coverage`, 8 ports, seed 1, run before the last merges); total 96.4 % of lines and 93.9 % of branches |
| The pipeline Murphi model follows the resequencer phases before its pipelining | the flow state is now read a cycle before each cell is handled, and the expected number is written one cycle after the release step |
| The plane cell-count proof and the resequencer no-repeat proof are bounded at 20 cycles | their induction did not close in 10 minutes |
| The counter high word, 64-bit wrap and sideband count saturation are not exercised | they need about 2^32 events |
| The files are not all in Verible's format | existing hand alignment was kept |

## Documents

The interface specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. The register header for software
is `sw/atq_regs.h`.
