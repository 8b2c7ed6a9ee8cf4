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
| `make ci` | `lint`, `elab`, every unit testbench, the top-level CI set on both builds and `mutants`, sharing one job pool, with a final `N passed, M failed` line | yes |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 8-port builds | yes |
| `make elab` | Yosys elaboration of both builds: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches, then the top-level CI set on both builds | yes, through `make ci` |
| `make mutants` | the mutant rows whose test is a unit testbench, each applied to a copy (`dv/mutants/`) | yes |
| `make unit NAME=<name>` | one unit testbench from `dv/unit/<name>` | no |
| `make test-top TOP_PORTS=8 TOP_TESTS=smoke` | chosen top-level tests | no |
| `make measure` | the full-length measurement runs of the stated targets | no |
| `make formal` | SymbiYosys proofs at 4 ports (`formal/`) | no |
| `make model` | Murphi models of the egress ordering protocol (`model/`, needs `rumur`) | no |
| `make synth` | OpenROAD synthesis and pre-placement timing on IHP SG13G2 (`syn/`) | no |

One run of `.ci/run` on a clean clone with an empty HOME took 18 min 20 s on
8 cores while other jobs shared the machine.

A test that is listed in `dv/top/known_failures.txt` is run and reported but
does not fail `make test`. A surviving mutant listed there as `mutant_<id>`
does not fail `make mutants`, and an equivalent one is waived in
`dv/mutants/waived.tsv`. `make pnr` is not provided yet. The 8-port build is
to be laid out whole and the 16-port build unit by unit.

## Measured results

The figures below with a value were measured with replication on, on the
16-port build with seed 1, by the runs that `make measure` makes. `m_load85`
and `m_latency` ran their full length of 20,000 cycles of traffic from the CI
build of the 16-port testbench, and `m_failover` its full length of 40,000
cycles. The other measurements were not run in this release.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Delivered fraction, uniform, 512-byte packets, 85 % load, 20 % protected | at least 99.5 %, no fabric drop | 100 % delivered, no fabric drop | `make measure` (`m_load85`) |
| Protected-cell latency, 99.9th percentile, 80 % load | at most 320 cycles | 1,113 cycles (median 309) over 7,696 protected cells: missed | `make measure` (`m_latency`) |
| Hot spot, 60 % load, half to one egress | at least 99 % to cold egresses, share within 5 % of weight | not run | `make measure` (`m_hotspot`) |
| One plane quarantined by CRC errors at 70 % load | no protected loss, duplicate or misorder | met: 22,424 protected cells delivered once and in order while each plane in turn was quarantined and re-admitted, and 16 of 13,937 unprotected packets lost with 19 corrupted cells | `make measure` (`m_failover`) |
| Single-flow throughput, 1,536-byte packets | no target | not run | `make measure` (`m_single`) |

The proofs of `make formal` were last run in full before replication. Since
then the element proofs (no loss with lag drops as a legal exit, one place
freed per lag drop, depth 8 induction) and the plane proofs (bounded at
depth 20) were re-run and pass, and the scheduler credit proofs pass with
two-credit grants, twin returns and the flush. `make model` was not re-run.

## Synthesis

`make synth` runs the OpenROAD flow for IHP SG13G2 through synthesis and the
pre-placement timing estimate at 80 MHz (12.5 ns) on the slow corner (1.08
V), with the cell RAMs and the counter RAM mapped to the PDK's SRAM macros
through the RAM wrappers. `syn/report.sh` prints one row per run. The rows
below were measured by `make synth` on the 16-port units as they were before
the replication and flush work of this release (twin unit absent, older
resequencer pipeline), so they are a baseline, not figures of this release.
The estimated slack is after the flow's buffering estimate; the floorplan
slack before buffering is dominated by unbuffered high-fanout nets.

| Run | Cells | Flops | Macros | Area (um2) | Estimated worst slack (ns) |
|---|---|---|---|---|---|
| atq_csr, 16 ports | 190,246 | 15,099 | 2 | 2,590,523 | -0.66 |
| atq_dc, 16 ports | 57,740 | 5,561 | 0 | 901,267 | 1.22 |
| atq_egs, 16 ports | 10,973 | 1,459 | 0 | 191,321 | 2.58 |
| atq_ing, 16 ports | 121,199 | 8,841 | 12 | 4,689,125 | 1.87 |
| atq_pmon, 16 ports | 129,647 | 2,775 | 0 | 1,381,934 | 6.11 |
| atq_rasm, 16 ports | 92,363 | 9,250 | 2 | 1,725,595 | 0.24 |
| atq_rsq, 16 ports | 139,156 | 9,749 | 18 | 5,815,539 | -2.99 |

The failing paths are the counter RAM read through to `s_apb_prdata` in
atq_csr (about 20 levels) and the outlet verdict through to the expected
sequence numbers in atq_rsq (47 levels). The runs of atq_rsv, atq_plane and
the whole 8-port build did not finish in this release, and atq_twin has not
been synthesized.

## Known issues

| Item | Reason |
|---|---|
| `unit_rsv` fails | its ring episode never reaches a replica pick by a first reserver in a table the last reserver filled; model and design agree on every decision (`dv/top/known_failures.txt`) |
| `twin_exhaust` fails on both builds | no send waits for a twin record at top level, so the DR-03 wait is shown only by the `atq_dc` unit test |
| One paired copy per ingress enters the planes per slot | `atq_dc` reports one copy per cycle to `atq_twin`, so all-protected traffic tops out at 0.5 cells per slot per ingress |
| A copy left in a plane for more than 8,192 slots can disturb a reused record | its record is released by the record timer, and its moves and lag drops then reach the next pair with the same identifier; its outlet verdict is stale and it is eliminated |
| An ingress flush of a partly granted packet completes only when that packet's last cell is granted | the packets behind it are discarded then, so a held egress also holds the flush |
| Protected latency misses its target | 1,113 cycles at the 99.9th percentile against 320 (`make measure`, `m_latency`, 16 ports, seed 1); one paired copy per slot per ingress and the pair-send limit stretch protected bursts |
| Hot-spot and single-flow measurements not run at full length | see Measured results |
| Not yet at 80 MHz | atq_csr (-0.66 ns) and atq_rsq (-2.99 ns) by the baseline `make synth` runs; atq_rsv, atq_plane, atq_twin and the 8-port build not yet synthesized |
| Cells carrying 48 bytes or fewer leave idle cycles on the egress port | cells are read at most once per four cycles |
| A gap is declared up to 8N cycles after GAP_AGE | the gap timers are visited one flow per cycle |
| Ingress and egress ECC events count cells, not words | one event per cycle per counter |
| LAG_DROP counts each drop with its credit return | several copies of one ingress can be dropped in one cycle, so the count can lag the drop by up to 16 cycles |
| Coverage is not collected | `make coverage` is not provided yet |
| The four `atq_csr` mutant rows are not in CI | their test is a top-level build; M14 left the table because its line is gone after the ingress flush rework, and M31 and M32 were drawn in its place |
| `atq_dc.v` and `atq_rsq.v` are longer than 600 lines of logic | not yet split |
| The files are not all in Verible's format | existing hand alignment was kept |
| The pipeline Murphi model still names the old resequencer phases | the resequencer now handles plane 0 at phase 1 and plane 1 at phase 2, within the choices the model allows |
| The formal plane properties are bounded (depth 20) | unbounded runs did not finish in 10 minutes |

## Documents

The interface specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. The register header for software
is `sw/atq_regs.h`.
