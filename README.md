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
| Segmentation, 1,024-cell SECDED ingress buffer, 64 linked-list VOQs, admission with every drop reason counted, reset thresholds that keep one egress to a quarter of the buffer, a protected cell counted as queued until its first copy is taken | built |
| Cyclic-reservation-interval scheduler with class WRR, search depth, split credits, held quota increases, weighted allowances, and a tau change accepted only while the tables are empty | built |
| Pair grants and replica picks for protected cells, two credits per pair, outstanding pair-send limit | built |
| Cell header, CRC-32, SECDED sideband, plane choice by inlet queue length, error injector | built |
| Original and replica on the two planes, twin records (16 per ingress) with a record timer taken from AGING so that no copy outlives its record, second-copy cancel rule after a quarantine | built |
| Two baseline planes of 2x2 elements with per-output offers, RCES contention with roles and distances, aging, lag drop | built |
| Outlet CRC and sideband checks, windowed error counts, quarantine, failover and re-admission | built |
| Resequencing over a 1,024-cell SECDED egress buffer, twin elimination, stale copies decided by sequence number, late-cell drop, gap recovery after a loss, a window move past a lost cell that skips only the numbers below the new window, and a second forcing cell that moves the target | built |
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
| `make measure` | the full-length measurement runs of the stated targets; `MEASURE_SEEDS` and `MEASURE_ARGS` (for example `+exponential_gaps`) select seeds and options | no |
| `make coverage` | line and branch coverage per unit and the cover points of the unit testbenches and the 8-port CI set | yes, through `make ci` |
| `make formal` | SymbiYosys proofs at 4 ports (`formal/`) | yes |
| `make model` | Murphi models of the egress ordering protocol (`model/`, needs `rumur`) | no |
| `make synth` | OpenROAD synthesis and pre-placement timing on IHP SG13G2 (`syn/`) | no |
| `make pnr` | OpenROAD layout of `PNR_RUNS` to routed sign-off timing at the slow and fast corners, one row per run from `make pnr-report` | no |
| `make gate-test`, `make gate-reset` | the synthesized atq_egs netlist in the egress smoke test (Verilator), and the atq_egs and atq_flush netlists leaving reset from unknown state (Icarus) | no |
| `make synth-stat` | word-level and quickly mapped Yosys statistics of one module, for the area account | no |
| `make sched-probe` | the reference model's scheduler under the `m_latency` traffic at model speed, with timing models of the other steps, printing each step of the latency budget (architecture 4.5); `PROBE_ARGS` selects the case | no |
| `make gate-top`, `make gate-top-reset` | the synthesized 4-port atq_top netlist in tb_top (`smoke`, Verilator), and leaving reset from unknown state (Icarus); both need the netlist of `make synth SYNTH_RUNS=atq_top_4 SYNTH_BARE=atq_top_4` | no |

A cold run of `.ci/run` on this release's last RTL commit (clean clone, empty
HOME, empty compiler cache) on eight cores took 1,495 s wall and 8,170 s of
processor time, with 127 passed and 0 failed. A synthesis and other runs
were using the same cores at the time. Half the processor time, about 68
minutes, estimates a run on two idle cores, and no complete cold run on two
cores was made (verification plan, section 2).

A test listed in `dv/top/known_failures.txt` is reported as KNOWN, and does
not fail `make test`, only when every failure line of its log matches the
patterns listed with it. Any other failure, a time-out or a crash fails. The
mutant rows are deliberate test bugs, each applied to a copy of the RTL, never
to the product. A surviving mutant fails `make mutants` unless
`dv/mutants/equivalent.tsv` names its equivalence proof or
`dv/mutants/waived.tsv` (at most two rows, none today) gives its argument.
The unit and 8-port line and branch coverage, the proofs and the mutant
history are in the verification plan (sections 6, 7 and 9).

`make pnr` lays out the 16-port build unit by unit. The units of about
11,000 cells (atq_egs, atq_flush) are laid out whole at 16 ports and the
larger units at 4 ports, the smallest size that elaborates. The 8-port build
is not laid out whole (see Known issues).

## Measured results

The targets are measured by `make measure` on the 16-port build, seed 1, at
each test's full length, with replication on. The last column gives the RTL
of each figure. The runs of this release were made before the replica count
of atq_rsv was delayed by one cycle, which changes no grant in the atq_rsv
unit testbench.

| Target | Requirement | Measured | Make target | RTL |
|---|---|---|---|---|
| Delivered fraction, uniform, 512-byte packets, 85 % load, 20 % protected | at least 99.5 %, no fabric drop | 100 % (8,410 of 8,410 packets), no fabric drop: met | `make measure` (`m_load85`) | this release |
| Protected-cell latency, 99.9th percentile, 80 % load | at most 320 cycles | 1,272 to 1,369 cycles (medians 304 and 305) over a 600,000-cycle window, with exponential idle gaps, on seeds 201 to 204; the 12,000-cycle window of the default run rests on one or two packets and gives 818 to 2,556 on seeds 1 to 48 (908 to 1,898 with uniform gaps): missed | `make measure MEASURE_TESTS=m_latency MEASURE_SEEDS="201 202 203 204" MEASURE_ARGS="+exponential_gaps +cycles=1000000 +max_cycles=1300000"` | before the known-loss count, which acts only after a lost cell |
| Hot spot, 60 % load, half to one egress, equal weights | at least 99 % to cold egresses, share within 5 % of weight | cold egresses 100 %: met. Worst share 0.61 % from its weight: met. All 28,459 undelivered packets are VOQ-threshold drops for the hot egress, and the counter check passes | `make measure` (`m_hotspot`) | this release |
| Hot spot with unequal weights (IN_WEIGHT 1, 2, 3, 4 repeated, OTHER quotas from the rule of interface 6.4) | at least 99 % to cold egresses, share within 5 % of weight | cold egresses 100 %: met. Worst share 1.11 % from its weight: met. All 28,174 undelivered packets are VOQ-threshold drops for the hot egress, and the counter check passes | `make measure` (`m_hotspot_weights`) | this release |
| Shares of four senders with IN_WEIGHT 1 to 4 at a hot egress, on the rule's quotas | share within 5 % of weight | worst 4.44 % at 16 ports and 0.37 % at 8 ports: met | `make test-top` (`share_weights`) | this release |
| One plane quarantined by CRC errors at 70 % load | no protected loss, duplicate or misorder | met: 22,424 protected cells delivered once and in order while each plane in turn was quarantined and re-admitted, and 17 of 13,937 unprotected packets lost with 17 failed outlet checks | `make measure` (`m_failover`) | this release |
| Single-flow throughput, 1,536-byte packets | no target | 65.3 % of line rate at the default quota (36), 100 % at the line-rate quota of interface 6.4 (60). Every odd ingress reached line rate at 52 and above, and 50 gave 98.8 % | `make measure` (`m_single`, pair and quota by `MEASURE_ARGS`) | before the gap sent alone |
| Sequence number wrap during a gap timeout | later packets in order | met: 2,760 of 2,761 packets delivered in order and the packet with the corrupted cell lost, in 270,776 cycles | `make measure` (`seq_wrap`) | this release |

## Synthesis

`make synth` runs the OpenROAD flow for IHP SG13G2 through synthesis and the
pre-placement timing estimate at 80 MHz (12.5 ns) on the slow corner (1.08
V), with every cell and counter RAM mapped to the PDK's SRAM macros. Each of
the eleven units is synthesized and timed alone at 16 ports, and its slack
is the estimate after the flow's buffering step. The whole 8-port switch is
synthesized with its units kept and timed unit by unit (`syn/unit_timing.sh`).
Every unit instance of its netlist is timed in its own run and written as a
timing model, and OpenSTA then times the top level with all models in place,
so that a path between units is timed through both. The slack of the whole
switch is the lower of that assembled figure and the worst path between
registers inside each unit, which the models leave out. A run fails on a
missing or unparsed report and on a negative estimated slack, and
`syn/report.sh` lists the failing paths under the line of the run.

The runs take one job per processor that `nproc` reports and at most one per
3 GiB of memory available at the start, and the unit timing of the whole
switch shares those job slots. The whole 16-port switch is timed by `make
synth SYNTH_WHOLE=atq_top_16`. It is left out of the default because the
timing model of atq_twin alone took 3,057 s at 8 ports, and the 16-port unit
is three times that size. Method, module-level figures and the area account
are in section 10 of the verification plan.

The following table lists the runs of `make synth` under the shipped SDC.
"Final" rows were run on the RTL of this release, from a clean checkout
with three jobs on a shared machine, except that the run had the atq_rasm
changes before the last one (atq_rasm itself did not finish). The run was
stopped before its other units and the unit timing of the whole switch
had finished. Rows marked earlier were measured on older RTL or under an
earlier SDC.

| Run | Cells | Flops | Macros | Area (um2) | Estimated worst slack (ns) | Worst path | Wall time, peak | Make target | RTL |
|---|---|---|---|---|---|---|---|---|---|
| atq_plane, 16 ports | 717,165 | 177,870 | 0 | 15,280,719 | +0.16 | `s_valid[2]` input to the `plane_empty` output | 7,141 s, 5.4 GB | `make synth` | final |
| atq_rsv, 16 ports | 456,616 | 29,146 | 0 | 5,954,925 | -1.39, fails | `credit_valid[0]` input to the applied quota registers of `g_egress[0].u_egress`, depth 15 | 7,057 s, 3.3 GB | `make synth` | final |
| atq_rsq, 16 ports | 220,599 | 12,748 | 18 | 6,412,366 | +0.71 | information RAM macro to the `rel_bytes[0]` output | 1,498 s, 1.1 GB | `make synth` | final |
| atq_csr, 16 ports | 170,219 | 16,925 | 2 | 2,812,523 | -0.44, fails | quota register to the `s_apb_pslverr` output (`s_apb_paddr` to `flush_req` -0.26) | 716 s, 0.9 GB | `make synth` | final |
| atq_pmon, 16 ports | 130,039 | 2,950 | 0 | 1,384,721 | +0.91 | link 4 check register to the `ev[189]` output | 736 s, 0.6 GB | `make synth` | final |
| atq_twin, atq_ing, atq_rasm, atq_dc, atq_egs, atq_flush, 16 ports | | | | | not finished | | | `make synth` | final |
| atq_top, 8 ports, whole | 3,983,722 | 452,814 | 258 | 121,276,822 | unit timing not finished on the final RTL. On 0c90aec: -1.66 assembled, -0.03 inside atq_rsq, fails | atq_csr register to the `s_apb_pslverr` output; `s_apb_psel` to `s_apb_pready` -1.37; atq_ing to `s_axis_tready` -1.28; every path between units passes (+1.19) | netlist 5,213 s, 2.3 GB; unit timing on 0c90aec 5,880 s on two jobs, 2.6 GB | `make synth` (netlist), `make synth-units` (timing on 0c90aec) | final netlist; timing earlier (0c90aec) |
| atq_rasm, 8 ports | 37,865 | not reported | 2 | not reported | 1.09 alone; 1.12 in place in the whole 8-port build (was -1.25) | discard context register to the first-cell register of a walk entry | | `make synth` | earlier, earlier SDC |
| atq_rsq, 8 ports | 135,213 | 8,242 | 16 | 5,460,051 | 0.08 | `flush_active` input to the `gap_valid` output | | `make synth` | earlier |
| atq_rsv, 8 ports | 112,795 | 7,800 | 0 | 1,472,336 | 2.21 | credit return source to the applied quota register | | `make synth` | earlier, earlier SDC |
| atq_se, one element of a 16-port plane | 22,360 | 5,559 | 0 | 476,613 | 4.04 | queue send place through the oldest-cell search to the contention counter | | `make synth` | earlier, earlier SDC |
| atq_twin, 16 ports | 360,662 | 21,309 | 0 | 5,785,581 | 3.46 with the modules in place, 2.40 whole | outlet check input to the original flag of a record | | `make synth-units`, `make synth` | earlier, earlier SDC |
| atq_top, 16 ports, whole | 9,561,851 | 1,074,353 | 514 | 265,259,045 | -2.73 with the units in place | atq_csr register to the `s_apb_pslverr` output; atq_dc `tw_take_valid` to atq_twin (-2.10) | netlist 3,715 s, 3.1 GB | `make synth SYNTH_WHOLE=atq_top_16`, `make synth-units` | earlier, split port budgets before the table of late interfaces |

The earlier SDC gave 2.5 ns of every port path to the neighbour on both
sides, so the budgets of two units did not compose. The shipped SDC splits
each unit boundary into 2.0 ns for the sender, 0.5 ns of wire and the rest
for the receiver, and states a later time for each interface whose sender
output comes from a RAM macro or an input of the same cycle (design review
DR-42). Every unit was timed against it with the estimate of `make synth`
(`syn/timing.tcl` against the shipped SDC), at 4 ports and, for the four
units shown, at 16 ports.

| Run | Worst slack, shipped SDC (ns) | Worst path | RTL |
|---|---|---|---|
| atq_egs, 16 ports | +0.21 | `rsq_credit_valid` input to the `rsq_credit_ready` output | this release |
| atq_flush, 16 ports | +1.17 | `egr_flush_idle` input to the `flush_restore_early` output | this release |
| atq_rasm, 16 ports | -0.02 | `flush_active` input to a walk entry register (the `free_addr` output, at its stated 8.4 ns, has +0.08) | before the final RTL |
| atq_rasm, 4 ports | +0.08 | link RAM macro output to the `free_addr` output | before the final RTL |
| atq_rsq, 16 ports | +0.08 | `free_valid` input, at its stated 8.9 ns, to the free ring count (register to register +0.75) | this release |
| atq_rsq, 4 ports | -0.06 | `free_valid` input, at its stated 8.9 ns, to the free ring count (register to register +0.84) | this release |
| atq_rsv, 4 ports | +0.03 | quota used register to the `quota_full` output, which the top level leaves open | before the final RTL |
| atq_ing, 4 ports | +0.29 | VOQ flush count register to the event output | before the final RTL |
| atq_dc, 4 ports | +0.37 | `tw_query_failed` input, at its stated 10.0 ns, to a twin busy register | this release |
| atq_plane, 4 ports | +0.45 | stage 1 queue register to the `m_data` output | this release |
| atq_pmon, 4 ports | +1.02 | | this release |
| atq_twin, 4 ports | +0.23 | `tw_take_valid` input, at its stated 8.0 ns, to a record register | this release |
| atq_csr, 4 ports | +0.50 | | this release |

## Layout

`make pnr` runs the flow from `syn/config.mk` and `syn/atq.sdc` through
routing, and `syn/signoff.tcl` reads the routed design with its parasitics
and the shipped SDC at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
corners. A run passes with every net routed, no router DRC violation, no
negative setup or hold slack at either corner, separate minimum and maximum
delays on every port, and a sign-off SDC equal to the shipped one
(`make pnr-report` prints its checksum). A run that stops before its final
report fails. `make pnr-signoff` times a finished routed run again against
the SDC of the checkout.

The 8-port build is not laid out whole (see the known issues). The 16-port
build is laid out unit by unit from the one config and SDC. atq_egs and
atq_flush are laid out at 16 ports, and every other unit at 4 ports, the
smallest size that elaborates. The runs start longest first, and the number
of runs side by side and their threads follow `nproc` and the memory
available (4 runs of 2 threads on 8 processors and 24 GiB).

Global routing takes the flow's default layer adjustment of 50 % on every
layer, in place of the 5 % of the IHP platform's script, which left detailed
routing with 15,000 to 24,000 Metal2 violations. The standard cell rails
end at the core edge, because their via stacks to the core ring left stuck
Metal3 spacing violations beside the edge pins.

The following table lists the layout runs of this release. Each row was
measured by `make pnr`, and the last column gives the SDC of its sign-off.

| Run | Cells | Area (um2) | Utilization | Setup slack, slow / fast (ns) | Hold slack, slow / fast (ns) | DRC | Result | RTL | Constraints |
|---|---|---|---|---|---|---|---|---|---|
| atq_dc, 4 ports | 70,685 after synthesis, 47,035 final | 834,539 | 32.6 % | +0.062 / +1.046 | +0.356 / +0.089 | 0 | pass, 2.55 h, 2.7 GB | this release (atq_dc unchanged) | shipped SDC, timed again by `make pnr-signoff` |
| atq_pmon, 4 ports | 18,883 | 254,470 | 42.1 % | +0.108 / +1.080 | +0.366 / +0.004 | 0 | pass, 1.04 h, 1.3 GB | this release (atq_pmon unchanged) | shipped SDC, timed again by `make pnr-signoff` |
| atq_se, one element of the 16-port plane | 33,275 | 613,040 | 51.6 % | -3.204 / -1.725 | +0.326 / +0.019 | 0 | fail: the `s1_sb` input to the `sb_unc` output in one cycle | this release | shipped SDC |
| atq_rsv, 4 ports | about 33,000 | 396,416 at global routing | 42 % | +0.03 estimated after clock tree | | 2,077 at 80 % of the fourth detailed-routing pass | not finished, stopped | this release | |
| atq_ing, 4 ports | 147,246 after synthesis | | 36 % | -2.135 after clock tree | -0.262 after repair | | not finished, stopped after clock tree | before the flush mask move | |
| atq_plane, 4 ports | 89,382 after synthesis | | 42 % | | | | not finished, stopped in global placement | this release | |
| atq_rsq, 4 ports | 92,662 after synthesis | | | | | | not finished, in global placement after three hours | this release | |
| atq_rasm, 4 ports | 29,420 after synthesis | | | | | 109 in a later detailed-routing pass | not finished when this table was written | this release | |
| atq_twin, 4 ports | | | | | | 17,483 in the first detailed-routing pass | not finished | this release | |
| atq_csr, 4 ports | | | | | | | not finished, in detailed routing | this release (atq_csr unchanged) | |
| atq_egs, 16 ports | 14,060 | 216,590 | 46.1 % | 0.106 / 0.494 | 0.363 / 0.091 | 0 | pass on the previous release; the run with this release's flow settings had 1,383 violations in its first detailed-routing pass and did not finish | this release (atq_egs unchanged) | previous flow settings and SDC |
| atq_flush, 16 ports | 11,438 | 137,463 | 39.9 % | 0.177 / 1.096 | 0.377 / 0.073 | 0 | pass on the previous release; the run with this release's flow settings had 5,399 violations in its first detailed-routing pass and did not finish | this release (atq_flush unchanged) | previous flow settings and SDC |

The atq_dc and atq_pmon runs were routed under the SDC before this release
removed the late rows of `voq_pending` and of the free return, which name
neither unit, and `make pnr-signoff` then timed both routed designs against
the shipped SDC with the figures above.

## Known issues

| Item | Reason |
|---|---|
| Protected latency misses its target | the 99.9th percentile is several times the 320 cycles of the target (measured results above). The scheduler probe (`make sched-probe`) puts the tail in the wait for the allowance reload and then the table count at the cap (architecture 4.6). A protected-class rule was tried twice. The second trial, with the fixes of design review R1-1 to R1-3, gives at best 603 to 652 cycles in the probe, which reads low against the switch, so the shipped rule is unchanged (architecture 4.7) |
| Weighted shares at 16 ports need the quota rule | `share_weights_reset` gives 0.1344, 0.2622, 0.2956 and 0.3078 for IN_WEIGHT 1 to 4 on the reset quotas (16 ports, seed 1), which are the rule's quotas for equal weights only. On the quotas of the rule of interface 6.4, `share_weights` passes with a worst deviation of 4.44 % at 16 ports on seed 1, close to the 5 % limit. In `m_hotspot_weights` the shares of classes 1 to 3 taken alone depart from the weights by up to 35 % (design review R3-1) |
| The grant wait bound covers one VOQ per sender | the bound of interface 6.3 holds for senders that each offer one VOQ to the congested egress, keep credit and stay within the pair-send limit. At tau = N/2 on two planes the limit is reached often, and those waits (at most 116 slots at 16 ports, `make unit NAME=rsv`) are printed but not covered by the bound (design review DR-38, DR-39) |
| `make synth` fails | on this release the plain target fails on two unit runs and did not finish the others on a shared machine (Synthesis above). atq_rsv at 16 ports misses by 1.39 ns, from the `credit_valid` input at its stated 6.5 ns through the raise test to an applied quota register, after the `quota_full` output was registered from the next counts (the step before gave -0.75 ns). atq_csr at 16 ports misses by 0.44 ns, from a quota register to the `s_apb_pslverr` output. atq_rasm at 16 ports misses by 0.04 ns from its read wait register to the `rd_req` output (`make synth SYNTH_RUNS=atq_rasm_16`, 0.02 ns before this release). The runs of atq_twin, atq_ing, atq_dc, atq_egs and atq_flush at 16 ports and the unit timing of the whole switch were not finished on this release |
| The whole switch misses timing at its ports | the whole 8-port switch timed with its unit models (`make synth`, on the RTL before this release's timing changes) gives -1.66 ns from an atq_csr register to the `s_apb_pslverr` output, -1.37 ns from `s_apb_psel` to `s_apb_pready`, -1.28 ns from atq_ing to each `s_axis_tready` output and -0.03 ns inside atq_rsq_flow. Every path between units passes (+1.19 ns). The SDC states these switch outputs late only in the runs of their own units (4.0 and 6.5 ns), and at the top level they take the ordinary 2.0 ns output budget. The whole 16-port switch (`make synth SYNTH_WHOLE=atq_top_16`) is not in the default run, because its unit timing alone did not fit a working day here, and it gave -2.73 ns on an earlier release |
| `make pnr` fails | atq_dc and atq_pmon at 4 ports pass on this release, and atq_egs and atq_flush at 16 ports passed on the previous release only. No other unit has a passing layout (Layout above). atq_plane at 4 ports (89,382 cells) was stopped in global placement, and its element alone (atq_se, the unit-by-unit fallback) routes cleanly but misses setup by 3.20 ns, because the `sb_cor`, `sb_unc` and `empty` outputs are decoded from inputs in the same cycle. atq_ing at 4 ports keeps 147,246 cells, because atq_ing_voq sizes its VOQ state for 64 VOQs at every port count, and it reached -2.14 ns after the clock tree from the cell RAM macro output through the SECDED decode. atq_rsv, atq_twin, atq_rsq, atq_rasm and atq_csr at 4 ports did not finish routing in the time given, nor did atq_egs and atq_flush at 16 ports with this release's flow settings |
| `flush_long` fails on the 16-port build | egress 10 sent no packet after one of its ten flushes during reassembly (`make ci`, seed 1), while every packet of the other egresses was delivered. The test passes on 8 ports. It was first run on 16 ports on the RTL of this release, so it is not known whether the earlier RTL fails too, and the cause was not found. A stalled egress after a flush would be a release blocker |
| The 8-port build is not laid out whole | its synthesis gives about 3.7 million cells and 258 SRAM macros, far past what routes in a working day here (about 30,000 cells an hour), so it is laid out unit by unit, a miss of the requirement |
| The whole-switch netlist has not run a top-level test | `make gate-top-reset` passed on the 4-port netlist of an earlier release, and `make gate-top` exceeded 12 GB in Verilator reading it |
| A record leaked by a copy lost with no identity is held up to two timer periods | at the reset AGING of 16 that is 66 ms on 16 ports and 4.1 ms on 8 (interface 7.5). A link that corrupts both CRC and sideband can leak all 16 records of one ingress before its plane is quarantined (design review R2-11, not fixed) |
| A loss of unknown identity can leave an open packet waiting | such a cell names no flow and returns no credit (interface 7.3, 8.1), so no gap is sent alone for it. The open packet of its flow waits for a timed gap of that flow or an egress flush, a pair at the OTHER quota of 24 passes no 1,536-byte packet until a flush, and a timed gap that skips its number can leave a later known loss of the same flow without its gap sent alone (design review R5-10, DR-51) |
| A window move can skip a slow good cell | when a later cell of the flow was lost and its credit returned, a cell one window ahead can arrive before a slow earlier cell, and the move makes that cell late, so its packet is lost although none of its cells was (interface 8.1, design review DR-49, not fixed) |
| The send schedule misreads a lag of 32,768 slots | atq_rsv takes its lag behind the slot count from the sign of a 16-bit difference, so a read pointer stopped for 32,768 slots or more, which a held twin record allows (R2-11), lets grants resume while it is behind and stops the ingress for up to 32,768 more slots. No cell is lost (design review DR-52, not fixed) |
| A gap can come later than GAP_AGE slots plus 8N cycles | the bound covers the scan and one round of the pick, and a forced release of another flow can hold the pick to about 14N cycles. Found by reading, not shown by a run (design review DR-53, not fixed) |
| A very slow cell can be taken for a new number | sequence distances are 16 bits, so a cell skipped by a timed gap that arrives after its flow has advanced 32,768 numbers is delivered in place of a new one. It needs a plane delay of 26,215 slots, which the residence bound allows from AGING 8 on 16 ports and 18 on 8. Found by reading, not shown by a run (design review DR-54, not fixed) |
| A shaper BURST or RATE of zero stops the port | the register table states no range and zero is accepted (design review DR-55, not fixed) |
| Flows stay armed after a failure of unknown identity | it adds one to the lost count of every flow of every egress, which only a timed gap of each flow takes off, so a timed gap can skip a slow cell whenever the fabric delay difference exceeds GAP_AGE, which the plane residence bound allows at AGING 10 or more on 16 ports. The gap sent alone is not affected (design review DR-50, not fixed) |
| The atq_rsq unit case `saturated_give_back` fails | it runs with `make unit NAME=rsq ARGS=+known_issues` and holds SEQ_WINDOW + 1 cells of one flow at once, one more than the credits of a flow allow, so the known-loss count, which stops at zero, rises again at a late cell and a gap sent alone discards a good packet. The switch cannot produce the input (verification plan, rsq unit cases) |
| `loss_rounds` fails on seed 5 of the 16-port build | the reference model and the RTL disagree, and the RTL is within the rule: a cell that could move the window arrives inside the window of a timed gap (GAP_AGE to GAP_AGE plus 8N cycles), the RTL declares the gap first, and its restarted timer declares the next gap before the earliest time the model allows, because the model restarts the timer at the arrival. The model must widen the restart to the earliest gap time. Seeds 1 to 4 at 16 ports and 1 to 5 at 8 ports pass, and `make ci` runs seed 1 (`build/top16/sim +test=loss_rounds +seed=5`) |
| Open review findings on the egress | the lost count after a window move (R2-1), a move onto a held number (R2-2), a loss with no identity and the lost count (R2-3), a stale copy updating a reused record (R2-5), a third forcing cell onto a parked position (R2-6), a stale duplicate after a sequence wrap (R2-7) and the count of stale copies (R2-8) are open, each with its proposed fix in the design review |
| A good cell can be dropped ahead of the window | a forcing cell of another flow while the park store is taken, or a cell whose window position is taken twice, which needs more than SEQ_WINDOW lost cells in its flow. Both count in RSQ_LATE (interface 8.1) |
| Admission thresholds are not checked against each other | a setting can let one stalled egress take the class space of the others (design review R1-4) |
| `out_flush` failed on two intermediate builds | at seed 1 on 8 ports, ingress 4 dropped a class 2 packet for the VOQ threshold that the model's bound rules out, on two builds whose RTL differed from this release only in the record timer and the scheduler idle bit. It passes on this release (`make test-top`), and the cause was not found |
| `twin_exhaust` fails on both builds | no send waits for a twin record under congestion alone. The wait is reached at top level by `twin_unid`, through copies lost with no identity |
| An ingress flush of a partly granted packet completes only when that packet's last cell is granted | the packets behind it are discarded then, so a held egress also holds the flush |
| Cells carrying 48 bytes or fewer leave idle cycles on the egress port | cells are read at most once per four cycles |
| A gap is declared up to 8N cycles after GAP_AGE | the gap timers are visited one flow per cycle |
| Ingress and egress ECC events count cells, not words | one event per cycle per counter |
| LAG_DROP can lag its drops by up to 16 cycles | several copies of one ingress can be dropped in one cycle |
| The resequencer no-repeat proof is bounded at 20 cycles | closing it by induction needs invariants over the verdict, lookup and arrival registers and the park store. The place proof closes by induction |
| Mutant M16 is proved outside CI | its eqy proof (`make mutant-equiv-slow`) takes about 1,900 s of processor time |
| The counter high word, 64-bit wrap and sideband count saturation are not exercised | they need about 2^32 events |
| CI on two cores is estimated over its limit of 90 minutes | no complete cold run on two idle cores exists. Half the processor time of the last cold run (`make ci` through `.ci/run`, 15,876 processor seconds on a loaded 8-core machine, 51 minutes wall) is about 132 minutes, over the limit of 90, of which the two runs of `gap_age_top` take about 14. The five edge tests of this release (flush_sweep, flush_long, egress_full, voq_last, apb_b2b) raised the C++ compile of the 8-port testbench from about 520 to 2,814 processor seconds, and of the 16-port one by more, so a cold run is now longer still. The runs are limited by the design's own evaluation speed (verification plan, section 2) |
| `make synth-units` cannot time the atq_twin event decoder alone | the module has no clock or register for the reference pin of the SDC, so the figure of that module (+4.93 ns) was taken with a virtual clock |

## Documents

The interface specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the design review `doc/design_review.rst` and the
verification plan `doc/verification.rst`. The register header for software
is `sw/atq_regs.h`.
