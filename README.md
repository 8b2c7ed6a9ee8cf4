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
| Segmentation, 1,024-cell SECDED ingress buffer, 64 linked-list VOQs, admission with every drop reason counted, reset thresholds that keep one egress to a quarter of the buffer | built |
| Cyclic-reservation-interval scheduler with class WRR, search depth, split credits, held quota increases and weighted allowances | built |
| Pair grants and replica picks for protected cells, two credits per pair, outstanding pair-send limit | built |
| Cell header, CRC-32, SECDED sideband, plane choice by inlet queue length, error injector | built |
| Original and replica on the two planes, twin records (16 per ingress), second-copy cancel rule after a quarantine | built |
| Two baseline planes of 2x2 elements with per-output offers, RCES contention with roles and distances, aging, lag drop | built |
| Outlet CRC and sideband checks, windowed error counts, quarantine, failover and re-admission | built |
| Resequencing over a 1,024-cell SECDED egress buffer, twin elimination, late-cell drop, gap recovery after a loss, a window move past a lost cell that skips only the numbers below the new window | built |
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
| `make ci` | `lint`, `elab`, `formal`, every unit testbench, the top-level CI set on both builds, `mutants`, `mutants-top8` and `mutant-equiv`, sharing one job pool, then the coverage report of the unit and 8-port runs, with a final `N passed, M failed` line | yes |
| `make lint` | the Verible format check, then Verilator `-Wall` and slang on the 16-port and 8-port builds | yes |
| `make format` | `verible-verilog-format` in place with the options of `.verible-format.flags` | no |
| `make elab` | Yosys elaboration of both builds: no latch, combinational loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches, then the top-level CI set on both builds | yes, through `make ci` |
| `make mutants` | the mutant rows whose test is a unit testbench, each applied to a copy (`dv/mutants/`) | yes |
| `make mutants-top8` | the mutant rows whose test is an 8-port top-level test, each copy compiling only what its mutant changes through the compiler cache of the 8-port build | yes |
| `make mutant-equiv` | the eqy proof of the surviving mutant M02 | yes |
| `make mutant-equiv-slow` | the eqy proof of the surviving mutant M16, which takes longer than CI allows | no |
| `make unit NAME=<name>` | one unit testbench from `dv/unit/<name>` | no |
| `make test-top TOP_PORTS=8 TOP_TESTS=smoke` | chosen top-level tests | no |
| `make measure` | the full-length measurement runs of the stated targets | no |
| `make coverage` | line and branch coverage per unit and the cover points of the unit testbenches and the 8-port CI set | yes, through `make ci` |
| `make formal` | SymbiYosys proofs at 4 ports (`formal/`) | yes |
| `make model` | Murphi models of the egress ordering protocol (`model/`, needs `rumur`) | no |
| `make synth` | OpenROAD synthesis and pre-placement timing on IHP SG13G2 (`syn/`) | no |
| `make pnr` | OpenROAD layout of `PNR_RUNS` to routed sign-off timing at the slow and fast corners, one row per run from `make pnr-report` | no |
| `make gate-test`, `make gate-reset` | the synthesized atq_egs netlist in the egress smoke test (Verilator), and the atq_egs and atq_flush netlists leaving reset from unknown state (Icarus) | no |
| `make gate-top`, `make gate-top-reset` | the synthesized 4-port atq_top netlist in tb_top (`smoke`, Verilator), and leaving reset from unknown state (Icarus); both need the netlist of `make synth SYNTH_RUNS=atq_top_4 SYNTH_BARE=atq_top_4` | no |

The first run of `.ci/run` on a clean clone of this release with an empty
HOME took 2,570 s (11,063 s of processor time) on 8 cores shared with one
synthesis and one layout run, with 104 passed and 1 failed. Lint and
elaboration passed, the 16 proofs passed, every unit testbench passed, the
8-port set gave 32 passed and 0 failed, and the 16-port set 30 passed and 0
failed, both with the listed failures run. The failure was `make mutants`:
35 unit rows were killed, M16, M28 and M42 were proved equivalent and M18
survived. Among the top-level rows 4 were killed and M02 was proved
equivalent. The atq_rsq unit case settle_skip was added after that run. A
second run on the release with that case took 2,557 s (11,206 s of
processor time) on the same shared machine and gave 105 passed and 0
failed, with the mutant rows at 40 killed, 4 proved equivalent, none
waived and none surviving. The coverage report gave at least
93.2 % of lines and 94.2 % of branches in every unit, and all 32 cover
points. The 11,063 s of processor time are about 92 minutes on 2 cores,
inside the two-hour limit but well above the half hour aimed at. The
8-port build with coverage and the copies of the top-level mutants
dominate, because a top-level mutant changes most of the generated C++ and
so gains little from the compiler cache.

A test that is listed in `dv/top/known_failures.txt` is run and reported but
does not fail `make test`. The mutant rows are deliberate test bugs, each
applied to a copy of the RTL, never to the product. A surviving mutant fails
`make mutants` unless `dv/mutants/equivalent.tsv` names its equivalence
proof, or `dv/mutants/waived.tsv`, which may hold two rows and holds none,
gives its argument. M11, M14, M18 and M33 are back in the table on the
lines that now do the job of their old lines, and each is killed. M34 is killed by a new case of the atq_dc
unit testbench. M28 and M42 are proved equivalent in `make formal` and M02
in `make mutant-equiv`, all three in CI, and M16 by `make mutant-equiv-slow`
outside CI (verification plan, section 9).

`make pnr` lays out the 16-port build unit by unit. The units of about
11,000 cells (atq_egs, atq_flush) are laid out whole at 16 ports, and the
larger units at 4 ports, the smallest size that elaborates. The requirement
that the 8-port build is laid out whole is not met (see Known issues).

## Measured results

The figures below were measured with replication on, on the 16-port build
with seed 1, by the runs that `make measure` makes (16 ports, the test's own
full length). The last column says on which RTL each was measured. None
was repeated on this release, whose resequencer moves the window without
the park store when no held cell lies below the new expected number (DR-29)
and whose scheduler keeps each credit counter as the credits in use. The
turn class of the scheduler and the window move of the resequencer came
after the runs marked earlier RTL.

| Target | Requirement | Measured | Test | RTL |
|---|---|---|---|---|
| Delivered fraction, uniform, 512-byte packets, 85 % load, 20 % protected | at least 99.5 %, no fabric drop | 100 % delivered (8,410 of 8,410 packets), no fabric drop: met | `make measure` (`m_load85`) | previous release |
| Protected-cell latency, 99.9th percentile, 80 % load | at most 320 cycles | 1,143 cycles (median 303) over 7,704 protected cells: missed | `make measure` (`m_latency`) | previous release |
| Hot spot, 60 % load, half to one egress | at least 99 % to cold egresses, share within 5 % of weight | cold egresses 100 %: met; worst share 0.61 % from its weight: met, over 265,226 cycles. All 28,459 drops were VOQ threshold drops of packets for the hot egress. The run fails its own counter check on one count (see Known issues) | `make measure` (`m_hotspot`) | previous release |
| One plane quarantined by CRC errors at 70 % load | no protected loss, duplicate or misorder | met: 22,424 protected cells delivered once and in order while each plane in turn was quarantined and re-admitted, and 15 of 13,937 unprotected packets lost with 15 corrupted cells | `make measure` (`m_failover`) | earlier RTL (before the turn class and the window move) |
| Single-flow throughput, 1,536-byte packets | no target | 65.3 % of line rate at the default quota (36), 100 % at the line-rate quota (56) | `make measure` (`m_single`) | earlier RTL (before the turn class and the window move) |
| Sequence number wrap during a gap timeout | later packets in order | met: all 2,761 packets admitted, 2,760 delivered in order and the packet with the corrupted cell lost, with one gap declared across the wrap, in 270,776 cycles. The test now sets its own thresholds (VOQ_THRESH 184, CLASS_THRESH 184 for class 1 and 24 for the others) | `make measure` (`seq_wrap`) | earlier RTL (before the turn class and the window move) |

With the earlier reset thresholds (VOQ_THRESH 256) the hot spot gave 91.55
% to the cold egresses, because the VOQs of the hot egress filled the whole
ingress buffer. The new reset values keep the four VOQs of one egress to a
quarter of the buffer (interface specification 5.1).

`make formal` runs in CI and every proof at 4 ports must pass. The element
proofs (with the wait bound for every AGING value), the plane route and
cell-count proofs, the scheduler table proof, the four scheduler credit
proofs, the resequencer place proof, the equivalence proof of mutant M42
under the element's input protocol and the next-state proof of mutant M28
close by induction. The resequencer
proof that no sequence number is released twice per flow is bounded at 20
cycles. The proofs, depths and times are listed in section 6 of the
verification plan. `make model` runs the two Murphi models. The pipeline
model follows the forced window move with two outlet failures, and at its
size no cell arrives during a forced release, which the atq_rsq unit
testbench covers instead.

## Synthesis

`make synth` runs the OpenROAD flow for IHP SG13G2 through synthesis and the
pre-placement timing estimate at 80 MHz (12.5 ns) on the slow corner (1.08
V), with the cell RAMs and the counter RAM mapped to the PDK's SRAM macros
through the RAM wrappers. `syn/report.sh` prints one row per run. The
estimated slack is after the flow's buffering estimate, because the
floorplan slack before buffering is dominated by unbuffered high-fanout
nets. The rows below were measured by `make synth`, and the runs with kept
modules also by `make synth-units`, each on the RTL named in the last column.

| Run | Cells | Flops | Macros | Area (um2) | Estimated worst slack (ns) | Worst path | RTL |
|---|---|---|---|---|---|---|---|
| atq_csr, 16 ports | 194,245 | 16,925 | 2 | 2,878,255 | 1.57 | APB address to the registered old quota pair | unchanged since measured |
| atq_dc, 16 ports | 71,399 | 6,832 | 0 | 1,016,667 | 2.32 | plane in service to a twin sequence register | this release |
| atq_egs, 16 ports | 11,212 | 1,462 | 0 | 189,050 | 2.02 | shaper configuration to the shaper token register | this release |
| atq_flush, 16 ports | 11,727 | 624 | 0 | 138,462 | 5.92 | twin credit input to the twin pop register | before the early flush restore and the park store wait |
| atq_ing, 16 ports | 144,175 | 11,288 | 12 | 4,934,867 | 0.68 | grant link RAM read through the cell count to the VOQ cells-left register, 12 levels | this release |
| atq_pmon, 16 ports | 130,039 | 2,950 | 0 | 1,384,721 | 5.23 | plane 0 valid of link 12 through the CRC check to its check flag | this release |
| atq_rasm, 16 ports | 94,511 | 9,287 | 2 | 1,751,407 | 0.91 | flush to the context queue counts | unchanged since measured |
| atq_rsq, 16 ports | 159,703 | 11,241 | 18 | 5,939,570 | -7.30 | arrival flow register, about 1,000 loads buffered as a chain of 21 buffers, through the flow select to a gap timer register | this release |
| atq_rsv, 8 ports | 113,777 | 7,619 | 0 | 1,451,967 | 1.54 | flush input through credit eligibility and the pick to the pick destination output | this release |
| atq_rsv, 16 ports | 475,165 | 28,772 | 0 | 5,954,515 | -1.38 | flush input through the credit return gating (64 loads), the counter arithmetic and the raise test (33 loads) to the applied quota register, 19 levels | this release |
| atq_se, one element of a 16-port plane | 22,360 | 5,559 | 0 | 476,613 | 4.04 | queue send place through the oldest-cell search to the contention counter | this release |
| atq_plane, 16 ports | 717,278 | 177,853 | 0 | 15,277,742 | 0.26 with the elements in place; the four element modules alone 4.42, 4.43, 4.45 and 4.50 (stages 0 to 3) | sideband input through the stage 0 element and the plane's uncorrectable count to its output | this release |
| atq_twin, 16 ports | 693,596 | 28,275 | 0 | 8,962,195 | 2.73 with the modules in place; ingress block alone 3.13, lookups alone 7.25, 7.24, 5.61 and 2.73 (stages 0 to 3), event decoder alone 4.70 | lookup of stage 3: offer identity input to the narrow offer register | this release |
| atq_top, 8 ports | 3,734,290 | 445,551 | 258 | 118,781,167 | -5.93 for atq_rsq alone; -1.66 with the units in place; atq_rasm alone -1.25, atq_rsv alone -0.17, every other unit positive (atq_dc 0.40 the least) | atq_rsq: arrival flow register to the enable of the cell RAM macro; in place: atq_rsv grant output to the atq_ing grant input; atq_rasm: discard context register to a walk entry register | this release |

The switch element keeps its storage with a write enable per place and beat
and reads it through a beat select per place, shared by both outputs, and
then a place select per output. Every unit that decodes the slot phase keeps
registered copies of it, so that no slot-timing net is meant to drive more
than about a hundred loads. Copies written as one vector can be merged by
synthesis, as listed under Known issues.

The plane, the twin unit and the whole switch are synthesized with their
repeated modules kept, and every set of copies with equal content is mapped
once (`syn/merge.tcl`), because the slang front end builds each instance as
a module of its own. The copies are compared after elaboration
(`syn/module_classes.py`), so copies that take different parameters stay
apart. The 16-port plane maps its 32 elements as four modules, one per
stage. The twin unit maps its 16 ingress blocks as one module, its lookups
as one module per stage and its two event decoders as one module. In the
whole switch, atq_dc and atq_rsq take the port index and are kept once per
port, and their submodules are mapped once.

The flow's buffering estimate did not end on the whole plane (stopped after
35 minutes at 4.9 GB), so a netlist with kept modules is timed by `make
synth-units SYNTH_UNIT_RUN=<run>` (`syn/unit_timing.sh`). Every module that
the top level instantiates is timed on its own with the port budgets of
`syn/atq.sdc` (`timing.tcl` with `ATQ_MODULE`) and written as a timing
model. OpenSTA then times the top level with every instance in place, so a
path that crosses a module boundary is timed through both modules. The
top-level nets keep their synthesized fanout and ideal wires in that step,
because the models have no layout view for the buffering estimate. The
worst slack of a whole unit is the lower of the assembled figure and the
figures of its modules alone, because the models hold only the paths that
reach a module port.

The figures of the two 16-port units are listed in the following table.
Between modules means a path from a register of one module to a register of
another or of the top level.

| Unit | Assembled worst slack (ns) | Between modules (ns) | Module runs | Assembly |
|---|---|---|---|---|
| atq_plane | +0.26 | +5.93 (stage 1 to stage 2 sideband) | 4, 122 to 142 s and 0.3 to 0.4 GB each | 4 s, 0.1 GB |
| atq_twin | +2.73 | +6.18 (ingress block to the outlet register) | 6, 15 to 370 s and 0.2 to 0.8 GB each | 154 s, 1.8 GB |

The synthesis took 738 s at 0.4 GB for the plane and 1,417 s at 0.7 GB for
the twin unit. The twin row differs from its earlier figure (747,575 cells,
8,978,801 um2) because the event decoders are now kept, while the flops are
unchanged. Before buffering, the whole plane gave +0.55 ns and the whole
twin unit +4.21 ns.

The first 8-port run, without merged copies, was stopped in Yosys's fine
passes after 26 minutes. A second run with merged copies, on a loaded
machine, was still in ABC after 106 minutes, where it spent 24 minutes on
atq_rsq_flow, and was stopped. The third run (`make synth
SYNTH_RUNS=atq_top_8 SYNTH_NETLIST=atq_top_8`), on this release's RTL, wrote
the netlist in 2,510 s at 2.0 GB: 3,734,290 cells, 445,551 flops and 258
SRAM macros. `make synth-units SYNTH_UNIT_RUN=atq_top_8 SYNTH_UNIT_JOBS=3`
then timed its 25 unit instances and the assembly in 1,737 s at 2.5 GB. The
8-port build fails timing: atq_rsq alone gives -5.93 ns, the assembled
top level -1.66 ns on the grant path from atq_rsv to atq_ing, where the
scheduler's grant output arrives 7.51 ns after the clock and the ingress
needs it 6.39 ns before the next, and atq_rasm alone -1.25 ns, although the
16-port atq_rasm run passes with 0.91 ns. Every
other unit passes in place.

The scheduler keeps its credit block, pick, send schedule and replica
modules, each mapped once. Each credit counter now holds the credits in
use, so a QUOTA write changes only the applied quota and each counter has
one adder. The first flat 16-port run was stopped after 88 minutes in ABC
(546,496 nodes). With the kept modules the 16-port run took 4,580 s at 2.9
GB, of which Yosys took under 6 minutes (ABC 240 s), the floorplan step 27
minutes and the buffering estimate about 38 minutes. Its worst path fails by
1.38 ns, and about 6.7 ns of it is spent in four nets of 11 to 64 loads that
the estimate left unbuffered. The credit block is 18,742 cells for each
egress. The 8-port run passes with 1.54 ns.

The resequencer clears its flow tables through registered copies of the
flush restore, one per pair of flows, each in its own always block, because
Yosys merged the bits of a copy vector with equal inputs into one flop. The
copies are loaded from the early restore of atq_flush, so the clear still
takes effect in the cycle of the restore. The flow of a forced release is
kept one-hot, and the lookup distances are formed for every candidate base
in parallel. This took the 16-port worst slack from -19.25 ns to -7.30 ns.
The worst path now starts at the arrival flow register, which drives about
1,000 loads, and the run took 1,617 s at 0.8 GB.

The cells, flops, SRAM macros and cell area of every unit at 16 ports are
listed in the following table, with the number of instances of each unit
in each build, from the rows above.

| Unit | Instances, 16-port build | Instances, 8-port build | Cells | Flops | Macros | Area (um2) |
|---|---|---|---|---|---|---|
| atq_ing | 16 | 8 | 144,175 | 11,288 | 12 | 4,934,867 |
| atq_rsv | 1 | 1 | 475,165 | 28,772 | 0 | 5,954,515 |
| atq_dc | 16 | 8 | 71,399 | 6,832 | 0 | 1,016,667 |
| atq_plane | 2 | 2 | 717,278 | 177,853 | 0 | 15,277,742 |
| atq_pmon | 1 | 1 | 130,039 | 2,950 | 0 | 1,384,721 |
| atq_twin | 1 | 1 | 693,596 | 28,275 | 0 | 8,962,195 |
| atq_flush | 1 | 1 | 11,727 | 624 | 0 | 138,462 |
| atq_rsq | 16 | 8 | 159,703 | 11,241 | 18 | 5,939,570 |
| atq_rasm | 16 | 8 | 94,511 | 9,287 | 2 | 1,751,407 |
| atq_egs | 16 | 8 | 11,212 | 1,462 | 0 | 189,050 |
| atq_csr | 1 | 1 | 194,245 | 16,925 | 2 | 2,878,255 |
| 16-port build | | | 10,635,328 | 1,075,012 | 514 | 271,178,608 |

The units shrink with the port count, so the 8-port total cannot be formed
from these rows. The whole 4-port switch, synthesized for the gate-level
checks below, has 1,443,623 cells, 191,223 flops and 130 macros (53,993,463
um2). Where a unit's logic is far above its state, a word-level Yosys `stat`
at 16 ports names the cause:

* atq_plane: every storage flop of an element has its write multiplexer
  (5,232 against 5,559 flops), and each output reads a 128-bit beat out of
  20 stored beats. Flops are still 60 % of the plane's area.
* atq_twin: each plane's event decoder turns 192 move and drop ports into
  256 record hits, about 50,000 AND and 50,000 OR bits per plane.
* atq_rsq: `atq_rsq_flow` keeps the state of all 64 flows (expected number,
  held bitmap, lost count, timer) in flops, read through about 900 indexed
  selects with a 16-bit sequence compare per flow.
* atq_ing: `atq_ing_voq` keeps the pointers and counts of the 64 VOQs in
  flops, read through 64-way selects for admission, grant, fetch and flush.
* atq_csr: 640 event pre-counters, each with its own incrementer and clear,
  and two 640-way read-out selects of 40-bit words.

None of these was shrunk in this release.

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
side of a unit boundary gets a fifth of the 12.5 ns period. The delays are
counted from the clock at one register of the unit (the first register clock
pin by name), because the registers of the neighbouring units are clocked
from the same tree. Counted from the clock port, a port path would be charged
the whole insertion delay of the unit's own tree.

| Constraint | Inputs | Outputs |
|---|---|---|
| Maximum delay | 2.50 ns | 2.50 ns |
| Minimum delay | 0.30 ns | 0.10 ns |
| Drive or load | `sg13g2_buf_4` | 10 fF |

Hold repair after clock tree synthesis stops 0.1 ns above zero
(`HOLD_SLACK_MARGIN`), on top of the 0.1 ns hold uncertainty of the SDC. The
sign-off script also fails a run in which a data port has lost its minimum or
maximum delay.

The 8-port build is not laid out whole. Its synthesis gives 3,734,290 cells,
far past what routes in one working day here (about 30,000 cells an
hour). `make pnr` lays out the 16-port
build unit by unit. The units of about 11,000 cells (`atq_egs`, `atq_flush`)
are laid out whole at 16 ports, and every other unit at 4 ports, the
smallest size that elaborates.

The layout runs are listed in the following table. Each row was measured by
`make pnr` on the RTL named in its last column. The atq_egs, atq_flush and
atq_csr runs were made with the delays counted from the clock port and a 0.2
ns hold margin. The routed atq_egs and atq_flush results were timed again
with the port check of the current sign-off script, which gave the same
figures and no port without a delay.

| Run | Cells | Area (um2) | Utilization | Setup slack, slow / fast (ns) | Hold slack, slow / fast (ns) | DRC | Result | RTL |
|---|---|---|---|---|---|---|---|---|
| atq_egs, 16 ports | 15,397 | 238,307 | 50.7 % | 1.300 / 6.447 | 0.605 / 0.178 | 0 | pass, every net routed | this release (the later changes to its files are formatting only) |
| atq_flush, 16 ports | 11,670 | 142,294 | 41.3 % | 5.154 / 8.006 | 0.462 / 0.168 | 0 | pass, every net routed | before the early flush restore and the park store wait |
| atq_csr, 4 ports | | | | | | | not finished: the first attempt was stopped in its fourth detailed-routing pass with 17,780 violations left after the third (48 % utilization of 617,807 um2 before routing). The second attempt restarted detailed routing from the same global route and repeated the first pass exactly (31,863 violations), so it was stopped in its second pass. Global routing ended with no overflow, and the violations are Metal2 shorts and spacing. Hold repair had placed 3,695 buffers (10.9 % of the cell area) next to the event counters, set by the port budget counted from the clock port. A run with the current constraints has not been made | this release |
| atq_rasm, 4 ports | 30,541 | 572,137 | 41.6 % | 0.706 / 5.933 | -0.152 / -0.099 | 0 | fail on hold, every net routed: the worst hold paths end at SRAM macro pins (a length register to the descriptor RAM at the slow corner, a link read address to the link RAM at the fast corner). The first attempt, with the delays counted from the clock port and a 0.2 ns margin, failed in clock tree synthesis at the buffer limit with 4,731 endpoints below the margin. This second attempt ran with the current constraints in 5,179 s at 2.3 GB | this release |

The other 4-port units (`atq_ing`, `atq_rsv`, `atq_dc`, `atq_plane`,
`atq_pmon`, `atq_twin`, `atq_rsq`) have not been laid out. Their sizes at 4
ports are listed in the following table, from `make synth` on this release.
`atq_dc` keeps its full size at 4 ports.

| Unit, 4 ports | Cells | Flops | Macros |
|---|---|---|---|
| atq_pmon | 17,867 | 786 | 0 |
| atq_rsv | 39,373 | 2,005 | 0 |
| atq_dc | 70,685 | 6,832 | 0 |
| atq_plane | 89,214 | 22,231 | 0 |

The whole switch is also simulated at gate level at 4 ports. The netlist was
synthesized by `make synth SYNTH_RUNS=atq_top_4 SYNTH_BARE=atq_top_4` in the
flow's hierarchical mode, which keeps every instance as a module of its own
(1,443,623 cells, 191,223 flops, 130 SRAM macros; 86 minutes and 4.47 GB in
Yosys), on the RTL of the previous release, before the resequencer, flush
and scheduler changes of this one. With the present `syn/config.mk` the same command merges equal copies
instead. The netlist is simulated with the SRAM macros as in the product, read
through the PDK's behavioural macro models. `make gate-top-reset` starts the
netlist from unknown state in Icarus, holds `rst_n` low for 8 cycles, and
checks that every `tready`, `tvalid`, `pready`, `pslverr` and `irq` is known
after the internal reset is released and stays known for 200 cycles. It passed
on that netlist (compile 109 s at 13.7 GB, run 106 s at 4.8 GB) and was not
run again on this release. 608 of the 644 data output
bits stay unknown, as the data registers and RAMs have no reset. `make
gate-top` runs tb_top with the C model on the same netlist in Verilator. It
has not run: Verilator exceeded a 12 GB memory limit while reading the
netlist. A 4-port run with merged copies (`make synth SYNTH_RUNS=atq_top_4
SYNTH_NETLIST=atq_top_4`) was still in ABC after 106 minutes at 1.6 GB, with
23 of its 40 modules mapped and 39 minutes spent on atq_rsq_flow, so `make
gate-top` has not run on a merged netlist either. The bound checkers are left
out of that build, because the netlist keeps none of the RTL names they bind
to. `make gate-test` and `make gate-reset` pass on the atq_egs and atq_flush
netlists.

## Known issues

| Item | Reason |
|---|---|
| Protected latency misses its target | 1,143 cycles at the 99.9th percentile against 320 (`make measure`, `m_latency`, 16 ports, seed 1, previous release), with a median of 303. The latency probe now records, for each slot in which a protected VOQ waits, the pick condition that holds it back. Two rule changes were built, measured and withdrawn (architecture 4.4): class 0 without the allowance gave 976 cycles, and with class 0 also picked ahead of the class round robin 960, but both let the ingresses of one parity starve the others at a hot egress, which fails the `atq_rsv` unit testbench, and the second lets class 0 take every pick of an ingress (design review DR-22, DR-25). A separate class 0 allowance with a bound on class 0's share of the picks is the open candidate |
| `twin_exhaust` fails on both builds | no send waits for a twin record under congestion alone, although four held egresses are flooded with singles at AGING 255; at most 11 pairs of one ingress were seen in the planes at once. The wait is reached at top level by `twin_unid`, through copies lost with no identity, on both builds |
| A second forcing cell of a flow is dropped | a second cell of the same flow that would move the window during a forced release is dropped and counted in RSQ_LATE, although after the move it can fit the window (design review DR-30). A move with no held cell below the new expected number no longer takes the park store (DR-29, fixed), and an egress flush now waits for the park store (DR-31, fixed). The text faults DR-33 and DR-34 of interface 8.1 are open |
| Weighted shares at 16 ports need the largest OTHER quota | with no packet in progress from an ingress to an egress, the next packet takes the classes with cells in turn (interface 6.2), so the class weights of an ingress order its picks only across egresses. `share_weights` sets the OTHER quota of the four senders at the hot egress to SEQ_WINDOW and passes on both builds (16 ports: 0.1000, 0.2022, 0.3022 and 0.3956 for IN_WEIGHT 1 to 4, seed 1, `make test-top`). On the reset quotas (`share_weights_reset`) the 16-port shares are 0.1344, 0.2622, 0.2956 and 0.3078: every sender is short of OTHER credit in 69 to 86 % of slots, so its class queues at the egress run empty and the shares follow the credits. Interface 6.4 states the setting. The 8-port build gives the weights exactly on either setting. The full-length measurements have not been taken again on the turn class |
| Not yet at 80 MHz | `make synth`, after the buffering estimate, this release: atq_rsq at 16 ports gives -7.30 ns (-19.25 ns before the registered restore copies), with the arrival flow register driving about 1,000 loads through the flow select to a gap timer register. atq_rsv at 16 ports gives -1.38 ns, from a flush input through the credit return gating and the raise test to the applied quota register, while the 8-port run passes. Both are the second attempt at these units, and registered one-hot copies of the arrival flow and of the flush input per egress are the next step. The whole 8-port build (3,734,290 cells) gives -5.93 ns in atq_rsq, -1.66 ns on the grant path from atq_rsv into atq_ing with the units in place, and -1.25 ns in atq_rasm (`make synth-units`, this release), on its third synthesis attempt |
| Only two layouts have passed | atq_egs and atq_flush at 16 ports pass `make pnr` (atq_flush on the RTL before its early restore). atq_rasm at 4 ports routes with no DRC violation and meets setup, but fails hold by 0.152 ns at the slow corner and 0.099 ns at the fast corner on paths into its SRAM macros, on its second attempt. atq_csr at 4 ports did not finish detailed routing in two attempts (17,780 violations left after the third pass of the first). The other 4-port units (atq_ing, atq_rsv, atq_dc, atq_plane, atq_pmon, atq_twin, atq_rsq) have not been laid out |
| The 8-port build is not laid out whole | its synthesis gives 3,734,290 cells and 258 SRAM macros (`make synth`, this release), about 125 hours of routing at the rate seen here (about 30,000 cells an hour), so it cannot be placed and routed in 24 GB in one working day. It is laid out unit by unit instead, a miss of the requirement |
| The whole-switch netlist has not run a top-level test | `make gate-top-reset` passes on the 4-port atq_top netlist of the previous release, but `make gate-top` exceeded a 12 GB memory limit in Verilator while reading that netlist, so no top-level test has run at gate level. `make gate-test` passes on the atq_egs netlist |
| A copy left in a plane past the record timer can be lost | the plane residence bound of the interface specification (7.1) stays below the 8,192-slot twin record timer only for AGING up to 4 at 16 ports and up to 10 at 8 ports, and the reset value is 16. A copy still in its plane when its record is released is eliminated at its outlet, and if both copies outlive the timer the cell is lost without arming a gap timer. The bound is an upper bound derived from the element wait bound, which the element proofs hold for every AGING value (0 to 255). Both copies eliminated as stale arm no gap timer, so the flow then stalls until an egress flush (design review DR-32) |
| An ingress flush of a partly granted packet completes only when that packet's last cell is granted | the packets behind it are discarded then, so a held egress also holds the flush |
| Cells carrying 48 bytes or fewer leave idle cycles on the egress port | cells are read at most once per four cycles |
| A gap is declared up to 8N cycles after GAP_AGE | the gap timers are visited one flow per cycle |
| Ingress and egress ECC events count cells, not words | one event per cycle per counter |
| LAG_DROP counts each drop with its credit return | several copies of one ingress can be dropped in one cycle, so the count can lag the drop by up to 16 cycles |
| The resequencer no-repeat proof is bounded at 20 cycles | closing it by induction needs invariants that tie the watched cell to the verdict, lookup and arrival registers, the park table and the forced-gap target, and a held cell can outlive a full turn of the 16-bit sequence numbers in the proof's free environment. The place proof (no place of the cell RAM written while in use) now closes by induction |
| `m_hotspot` fails its counter check | its figures meet both targets, but at port 6 the VOQ-threshold drop count is 1,730 against the model's range of 85 to 1,729 and the buffer-full drop count 0 against 1 to 1,626 (`make measure`, seed 1, 16 ports, the release before this one). The model's admission code was read against interface 5.1 and follows it, and `drop_order` shows the switch ranking a full buffer ahead of the VOQ threshold, so the switch must have counted more queued cells in that VOQ than were admitted and not yet delivered. A protected cell whose first copy has left while its second copy is unsent would explain it, and 5.1 does not say whether such a cell is queued. The packet was not identified |
| CI takes about 92 minutes on 2 cores | 11,063 s of processor time in the first `.ci/run` of this release, against the half hour aimed at, although inside the two-hour limit. The 8-port build with coverage and the copies of the top-level mutants dominate |
| `forced_stream` fails on the 16-port build | a credit stall that interface 8.1 and 8.2 allow and the resequencing model does not follow, because the model has no gap timer (seed 1, 16 ports). Cell 95 moves the window to 32 with cells 33 to 95 held, the discard of an earlier packet holds the 64th OTHER credit until the next release (8.2), so cell 96 is not granted and the flow waits GAP_AGE (4,000 slots in this test) for its timed gap. Every outcome of the model before that follows 8.1. The test passes on the 8-port build |
| `forced_dr29` has not reached its case | the test needs the forcing cells of two flows of one egress to reach the egress in one slot. In 34 rounds on the 8-port build (seed 1) they arrived 1 to 16 slots apart, so the test fails for want of that meeting, while every one of its 68 window moves kept its forcing cell and matched the model. The atq_rsq unit case forced_dr29 reaches the meeting and passes |
| Mutant M16 is proved outside CI | its eqy proof (`make mutant-equiv-slow`, 4,134 partitions) took 1,935 s of processor time, so it is not in `make ci`. The other three equivalent mutants are proved in CI |
| Registered copies written as one vector can be merged | Yosys merged the bits of a copy vector with equal inputs into one flop in atq_rsq, where each copy now has its own always block. The slot-phase copies of atq_plane and atq_pmon are still written as vectors, and whether synthesis keeps them apart was not checked |
| The counter high word, 64-bit wrap and sideband count saturation are not exercised | they need about 2^32 events |

## Documents

The interface specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. The register header for software
is `sw/atq_regs.h`.
