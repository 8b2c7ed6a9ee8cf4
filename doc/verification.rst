==================================
Antequera-SF Verification Plan
==================================

1 Approach
==========

The switch is verified in simulation with Verilator 5.052 against one
transaction-level reference model in C, called over DPI-C. The model and the
top-level tests are written from the interface specification and the top
level's ports, without reference to the RTL bodies. Expected values come from
the model or from an independent implementation in the testbench, never from
the design. Every simulation runs with assertions on, from random initial
state (``+verilator+rand+reset+2``), on fixed seeds, under a cycle watchdog.

Bound SystemVerilog checkers sit on every unit. They hold the handshake,
FIFO and invariant assertions and are compiled into every simulation.

Two testbench probes are bound into the fabric by module name and use only
port names of the fabric links and outlets. The outlet probe, bound into
``atq_pmon``, watches the sidebands of both outlet links of every egress and
counts the slots in which copies of one pair reach both outlets together. The
link flip, bound into every ``atq_se`` and active in the last stage only,
forces chosen sideband and payload bits of one selected cell on an element
input link, so that a flipped sideband is seen by exactly one element before
the outlet check.

The latency probe is placed in ``tb_top`` and reads the switch by
hierarchical names. For every protected cell it records the cycle of each
step: first beat in, admission, the original and replica grants, the sends of
both copies, their arrivals at the outlets, release by the resequencer,
release of the last cell of its packet, and first beat out. Grants name a VOQ,
so the k-th grant of a protected VOQ is counted as the grant of its k-th
admitted cell. ``m_latency`` prints ``LATENCY_SPLIT`` lines with the steps of
the median cell and of the 99th percentile cell, the mean of every step over
all cells and over the slowest 0.1 percent, and each of the slowest cells.

At cell level the model predicts, for every flow (ingress, egress, class),
the packets that must arrive, in order and exactly once, and the range of
every counter. Replication does not change the delivered packets. For the
counters it adds the copy rule: every protected cell sent as a pair leaves
one copy at its egress, and its other copy is eliminated (RSQ_ELIM), dropped
for lag (LAG_DROP) or cancelled (TWIN_CANCEL). With both planes in service
and no failed outlet check, the sum of these three counters over all ports
equals the protected cells delivered, and a failed copy takes the place of
one term. Flushes make the pending packets of the flushed port uncertain and
bound the flush counters (34 to 37) by the cells that can be discarded.

The hardest units have testbenches of their own: the common library, the
ingress (``atq_ing``), the resequencer (``atq_rsq``), and the scheduler
(``atq_rsv``) and switch element (``atq_se``), whose testbenches compare the
grants, the send schedule and the contention decisions with the C model
cycle by cycle. The other units carry smoke testbenches written during their
design, with expected values worked out in the testbench.

2 Make targets
==============

The targets that run tests are listed in the following table. ``make ci``
runs every target marked for CI in one pool of job slots and ends with one
``N passed, M failed`` line, in which every test, proof, mutant set,
coverage check, lint step and elaboration has its own verdict. A verdict
that a run did not leave, because its goal never ran (for example behind a
build that was killed), is counted as failed under its own name.

.. list-table:: Test targets
   :header-rows: 1

   * - Target
     - Runs
     - In CI
   * - ``make test``
     - Every unit testbench, then the CI set of top-level tests on the 8-port
       and 16-port builds. It prints one verdict per test and a final
       ``N passed, M failed`` line.
     - yes
   * - ``make lint``
     - The Verible format check of every RTL and testbench file, then
       Verilator ``-Wall`` and slang on both shipped builds.
     - yes
   * - ``make format``
     - ``verible-verilog-format`` with the options of
       ``.verible-format.flags``, in place, on every file that the format
       check reads.
     - no
   * - ``make elab``
     - Yosys with ``read_slang`` on the whole design: no latch, no
       combinational loop, no undriven or multiply driven net.
     - yes
   * - ``make formal``
     - The SymbiYosys proofs of section 6. In CI each proof named in
       ``formal/Makefile`` gives one verdict, and a proof without a PASS
       line fails.
     - yes
   * - ``make mutants``, ``make mutants-top8``
     - Every row of ``dv/mutants/mutants.tsv`` against its unit or 8-port
       test, each on a copy of the tree.
     - yes
   * - ``make mutant-equiv``
     - The eqy proof of the surviving mutant M02 (section 9).
     - yes
   * - ``make mutant-equiv-slow``
     - The eqy proof of the surviving mutant M16 (section 9).
     - no
   * - ``make coverage``
     - The unit testbenches and the 8-port CI set, then the coverage
       report of those runs.
     - yes, through ``make ci``
   * - ``make measure``
     - The long measurement runs of section 4.
     - no
   * - ``make model``
     - The Murphi models of section 7.
     - no

A test that fails stays in the suite as a known issue, listed in
``dv/top/known_failures.txt`` by its verdict name (for example
``top8/twin_exhaust``) with its reason. Under that line, each failure line
that the test prints is given as an extended regular expression on an
indented line of its own. A pattern keeps the figure that its line prints
(for example the latency of ``m_latency``), so a changed figure fails until
the entry and its reason are brought up to date. The failure lines of a log
are those that contain ``ERROR``, ``FAIL``, ``%Error``, ``%Fatal``,
``Assertion failed`` or ``Aborting``, which takes in the testbench errors,
the watchdog, the drain time-out, every assertion and every ``$error`` and
``$fatal``. A listed test is reported as KNOWN, and not counted as failed,
only when its log holds a ``TEST FAILED`` line, every failure line matches
one of its patterns and every pattern matches a failure line. Any other
failure of a listed test is a FAIL, and so is a run that ends by the
wall-clock limit, by a crash or with any exit status other than 0. On the
builds without coverage the testbench ends a failed test with ``$fatal``, so
there the status 1 and the three simulator lines that follow the verdict
line are taken as part of that verdict. A listed test that passes is a PASS.

The unit builds and the 8-port build of the CI set carry Verilator line
coverage, and the 8-port build also carries the cover points of
``dv/top/atq_tb_cover.sv``. Coverage therefore costs no build of its own.
Testbench, checker and model files are left out by
``dv/coverage_exclude.vlt``. Each run writes its data file to
``build/coverage/data``, and ``dv/scripts/coverage_summary.py`` merges the
points of all files by source position, so that a line or branch counts as
hit when any instance, loop iteration or test reached it. Branches are the
block, ``if``, ``else`` and ``case`` points. A unit is a folder under
``rtl/``. The report fails a unit below 90 percent of lines or of branches,
a cover point of the test plan that was never hit, and a test that left no
data. The coverage build ends a failed test with ``$finish``, which writes
its data file, so a listed test leaves one as well and a missing file is
never excused. Coverage verdicts cannot be listed. The functions listed in
``dv/coverage_exclude.txt`` are left out, each with its reason.

A mutant row is applied by ``dv/mutants/apply.py`` to a copy of the tree,
which is built and run with the row's test. The row's text is found with
whitespace ignored, at its line number or else at the place nearest to it,
so that the rows still apply after reformatting. ``dv/mutants/draw.py``
draws new rows with ``shuf``, half of them in control logic, and takes the
fault of each from a fixed list of operators. ``--unit atq_dc`` draws from
the files of one unit alone, with a seed of its own. The table is committed
before a row is run, and later draws only add rows. A row stays in the table
while its logic is in the design. When its line is rewritten, the same fault
is put on the line that now does the same job. A survivor needs a test that
kills it or an equivalence proof by a tool, and at most two rows may be
waived on an argument alone. The rows, their proofs and their history are
given in section 9.

Every model build prints the wall and processor time of its Verilator step
and of its C++ compile. Every test run, lint step, elaboration and mutant
copy prints its own, and ``make ci`` ends with a ``ci:`` line that gives its
wall time and processor time. Processor time
is read from the child times of the calling shell, so it counts every
process that was waited for. The 8-port build that runs the CI set is the
build that carries coverage, and the copies of the top-level mutants start
from it, so there is no separate coverage build.

The generated C++ is compiled at ``-O1``. The unit testbenches named in
``QUICK_UNITS`` (dc_smoke, egress_smoke, flush_smoke and plane_smoke) run
for a few seconds and are compiled at ``-O0``. The plane testbench is the
largest of them. It holds planes of 16, 8 and 4 ports, two element benches
and pair benches at 4 and 8 ports, and Verilator elaborates and inlines each
of the seven with its own parameters, bound checkers and line coverage. Its
model is therefore 186 MB of C++ with 67,848 coverage points, for a run of
about 6 processor seconds at ``-O1``.

``make ci`` starts its goals in the order of ``CI_GOALS``: the 16-port and
8-port builds, the proofs, the unit builds and the two mutant sets, lint and
elaboration, and then the top-level and unit runs, which are short and fill
the last job slots. Within each set the longest runs start first, so that
the last job slots are taken by short ones. These are the top-level tests
of ``LONG_TESTS``, the unit testbenches of ``LONG_UNITS`` and the mutant
rows whose tests are named in ``MUTANT_SLOW`` (twin_smoke, plane_smoke and
rsv_smoke). Note that in the two-core cold runs make started the 16-port
runs only after the unit builds, lint and elaboration that had become
runnable while the 16-port build was made, although they come first in
``CI_GOALS``.
Each mutant set runs at least two copies side by side,
and the C++ compiles of every copy take job slots of the same make. A copy
compiles only the generated files that its mutant changes, because the
compiler cache of the run already holds the others. With functions cut at
about 20,000 statements, M02 changes one and M39 two of the 257 generated
files of the 8-port model. With functions cut at 3,000 statements (below),
2 of the 300 compiles of the M39 copy missed the cache of its 8-port build,
and its C++ took 8 processor seconds against 101 for its Verilator step and
404 for the whole build. The copies of M04 and M44 missed the cache once
each. A copy therefore costs mostly its Verilator step and its run.

The builds and runs that were measured at both optimization levels are
listed in the following table. They were taken in one series of runs, on a cold
build folder and an empty compiler cache, one model at a time with one or
two compile jobs, on 8 cores at a load average from 7 to 23. The C++ figures
include the Verilator runtime files, which are compiled with the same options
at both levels and are shared by the compiler cache between the models of
one CI run.

.. list-table:: Processor seconds of the changed steps
   :header-rows: 1

   * - Step
     - At ``-O1``
     - At ``-O0``
   * - plane_smoke, Verilator and C++
     - 565
     - 447
   * - plane_smoke, run
     - 6
     - 17
   * - egress_smoke, Verilator and C++
     - 68
     - 34
   * - dc_smoke, Verilator and C++
     - 31
     - 23
   * - flush_smoke, Verilator and C++
     - 32
     - 22
   * - ing, Verilator and C++ (kept at ``-O1``)
     - 146
     - 90
   * - ing, run (kept at ``-O1``)
     - 6
     - 23
   * - csr, run (kept at ``-O1``)
     - 2
     - 34

Verilator cuts a generated function at ``CFUNC_SPLIT`` statements (3,000)
instead of about 20,000. Two cold 8-port builds with coverage were made side
by side in the same series, one compile job each, and three tests were run
on each, as listed in the following table.

.. list-table:: Processor seconds of the 8-port build by function size
   :header-rows: 1

   * - Step
     - About 20,000
     - 3,000
   * - Verilator
     - 159
     - 155
   * - C++
     - 473
     - 404
   * - smoke, uniform and regs, runs
     - 3, 6 and 4
     - 3, 6 and 4

Every unit testbench was then built and run with both changes in one cold
``make test-units JOBS=3`` of the same series, at a load average near 17,
and all 13 passed. The builds took the processor seconds of the following
table, against 932 s before for the seven units measured both ways (common,
csr, dc_smoke, egress_smoke, flush_smoke, ing and plane_smoke), which took
414 s after.

.. list-table:: Processor seconds of the unit testbenches with both changes
   :header-rows: 1

   * - Unit
     - Verilator and C++
     - Run
   * - common
     - 13
     - 0
   * - csr
     - 43
     - 1
   * - dc_smoke
     - 20
     - 0
   * - egress_smoke
     - 21
     - 0
   * - flush_smoke
     - 12
     - 0
   * - ing
     - 67
     - 4
   * - pmon_smoke
     - 23
     - 0
   * - plane_smoke
     - 238
     - 7
   * - rsq
     - 77
     - 11
   * - rsv
     - 122
     - 14
   * - rsv_smoke
     - 127
     - 10
   * - se
     - 16
     - 0
   * - twin_smoke
     - 49
     - 0

With functions cut at 3,000 statements, the plane testbench build took 332
processor seconds at ``-O1``, including the Verilator runtime files, and ran
in 2 s. It took 238 s at ``-O0`` in the unit run above, where the runtime
files came from the cache, and ran in 7 s. It stays at ``-O0``, because the
build is made once per run and the testbench is run four times, once in the
CI set and once for each of its three mutant rows.

A cold run of ``.ci/run`` before these changes, on a clean clone with an
empty HOME and an empty compiler cache, took 2,905 s of wall time and 21,462
processor seconds on 8 cores, and gave 105 passed and 0 failed. Its model
builds took about 8,600 processor seconds (top16 3,090, top8 1,673,
plane_smoke 1,151, rsv and rsv_smoke about 400 each) and its runs about
5,400. The first run of the same release had taken 11,063 processor
seconds. The plane testbench build took 1,151 s in the later run and 565 s
in the series of the tables above, about the ratio of the two runs, so
processor time on this shared virtual machine depends on the load of its
host. Figures are therefore compared only within one series of runs.

A cold run is made on a clean clone of the branch, in an environment
emptied by ``env -i`` except for PATH, PDK_ROOT, PDK and FLOW_HOME and with
a new empty HOME, so that the build folder and its compiler cache
(``build/ccache``) start empty. It is held to two cores by ``taskset -c``,
under which ``nproc``, and therefore ``JOBS``, gives 2. The cores are shared
with the other work on the machine, so the share of the two cores that the
run used is read from ``/proc/stat`` and from the child times of the run.

The cold runs are listed in the following table. The two runs of this
release were made partly side by side, at a load average from 12 to 28 on
the 8 cores. The run of commit 4358fe4 was started on cores 4 and 5, which
it shared with other work, and after a few minutes was moved to cores 6 and
7, which no other work used from then on.

.. list-table:: Cold runs of ``.ci/run``
   :header-rows: 1

   * - Run
     - Cores
     - Wall time
     - Processor time
     - Result
   * - Previous release, intermediate commit
     - 2
     - 5,680 s
     - 10,181 s
     - 110 passed, 7 failed
   * - Previous release, last commit
     - 6
     - 1,892 s
     - 9,875 s
     - 116 passed, 0 failed, elaboration failed with no verdict
   * - Commit 64f1974, before the job order
     - 6 and 7
     - stopped after about 3,850 s
     - 2,846 s in its finished steps
     - stopped during the unit builds by a memory guard of the machine, which
       ends that run when less than 1.5 GB is free
   * - Commit 4358fe4, with the job order
     - 4 and 5, then 6 and 7
     - not finished after 4,988 s
     - 6,018 s by then
     - 29 passed and 0 failed by then (16 proofs, 11 unit testbenches, the
       top-level mutant set and the M02 proof). The run then ended with no
       result when the shell that started it ended, before the unit mutant
       set and the top-level runs were done
   * - Final commit of this release
     - 0 to 5
     - 3,253 s
     - 12,266 s
     - 121 passed, 0 failed, while measurements, a layout and a synthesis
       ran on the same cores

The processor seconds of the steps that both runs of this release reached
are listed in the following table.

.. list-table:: Processor seconds of the steps of the cold runs
   :header-rows: 1

   * - Step
     - 64f1974, cores 6 and 7
     - 4358fe4, cores 4 and 5
     - Previous release, 6 cores
   * - top8, Verilator
     - 137
     - 173
     - 133
   * - top8, C++
     - 522
     - 562
     - 423
   * - top16, Verilator
     - 291
     - 346
     - 275
   * - top16, C++
     - 1,001
     - 1,018
     - 808
   * - 16 proofs
     - 820
     - 809
     - 577
   * - common, dc_smoke, egress_smoke and flush_smoke, builds
     - 75
     - 66
     - 87

The runs were profiled with ``perf`` on the 16-port build (late_cell and
twin_unid), the 8-port build (late_cell) and the twin testbench. At 16
ports, 67 to 69 percent of the samples fall in the sequential blocks of the
generated design and 11 to 12 percent in the twin record classes, while the
testbench classes, the DPI model and the coverage code take under 1 percent
each. A run therefore costs the cycles of the design that it simulates,
about 280 cycles per processor second at 16 ports and 1,100 at 8 ports, and
no test was changed. A build without module inlining (``-fno-inline``) cut
the generated C++ of the 8-port model from 219 to 140 MB, but smoke, regs,
uniform and drops ran 9 to 21 percent slower on it. Its C++ took about 630
processor seconds with the testbench coroutine at ``-O0``, against 522 and
562 in the cold runs, so it was not taken. With ``--inline-mult 1`` Verilator
wrote the same code as by default.

The time on two cores of a machine with no other load is about half the
processor time of a run, while make keeps both job slots busy, which the
job order is meant to hold to the end. For the 9,875 processor seconds of the
last run of the previous release that is 82 minutes, and for the 15,876
of the last run of this release, taken on a loaded machine, about 132
minutes, over the limit of 90 minutes. The two runs of gap_age_top, which
must wait 65,535 slots, take 1,636 of those processor seconds. No complete
run on two cores has been made.

3 Features and tests
====================

The features, the tests that cover them and the cover points that count
toward coverage are listed in the following table. The cover points that
can be seen at the switch ports, including counter reads that return a
nonzero value, are collected by ``dv/top/atq_tb_cover.sv``. The others
are inside the units and are not collected. The test names are those
of ``dv/top/tests.txt`` and of the unit testbenches.

.. list-table:: Feature coverage
   :header-rows: 1
   :widths: 22 38 40

   * - Feature
     - Tests
     - Cover points
   * - Segmentation and admission
     - atq_ing unit test; top-level drop-reason test
     - every drop reason; packet of 1, 16, 17, 64, 65, 1536 bytes; 1537
       bytes
   * - Minimum-size packets at line rate
     - atq_ing unit test
     - ``tready`` low for a write-path-full cycle
   * - Reservation tables and ring
     - atq_rsv unit test against the model
     - first reserver equals last reserver's successor; replica pick by the
       first reserver in the table the last reserver filled (directed);
       tau 2 to N-2; search depth 1 and N; two picks in one slot to one VOQ
   * - Credits and quotas
     - atq_rsv unit test; top-level shaped-egress test
     - counter at zero with a pending VOQ; negative counter after a quota
       decrease; held quota increase
   * - Plane choice and send
     - top-level uniform test
     - both planes in one slot; wait on a full inlet
   * - Contention and aging
     - atq_se unit test against the model
     - aging win; full tie; each role pairing; AGING lowered below the
       count of a waiting offer
   * - Outlet check and gap recovery
     - top-level error-injection test, late_window, forced_stream,
       forced_dr26, late_cell, last_lost; atq_rsq unit test
     - gap with cells held; gap with nothing held, sent alone to reassembly
       (last_lost); two losses in one gap age;
       sequence wrap during a gap; window moved by a cell one window ahead;
       forcing cell ahead of the cell below it; late cell after a timed gap
       (``cover_late_cell``)
   * - Reassembly and egress scheduling
     - top-level uniform and shaped tests
     - protected bucket empty; DRR deficit carry; back-to-back packets
   * - Registers and counters
     - atq_csr unit test; top-level register test
     - every PSLVERR cause; W1C with a hardware set in the same cycle;
       64-bit counter carry
   * - Reset
     - top-level reset test; atq_ing unit test
     - reset in mid-packet; AXI4-Stream and APB access in the first cycle
       after reset
   * - Replication and elimination
     - repl, twins_same_cycle, lag_drop, sb_flip
     - copy sum rule; both copies at their outlets in one slot; lag drop
       with the leader held at the egress; single and double sideband flips
   * - Twin records and pair contention
     - twin_exhaust, twin_unid, pair_aging, aging_lower
     - TWIN_WAIT above zero; every record held by a copy of no identity;
       pair wins by aging within the stated bound
   * - Failover of second copies
     - failover, dr14, m_failover
     - first copy failed on the plane then quarantined with its second copy
       unsent; each plane quarantined and re-admitted
   * - Sequence wrap during a gap
     - seq_wrap
     - sole copy lost at sequence number 65,535
   * - Egress and ingress flush, disable
     - out_flush, flush_unid, in_flush_disable, drops, flush_gap,
       flush_sweep, flush_long
     - flush with grants, schedules, planes and wire busy; full quota after
       the flush; credit lost with a cell of no identity and recovered;
       ingress flush with a partly granted packet; ingress disable; flush
       started at each slot phase under line-rate load; cut beat during
       reassembly of full-size packets
   * - Egress buffer full
     - egress_full
     - every place of one egress buffer taken, flushed and refilled; slow
       drain with every packet sent again; drain at line rate
   * - Grants of the last cell of a VOQ
     - voq_last
     - one-cell VOQs granted at both picks of a slot
   * - APB transfer timing
     - apb_b2b
     - back-to-back transfers; wait states of a counter low word; counter
       reads against the port events of their access

4 Measurements
==============

The stated targets are measured by ``make measure`` on the 16-port build.
The measured values and any miss are listed in the README.

.. list-table:: Measured targets
   :header-rows: 1

   * - Target
     - Requirement
   * - Delivered fraction, uniform, 512-byte packets, 85 percent load, 20
       percent protected
     - at least 99.5 percent, no fabric drop
   * - Hot spot, 60 percent load, half to one egress
     - at least 99 percent to the other egresses, each ingress's share of
       the hot egress within 5 percent of its weight
   * - Protected latency at 80 percent uniform load
     - at most 320 cycles at the 99.9th percentile
   * - One plane quarantined by injected CRC errors at 70 percent load
     - no protected packet lost, duplicated or misordered
   * - Single-flow throughput, 1,536-byte packets, at the default quota and
       at the line-rate quota below
     - no requirement, stated for design review DR-05

Each measurement prints ``MEASURE`` lines that name ``make measure``.
The hot spot is measured twice. ``m_hotspot`` runs with equal weights.
``m_hotspot_weights`` sends the same traffic with IN_WEIGHT 1, 2, 3 and 4
repeated over the ingresses at the hot egress and the OTHER quotas of the
quota rule (interface specification, section 6.4), and checks both figures.
Its share counts the bytes of every class and is compared with the
ingress's weight over the sum of the weights. The share of classes 1 to 3
alone is reported beside it, because class 0 is served first while its
token bucket allows.
``m_load85`` and ``m_latency`` run with replication on, which is the normal
state with both planes in service, and also check the copy sum rule.
``m_failover`` reports the unprotected packets lost with the corrupted cells.

``m_latency`` offers 512-byte packets at 80 percent load on every ingress,
20 percent of them protected and each to a uniformly drawn egress, for
20,000 cycles. It samples every protected cell whose packet leaves between
4,000 and 16,000 cycles after the traffic starts, and times each cell from
its first beat in to its first beat out.
The 99.9th percentile rests on the few slowest packets, so it moves with the
seed and with the law of the idle gaps between packets, which the
requirement leaves open. By default each gap is drawn uniformly from zero to
twice its mean. ``MEASURE_ARGS=+exponential_gaps`` draws it from the
exponential law of the same mean instead, which gives Poisson arrivals, and
``+cycles`` sets the length of the traffic, of which the middle three fifths
are sampled. The default window of 12,000 cycles holds about 950 protected
packets, and the cells of one packet leave with nearly the same latency, so
its 99.9th percentile is the latency of the slowest one or two packets. A
window of 600,000 cycles rests the percentile on about 48 packets. The
following table gives the 16-port runs, each made with ``make measure
MEASURE_TESTS=m_latency`` and the seeds and arguments shown.

.. list-table:: Protected-cell latency of m_latency, 16 ports (cycles)
   :header-rows: 1

   * - Gaps
     - Window (cycles)
     - Seeds
     - 99.9th percentile
     - Median of the 99.9th percentiles
     - Medians
     - Cells per run
   * - uniform
     - 12,000
     - 1 to 48
     - 908 to 1,898
     - 1,230
     - 281 to 335
     - 7,224 to 8,224
   * - exponential
     - 12,000
     - 1 to 48
     - 818 to 2,556
     - 1,147
     - 284 to 335
     - 7,344 to 8,136
   * - exponential (``+cycles=200000``)
     - 120,000
     - 101 to 103
     - 1,211, 1,348 and 1,419
     - 1,348
     - 303 to 313
     - 76,656 to 76,984
   * - exponential (``+cycles=1000000 +max_cycles=1300000``)
     - 600,000
     - 201 to 204
     - 1,320, 1,327, 1,272 and 1,369
     - 1,324
     - 304 and 305
     - 382,104 to 385,880

Over 48 seeds of the default window, three exponential and four uniform
runs lie above the largest value of seeds 1 to 8 (1,755), so a range over a
few seeds of that window is no bound. The figure of this release is that of
the 600,000-cycle window, 1,272 to 1,369 cycles, which misses the target of
320 cycles. All runs were made on the RTL before the known-loss count of
interface 8.1, which acts only after a lost cell, and these runs lose none.

``m_single`` offers one class 1 flow of back-to-back 1,536-byte packets,
from ingress 0 to egress 1 unless ``+single_ingress``, ``+single_egress`` or
``+single_class`` say otherwise. It runs first at the default OTHER quota and
then at the line-rate quota of the interface specification (section 6.4),
49 for N = 8 and 60 for N = 16, or at ``+single_quota``. Each leg offers
10,000 cycles of packets and counts the beats out over its middle half. A
quota other than the default is written after the OTHER quota of every
other ingress at that egress is lowered to 24, because at N = 16 the default
quotas of one egress already sum to 1,024. The latency probe matches each
OTHER credit of the flow, in grant order, to its return, and the test prints
the mean and longest hold and the most credits in use over the same half.
``+credit_trace`` prints every pick of the flow with its slot phase and CRI,
every credit return and every packet start.

The credit loop of the interface specification (6.4) takes its slot timing
from section 6 and one figure from these traces. The first beat of a packet
whose port had been idle came 43 cycles after the start of the send slot of
its last cell at N = 8 and 48 at N = 16, which is 5 log2(N) + 28, and one
cycle later when two cells shared that slot. At line rate a credit returned
5 cycles after the first beat of its cell.

The following table gives the runs, each made with ``make measure
MEASURE_TESTS=m_single`` on seed 1, with ``MEASURE_PORTS=8`` for N = 8. The
flow and quota were set with ``MEASURE_ARGS="+single_ingress=i
+single_egress=e +single_quota=q"`` except in the rows marked default. The
hold and the credits in use are those of the leg at the quota given, which
in the default rows is the second leg. Every pair of N = 8 was run, and
every flow from one ingress gave the same figures whatever its egress. At
N = 16 the odd ingresses were run, each to one egress, because only they
reach a CRI of N - 1 with tau = 2. The other 232 pairs of N = 16 were not
run.

.. list-table:: Single flow of 1,536-byte packets, class 1, seed 1
   :header-rows: 1

   * - N
     - Flow (ingress to egress)
     - OTHER quota
     - Fraction of line rate
     - Credit hold, mean and longest (cycles)
     - Most credits in use
   * - 8
     - 0 to 1, default
     - 49
     - 1.000
     - 166.9, 186
     - 47
   * - 8
     - 5 to 3, 7 to 3
     - 44
     - 0.960
     - 181.5, 183
     - 44
   * - 8
     - 0 to 1, 1 to 3, 3 to 0
     - 44
     - 1.000
     - 174.2, 175
     - 44
   * - 8
     - Each of the 56 pairs
     - 45
     - 1.000
     - 173.1 to 178.2, 179
     - 45
   * - 8
     - 5 to 3
     - 48
     - 1.000
     - 170.8, 190
     - 48
   * - 8
     - 1 to 3, 3 to 0, 5 to 3, 7 to 3
     - 49
     - 1.000
     - 170.8 to 170.9, 190
     - 48
   * - 16
     - 0 to 1, default
     - 60
     - 1.000
     - 194.8, 214
     - 54
   * - 16
     - 0 to 1
     - 56
     - 1.000
     - 194.8, 214
     - 54
   * - 16
     - i to i + 5 mod 16, each odd i
     - 64
     - 1.000
     - 202.8 to 203.9, 223
     - 56
   * - 16
     - i to i + 5 mod 16, each odd i
     - 60, 56, 55, 54 and 52
     - 1.000
     - 202.2 to 205.8, 207 to 223
     - 52 to 56
   * - 16
     - 1 to 6, 5 to 10, 9 to 14
     - 51
     - 0.993
     - 203.6, 207
     - 51
   * - 16
     - 13 to 2
     - 51
     - 1.000
     - 202.1, 203
     - 51
   * - 16
     - 1 to 6, 5 to 10, 9 to 14, 13 to 2
     - 50
     - 0.988 to 0.989
     - 200.4 to 200.7, 207
     - 50

The first legs, at the default quota, reached line rate at N = 8 (80) and
0.653 of it at N = 16 (36, flow 0 to 1). Every flow run at a quota of 45
for N = 8 or 52 for N = 16 reached line rate, below the bound of 49 and 60.
In the traces a flow with fewer credits settled at a phase of its packets against
the slot ring in which its loop was shorter, so these runs do not show that
fewer credits than the bound suffice at every phase.

The pair_aging test bounds the latency of each protected one-cell packet,
first beat in to first beat out, behind singles from two busy ingresses by
5((N + 3) + 16 + P(AGING + 2) + 2) + 132 cycles: the reservation interval
and pipeline delay, one allowance round of each busy ingress (8 slots
each), AGING + 2 slots at each stage, two slots at the outlet, a class-1
packet of 96 beats already on the wire and 36 cycles of ingress
store-and-forward. With AGING 4 this is 367 cycles on 8 ports and 437 on 16.

5 Test list and status
======================

The tests of ``make test`` and their state at the last run are listed in the
following table. The top-level tests run on the 8-port and 16-port builds
with seed 1.

.. list-table:: Tests in CI
   :header-rows: 1

   * - Test
     - Level
     - State
   * - common
     - SECDED codewords against the code definition with every single and
       double flip, CRC-32, FIFOs of depth 1, 2, 4 and 5, both RAM wrappers,
       the round-robin arbiter, the reset synchronizer and the slot counter
       through its wrap
     - passes
   * - ing
     - ingress admission, drop reasons, line rate, fetches, reset
     - passes
   * - rsq
     - resequencing, gaps with and without held cells, window moves, wrap
       and egress flushes, 44 directed and 4 random runs
     - passes
   * - se
     - switch element against ``ref_se_decide`` each slot, one AGING write
       per segment while cells wait, and AGING lowered from 20 to 1 to 6
       after a waiting replica has lost 10 decisions
     - passes
   * - rsv
     - scheduler against the ``ref_rsv_*`` tables each pick
     - passes, including the directed ring case
   * - csr
     - register block through APB: reset values, masks, rejections, W1C,
       wait states and all 640 counters against a testbench count
     - passes
   * - rsv_smoke, dc_smoke, pmon_smoke, plane_smoke, egress_smoke
     - designer smoke tests with testbench-side expectations
     - pass
   * - twin_smoke, flush_smoke
     - designer unit tests of the twin records and the flush control
     - pass
   * - smoke, regs, counters, reset, crc, plane, gap_hold, shaped, uniform,
       hotspot, drops
     - top level against the C model (``dv/top/tests.txt``)
     - pass on both builds
   * - repl, twins_same_cycle, lag_drop, pair_aging, sb_flip, out_flush,
       flush_unid, in_flush_disable
     - top level against the C model, replication and flushes
     - pass on both builds
   * - failover, dr14
     - top level, failover of second copies
     - pass on both builds
   * - late_window, forced_stream
     - top level, forced window moves after lost cells, against the
       model's resequencer
     - pass on both builds, with the model following the gap timer of the
       interface specification (8.1)
   * - forced_dr26
     - top level, a forcing cell ahead of the cell below it, which is
       kept, against the model's resequencer, with one-cell packets
     - pass on both builds
   * - forced_dr29
     - top level, two flows of one egress move their windows in one slot,
       each with cells held and none below its new expected number, the
       two forcing cells placed in one send slot by the ring arithmetic
     - pass on both builds, the forcing cells meeting in the second round on
       8 ports and the first on 16 ports
   * - forced_dr30
     - top level, a second forcing cell on plane 1 in the slot of a window
       move on plane 0, which is kept, then a timed gap over the other lost
       cell
     - pass on both builds, the second forcing cell kept
   * - stale_pair
     - top level, the twin record tick forced while pairs are in flight,
       so copies reach their outlets stale
     - fails on both builds (known issue, section 8)
   * - aging_worst
     - top level, pairs behind floods of singles at AGING 16, longest plane
       residence of a pair against the record timer
     - pass on both builds, longest residence 180 slots on 8 ports and 234
       on 16 ports
   * - half_sent
     - top level, protected cells whose first copy has left the egress
       before their second copy is taken, against VOQ_THRESH
     - fails on 8 ports (known issue, section 8); passes on 16 ports at
       the ring step 14, where no drop was provoked
   * - late_cell
     - top level, a timed gap skips a slow cell, which arrives late
     - passes on both builds
   * - prot_twin_rate
     - top level, one protected flow at its largest quota with both copies
       of every cell, release rate of a flow on both planes
     - pass on both builds
   * - voq_burst
     - top level, one ingress fills every class VOQ of one egress to its
       threshold while its other destinations run
     - pass on both builds
   * - share_weights
     - top level, IN_WEIGHT 1 to 4 at a hot egress, shares of classes 1 to
       3, with the senders' OTHER quota at SEQ_WINDOW
     - pass on both builds
   * - share_weights_reset
     - the share_weights traffic on the reset quotas
     - passes on 8 ports; fails on 16 ports (known issue, section 8)
   * - drop_order
     - top level, a packet over VOQ_THRESH that finds the buffer full, and a
       packet over both thresholds, with the scheduler stopped
     - pass on both builds
   * - twin_unid
     - top level, every twin record held, then a send waits
     - pass on both builds
   * - twin_exhaust
     - top level, twin record exhaustion by congestion
     - fails on both builds (known issue: no send waits for a record under
       congestion alone)
   * - reset_first_apb
     - top level, APB access held over reset
     - pass on both builds
   * - last_lost
     - top level, the last cell of a two-cell packet lost on plane 1 at an
       OTHER quota of 24, and of a 14-cell packet at the reset quotas, with
       nothing held behind it: RASM_DISC counts the open packet once by the
       end of the gap age, the quota probe finds the whole OTHER quota, and a
       1,536-byte class 3 packet and one-cell packets of classes 1 and 2
       leave within the stated bound, against the model's resequencer
     - fails on both builds (known issue): the open packet is kept when its
       gap timer expires with nothing held, so its credits stall the pair
   * - aging_lower
     - top level, AGING lowered from 20 to each value from 1 to 6 while
       protected copies wait behind singles at two busy egresses: no
       assertion, every packet once and in order, the copy sum exact and no
       lag drop
     - fails on both builds (known issue): the wait-bound assertions of the
       switch-element checkers compare the losses counted under AGING 20
       with the lowered value
   * - flush_sweep
     - top level, 20 egress flushes of one egress while every ingress sends
       at line rate, the starts swept over the five slot phases and
       restarted at once, a few slots later or after the egress resumed:
       other egresses exact and never quiet with packets owed, the cut beat
       and idle wire checked, whole quota after the last flush
     - passes on 8 ports (seed 1, 64 processor seconds); passes on 16 ports (``make ci``, seed 1)
   * - flush_long
     - top level, 10 egress flushes during reassembly of 1,536-byte packets,
       at a swept beat of the wire and slot phase, the sink held over some
       starts: cut beat, idle wire until completion, the egress resumes
     - passes on 8 ports (seed 1, 85 processor seconds); fails on 16 ports
       (``make ci``, seed 1): egress 10 sent no packet after a flush. The
       cause was not found, and the test is listed in the README
   * - egress_full
     - top level, one plane in service and every ingress sends its whole
       quota and 8 cells more per group to a held egress: two flushes that
       each find exactly 1,024 cells at the egress and the extra cells at
       the ingresses, a slow drain with every packet sent again, a drain at
       line rate, and a fill and line-rate drain on two planes
     - passes on 8 ports (seed 1, 103 processor seconds); passes on 16 ports (``make ci``, seed 1)
   * - voq_last
     - top level, short packets to two egresses in two classes per ingress,
       so most grants take the last cell of their VOQ: exact delivery
     - passes on 8 ports (seeds 1 and 2, 27 processor seconds); passes on 16 ports (``make ci``, seed 1)
   * - apb_b2b
     - top level, APB transfers with no idle cycle or one to three between
       them during traffic: exact wait states, every PSLVERR, registers
       against the last write, counter low words against the port events
       before and during the access
     - passes on 8 ports (seed 1, 35 processor seconds); passes on 16 ports (``make ci``, seed 1)
   * - flush_gap
     - top level, eight egress flushes of a hot egress at 50 percent load,
       each written at a seeded point of the gap age after 1 to 3 corrupted
       cells, every second one held over the timer expiry: every flush
       completes, counters within the model's bounds, every certain packet
       once and in order, no assertion
     - fails on 8 ports (known issue): ``a_ready_served`` of the resequencer
       checker fires while a flow waits for its release during a flush;
       passes on 16 ports

The states above come from the first run of ``.ci/run`` on a clean clone of
this release, seed 1, which gave 104 passed and 1 failed. The 8-port set
gave 32 passed with twin_exhaust and forced_dr29 listed, and the 16-port set
30 passed with twin_exhaust, forced_stream, share_weights_reset and
forced_dr29 listed. The failure was ``make mutants``, in which M18 survived.
The atq_rsq unit case settle_skip was added after that run and kills M18
(section 9). The second run of ``.ci/run``, with that case, gave 105 passed
and 0 failed with the same listed tests.

The states of last_lost, aging_lower and flush_gap come from ``make
test-top`` runs of those three tests alone (seed 1) on the RTL and checkers
of this release, not from ``.ci/run``. With the assertions
``a_wait_bound`` and ``a_ready_served`` turned off in a copy of the
checkers, aging_lower and flush_gap passed on 8 ports, and aging_lower on 16
ports. last_lost has not passed, because it needs the RTL to discard the
open packet. The bound of last_lost is the testbench's own: 104 source
cycles, 5(26 + 4 + N + 2 + P + 2) cycles for the grants, the reservation
interval, the stages and the outlet, the gap of the class 1 cell (GAP_AGE
slots and 8N cycles), 104 cycles on the wire and 100 cycles of pipelines,
which is 697 cycles on 8 ports and 806 on 16.

The states of forced_stream, forced_dr26, forced_dr29, forced_dr30,
stale_pair, aging_worst and half_sent come from runs of those tests alone (seed 1) after
the model gained the gap timer, not from ``.ci/run``. stale_pair needs the
stale-copy rule of design review DR-32, and its known-issue lines give what
it does on RTL without it.

Three test faults were found and fixed in the previous release. The failover bound
on failed outlet checks did not allow for COUNT of INJ_CTRL passing zero
within one cycle, when every ingress sends on the plane in the same slot.
dr14 read the plane state before its cell had been sent, and its start
offsets covered only four slots, while with tau N-2 the reservation interval
of an ingress repeats every N/2 slots. Once copies of two pairs could enter
the planes in one slot, the drain of failover ended before a packet held
behind a lost one had left at its flow's gap, GAP_AGE slots after its first
cell was held (section 8.1 of the interface specification). The drain now
adds GAP_AGE slots plus 8N cycles to its quiet window while any packet is
pending.

6 Formal proofs
===============

``make formal`` runs SymbiYosys on the harnesses in ``formal/``. Each harness
instantiates one unit as the 4-port build uses it, drives its inputs with
free values within the rules of the interface specification, and holds the
properties as immediate assertions. The same rules are written as
concurrent SVA in the ``atq_formal_*_chk`` checkers of ``dv/checkers/``,
which are bound into the unit tests of the switch element, the plane and
the resequencer and into every top-level test. A proof in prove mode is
unbounded, because k-induction closes with the strengthening invariants of
its harness, which are proved with the properties. Its depth is the
induction length. A proof in bmc mode holds only for the stated number of
cycles after reset. The proofs share the job slots of the calling make, and
each prints one verdict line with its mode, depth and processor time. A
failed or undecided proof fails the target.

The results of the last run are listed in the following table. It was
made on 8 cores shared with other jobs at a load average near 40. The
scheduler credit proofs ran under ``make JOBS=2 formal`` on commit 02c4abc.
The other proofs were run one at a time from the same sby files on commit
8b0325b, which adds the registered one-hot release pick of atq_rsq and the
slot-position copies of atq_se and leaves the scheduler RTL unchanged. The
two M42 proofs were run later from ``formal/Makefile``, two at a time, on
the RTL of commit 134f10a at a load average near 20. The element proofs
were run last from ``formal/Makefile``, two at a time, with the free aging
limit on the RTL of commit 583b29e at a load average near 17. The two M28
proofs were run from ``formal/Makefile``, two
at a time, on the RTL of commit c4504e6 at a load average near 13, and
equiv_M42 and equiv_M42_strength were run again in the same way on that RTL
at a load average near 28, where they passed in 162 and 105 processor
seconds. The four atq_rsq proofs and the two M28 proofs were run again from
``formal/Makefile``, two at a time, on the merge of commit 8b8b350, which
adds the known-loss count to atq_rsq, at a load average near 10. The times
are processor seconds as SymbiYosys reports them, because at that load a
proof took about three times as long in wall-clock time. The proofs need
about 2,480 processor seconds in all, of which the four scheduler credit
proofs take about 1,650.

.. list-table:: Formal proofs at 4 ports
   :header-rows: 1
   :widths: 16 42 11 13 8 10

   * - Proof
     - Properties
     - Mode, depth
     - Engine
     - Result
     - Processor time, s
   * - se_inner, se_last
     - One switch element, inner and last stage, any aging limit, changed
       in any cycle. No cell is lost, a lag drop being the only other exit,
       and each drop frees exactly its own place. A queue holds at most four
       cells, a header enters and leaves only with a place, valid is held
       for the whole slot, and the upstream credit never exceeds the queue
       depth. Every offered cell obeys the wait bound given below.
     - prove, 8
     - smtbmc yices
     - pass
     - 7, 5
   * - plane_count
     - One plane with free routes, contention counters, pair flags, payload
       and sidebands. The cells counted in at the inlets, less those counted
       out at the outlets and by lag drops, equal the cells held. At most 32
       cells are held, and no header enters a full first-stage queue.
     - prove, 2
     - smtbmc yices
     - pass
     - 37
   * - plane_route
     - One plane. Every cell leaves on the outlet of its destination with a
       clean sideband.
     - prove, 1
     - smtbmc yices
     - pass
     - 14
   * - rsv_tables
     - Scheduler with the credit terms free. No table entry counts more
       cells than its cap, and no cap exceeds the planes. The picks of one
       slot stay within the planes in service, and every grant is eligible
       and falls at phase 1 or 3. Replica counts and pair grants match the
       grants, and replica picks fall at phase 1.
     - prove, 2
     - smtbmc yices
     - pass
     - 6
   * - rsv_credits_e0 to rsv_credits_e3
     - Scheduler, one egress each, with the pick free under the grant
       contract that rsv_tables proves. Each credit counter equals its
       applied quota less the credits held by granted cells, plus the
       credits of a grant whose take is pending. Held credits stay within
       the quota and a counter is negative only after a quota cut. An
       egress under flush offers no candidate.
     - prove, 1
     - smtbmc bitwuzla
     - pass
     - 449, 428, 377, 380
   * - rsq_order
     - Resequencer. No sequence number of a flow is released twice.
     - bmc, 20
     - smtbmc bitwuzla
     - pass
     - 303
   * - rsq_place
     - Resequencer. No place of the cell RAM is written while it is in use.
     - prove, 1
     - smtbmc bitwuzla
     - pass
     - 38
   * - rsq_reach
     - Covers for rsq_order. The watched cell is released, a later copy of
       it reaches the outlet after that release, and a forced gap, a window
       slide and a gap sent alone occur.
     - cover, 20
     - smtbmc bitwuzla
     - pass
     - 153
   * - rsq_gap
     - Resequencer. A gap goes out alone only from a pending flow with
       nothing held, a known loss and a release since its last gap alone.
       The known-loss count changes only at its events, and the timer
       restarts at a loss of the flow's own and at a newly lowest held
       cell.
     - prove, 4
     - smtbmc bitwuzla
     - pass
     - 24
   * - rsq_expiry
     - Resequencer. A running gap timer whose age has reached GAP_AGE
       leaves T_RUN within FLOWS cycles, for every GAP_AGE from 1 to 65535
       and across wraps of the slot count.
     - prove, 24
     - smtbmc yices
     - pass
     - 67
   * - equiv_M42
     - Mutant M42 against the original switch element, inner and last
       stage, under the upstream credit rule. Every port of the element and
       of its two queues is equal.
     - prove, 2
     - smtbmc bitwuzla
     - pass
     - 80, 77
   * - equiv_M42_strength
     - The same miter with the place search of the queue inverted. The
       proof fails, and the search from reset finds outputs that differ.
     - prove, 2, then bmc, 25
     - smtbmc bitwuzla
     - pass (not equivalent, cycle 2)
     - 83
   * - equiv_M28
     - Mutant M28 against the original atq_rsq_flow at 4 ports, with every
       register cut. Every output and every next register value is equal.
     - prove, 1
     - smtbmc bitwuzla
     - pass
     - 30
   * - equiv_M28_strength
     - The same miter with the compare of the M28 line inverted. The proof
       fails.
     - prove, 1
     - smtbmc bitwuzla
     - pass (not equivalent)
     - 32

An offered cell loses a decision in which its output has space only while
its count of such losses is below max(AGING, 1) of that decision, because a
count that has reached AGING wins at step 1 against a rival whose counter is
zero. Under a held AGING a cell therefore loses at most max(AGING, 1) such
decisions and wins the next one, and with space at every slot end it leaves
the element within max(AGING, 1) + 1 slots. This is the wait bound of the
switch element. AGING can be written while cells wait. A count reached
under a larger value stays legal after a lowering, and the cell then wins
its next decision with space, so a wait is bounded by the largest AGING in
force during it. The element proofs, ``atq_formal_se_chk`` and
``atq_se_wait_chk`` hold the losses of every offer to max(AGING, 1) of the
decision that made the last of them.

The element proofs take the aging limit free, from 0 to 255. Their stated
assumption is that a nonzero limit changes only to another nonzero value,
in any cycle, and that a zero limit is held from the first cycle after
reset, because the AGING register rejects zero. The simulation checkers
rest on the same assumption. The proofs close by k-induction at depth 8.
Their invariants tie the wait count of every offer to the contention
counter of its cell, so the induction does not depend on the value of the
limit. A copy of the inner harness that takes the bound from the limit of
the current cycle fails a search from reset at cycle 12, where the limit is
lowered below the count of a waiting offer.

The switch element, each of its queues and each place of a queue keep their
own one-hot copy of the slot phase, and a plane keeps one registered copy per
stage. The element and plane harnesses hold every copy equal to the slot
phase. The route proof closes by k-induction at depth 1. Its invariants hold
every queued sideband equal to the codeword of its own destination and pair
flag, as the inlets send it, with a destination that agrees with its element
and its route. Compared with a check for any clean codeword, this fixes the
check bits by five data bits instead of sixteen. The count proof closes at
depth 2. Its harness keeps a second count for every element, which the
element's inputs at a slot start raise and its sends at a slot start and its
lag drops lower. It asserts that this count equals the cells that the
element holds, that the cells held in the next cycle follow from it, and
that in every cycle the change of the plane count equals the sum of the
element changes, so that the solver never regroups the sum over the whole
plane. The payload, sidebands and pair flags are left free in the count
proof, because the count does not depend on them. The per-element terms
have no simulation form.

The resequencer proofs watch one sequence number of one flow, both chosen
freely. Their environment follows sections 7.5 and 8.1 of the interface
specification. Copies of one pair carry the same header, and a good copy is
eliminated once a copy with the same number has passed its outlet check, or
the plane 1 copy when both pass in one cycle. A cell of the watched flow
reaches the outlet only while its number is among the last 8 that its
ingress issued, which stands for the credits in flight. Every header names
this egress and a source below 4, and a cell arrives only while the cell RAM
has a place for it, counting the places freed in the last slot as taken.
Verdicts, sideband identities, the twin answers of other cells, the arming
of every flow, the gap age, the frees of the reassembly and the flush are
free within their own protocols. The proofs keep the 16 flows of 4 ports and
reduce the cell RAM to 8 cells and the held window (SEQ_WINDOW) to 4
numbers. The window is then smaller than the numbers in flight, and the
covers of rsq_reach show that a forced gap, a window slide and a gap sent
alone occur. The cell RAM and the packet-field RAM are cut out, because the
harness follows every written place through the RAM wrapper's write port.

The place proof (rsq_place) closes by k-induction at depth 1. Its
invariants place every cell RAM address in exactly one spot. The spots of
the free list are the fresh addresses, the ring between its pointers, the
ring read in flight and the prefetch queue. The round-robin pointer of the
release pick is one-hot, and its registered one-hot select names the picked
flow. The spots of a place in use are
the held table entries whose held bit is set, the park table entries whose
park bit is set, the two release stages, the released places that the
reassembly has not freed and the discard queue. A held bit of the owner of a
settled forced gap whose park bit is still set names the park table. A place
in use may be in no spot, because a cell stored twice at one window
position overwrites its table entry and that place is never freed, which
the proof allows. The count of places in use plus the lengths of the free
list always equals 8. A returned place reaches the prefetch queue two cycles
after its free unless the queue and the ring read hold three places or
more, so every cell between its verdict and its arrival finds a fresh or
prefetched place. The expected numbers, gap timers, lost counts, ready flags
and forced-gap target are left free in this proof, because a place leaves
the tables only through the release pipeline or a flush whatever their
values. With yices the induction step had not finished after 8 minutes, and
bitwuzla closes it in under a minute. In a copy of the free list whose
prefetch queue never pops, the induction step fails.

The no-repeat proof (rsq_order) stays bounded at 20 cycles, the reset cycle
and almost four slots, in which three slots of verdicts (six cells) reach
the resequencer. Its induction needs, besides the place invariants, terms
that tie the watched cell to the flow state: the copies of the watched
number in the verdict, lookup and arrival registers, the watched places in
the tables and the release pipeline, the expected number and forced-gap
target of the watched flow against the issue counter, and the park table.
These terms were not written. Note that a held cell may outlive a full turn
of the 16-bit sequence space in the free environment, so the watched number
can be issued again while an older copy is still held, and the terms must
cover that state too. The proof leaves the known-loss counts free, which
covers every value that they can take. With the counts kept, the search
took 358 processor seconds, and with them free 262 and 303 in two runs at
about the same load.

The gap proof (rsq_gap) checks the gap timer rule of interface 8.1 and
closes by k-induction at depth 4. A gap goes out alone only from a flow that
is pending with nothing held and no forced release, outside a flush, whose
known-loss count is above zero and which has released a cell since its last
gap alone. The known-loss count of a flow is at most one above its value in
the cycle before, and only after a loss of the flow's own, a dropped cell or
a late cell, saturating at 2^16 - 1. It takes another value only in the
second cycle after a step that skips numbers, the end of a forced release or
a window move of the flow, and after a restore. A pending flow with nothing
held outside a forced release has released a cell since its last gap alone.
An armed flow with held cells and no ready cell has a running or pending
timer, and a timer is idle exactly when its lost count is zero. A loss of
the flow's own while nothing is held, and a held cell below every other held
cell that is not on time, restart the timer at the current slot unless the
flow is left unarmed. The induction needs four further terms: the
lowest-cell flag of an arrival agrees with the held row, the timer scan is
one-hot, the registered pick never names the flow handled in its cycle, and
the plane 0 block at phase 0 names the flow looked up. With them it also
holds the pick, row, block and restore terms of the place proof. The proof
does not check how many numbers come off the count at a skip, which the
pipeline model checks (section 7).

The expiry proof (rsq_expiry) gives the resequencer a free slot count,
zero in reset, that advances by 0 to 65,537 / (FLOWS + 1) slots per cycle,
because the real count takes 327,680 cycles to turn. The real count
advances by 0 or 1 slots per cycle, which is among these steps, and the
phases still come from the slot counter. GAP_AGE is free in every cycle but
never zero. The flow tables other than the timers, the start slots and the
scan are left free, because a timer leaves T_RUN only by an expiry, a stop
or a wait, and every entry into T_RUN writes the start slot. The harness
counts the age of one watched flow's timer in a wide register from its last
start and checks that a running timer whose age has reached GAP_AGE leaves
T_RUN within FLOWS cycles. The 17-bit age stays at or above GAP_AGE for at
least 65,537 slot values, which the largest step cannot cross between two
compares of the flow. The 16-bit age of the RTL before the turn bit
(commit 1492f59) fails the proof, as its window of 65,536 - GAP_AGE values
is crossed at this step for every GAP_AGE above 3,855. The proof runs at 4
ports. At N ports the same argument needs steps of at most 65,537 / (4N + 1)
slots, 1,985 at 8 ports and 1,008 at 16, and the real count steps by at most
one, so the result carries to both builds.

Four faults planted in copies of atq_rsq_flow each fail the induction of
rsq_gap: a pick that sends the gap alone without the known-loss count, a
restart at a newly lowest held cell only from a waiting timer (which also
leaves an armed flow with a held cell waiting), no restart at a loss of the
flow's own, and a late cell that leaves the count unchanged. With the count
left out of both the scan and the pick, the same task in bmc mode finds a
gap alone with a zero count 12 cycles after reset.

The scheduler takes the credits of a grant one cycle after the pick, from
its registered copy of the grant. The credit proofs count those credits as
held from the pick and as pending until the take. Their induction closes
with three further terms of the harness: the pending amount equals the take
that the scheduler holds, the held credits cover it and stay below the sign
bit of the counter, and a take falls at phase 2 or 4 only. A pair grant
holds two credits, and rsv_tables proves that a protected grant is a pair
grant exactly while both planes are in service. The
``atq_formal_rsv_chk`` checker counts held credits from the take, so the
pending terms have no simulation form.

Mutant M42 holds ``free_found`` of ``atq_se_queue`` at 1, so an arrival
always takes a place. It differs from the original only when a header meets
a queue whose four places are all in use, which the upstream credit rule
never allows. eqy cannot take an input rule, so
``dv/mutants/equiv_protocol.sh M42`` proves the equivalence with
SymbiYosys instead. The script applies the row to copies of the element
sources in the build folder, renames the copied modules, and reads the
original and the mutated element into the miter
``dv/mutants/atq_se_miter.sv``, which drives both with the same inputs.
Reset is asserted in the first cycle only. The one input rule is the
credit rule of each input link. Its sender holds four credits after reset,
spends one per header, regains one per credit pulse of its queue, and sends
a header only while it holds a credit. The element checker asserts this
rule at every element input (``a_input_queue_not_over``), and se_inner
proves that an inner element keeps it as a sender (``a_send_with_space``).
At the plane inlets the sender is atq_dc, whose checker asserts the same
rule in simulation only. Data, sidebands, downstream credits, roles,
distances, lag marks and the aging limit are free in every cycle. The cell
storage has no reset, so both copies are assumed to leave reset with equal
contents. The miter asserts that every port of the two elements and of
their four queues is equal from the first cycle after reset. It compares
two copies of the design, so it has no simulation form.

k-induction with bitwuzla closes the proof at depth 2 for an inner and a
last-stage element. Its invariants hold the control state and the storage
of the two copies equal, the phase copies of the original equal to the slot
phase, and, for each queue of the original, the credit count of the
element proofs with its phase and send terms. With yices the induction step
had not finished after 10 minutes. When the proof does not close, the script searches 25 cycles from
reset with the invariants left out, so that it reports a difference only
where an output differs. Two faulty copies check the strength of the miter
under the same rule. With the place search inverted, the outputs differ at
cycle 2, where the first header finds no place (equiv_M42_strength). With
the search limited to places 0 to 2, which differs only when those three
places are in use and place 3 is free, the outputs differ at cycle 17 for
both stage kinds, in 244 processor seconds. The second check is run by hand
with ``dv/mutants/equiv_protocol.sh --fault``. In a copy of the miter
without the credit rule, the search finds M42 not equivalent at cycle 22 of
an inner element, so the proof rests on that rule and the miter reaches a
full queue.

Mutant M28 writes ``>=`` for ``>`` in the saturating subtract of the lost
count in atq_rsq_flow, ``a > b ? a - b : 0``, which gives 0 in both forms
when a equals b. ``dv/mutants/equiv_next.sh`` reads the original and the
mutated module, turns every register into an input for its value and an
output for its next value (``expose -evert-dff``), and builds a miter that
asserts every output of the two copies equal. The miter holds no state, so
the proof covers every register value, reachable or not, and two copies
that agree on it agree from any common start. It suits a mutant that leaves
the registers as they are, and a mutant that changes the state encoding,
such as M16, needs eqy instead. The proof runs at 4 ports (N_PORTS 4), as
the other proofs do. The lost-count logic of one flow is the same at every
port count, and the same run at 8 ports passed in 139 processor seconds with
3.6 GB of memory when run by hand. At 16 ports Yosys had reached 8 GB
while it built the miter, and the run was stopped without a verdict. With the compare of the line inverted the same miter fails
(equiv_M28_strength).

Of the invariants of the requirements, the scheduler proofs cover the table
cap and the plane proofs the loss inside a plane, both without bound.
Delivery exactly once and in order for each flow is shown by the top-level
tests against the reference model. The resequencer proofs cover its
no-repeat part to depth 20 and the use of its cell RAM without bound. The
element proofs cover the wait bound of a cell in a switch element for every
aging limit and every change between nonzero limits, without bound.

7 Murphi models
===============

``make model`` compiles two Murphi models with rumur and runs each under a
time limit of 300 seconds. The message model (``model/atq_msg.m``) holds the
egress ordering protocol with replication, elimination, quarantine and the
gap timers. The pipeline model (``model/atq_rsq_pipe.m``) steps atq_rsq one
clock cycle per rule, with its flow tables, the forced-release register and the
park store.

The pipeline model follows the pipelined atq_rsq over the five phases of a
slot. The cells on both outlet links are chosen at phase 3, both verdicts
come at phase 0, and plane 0's cell is handled at phase 1 and plane 1's at
phase 2. The flow state of a cell is read in the cycle before it is handled,
and a slide, forced gap or settle that the arrival of that cycle makes on
the same flow is forwarded to the lookup. A release step writes the expected
number and the ready flag one cycle later, and every reader takes the
pending values. The numbers that a timed-out gap skips leave the lost and
known-loss counts one cycle after the step. The numbers that a window move,
a step of a forced release or its end skip leave the known-loss count one
cycle later too. The release pick is registered. It leaves alone
the flow handled two cycles on (hard block) and, unless that flow owns the
forced gap, the flow looked up two cycles on (soft block). A release returns
its credit at once, which loses nothing because a send may wait. The timer
scan may find a running flow expired in any cycle, once every cell marked due
at the last start of its timer has been handled. A cell is marked due when a
cell of its flow sent after it had been handled by that start, which stands
for a gap age above the spread of fabric delay within one flow. No time need
have passed, so the model allows earlier expiries than atq_rsq does.

The model follows the forced window move of interface 8.1. Flow 0 has a
quota equal to the held window, so after a loss its next cell can move the
window. The forced release steps at phases 2 to 4, and a parked cell is
placed in the cycle after the step that frees its position. Two outlet
failures are allowed per run, so that a forced release can hold a cell below
its target. To stay within the time limit, flow 1 is sent on plane 0 only,
and the second failure is a failed cell of flow 0 after its first. At a
window of 2 and a quota of 2 no cell can arrive during a forced release, so
the model does not cover that case, nor a second forcing cell or a forcing
cell of another flow while the store is taken. The unit testbench covers them (forced_stream, forced_beyond,
forced_dr27).

The first form of the park store had a fault that the model found. The
owner of a forced gap may be stepped in the lookup cycle of its next cell.
When the parked cells were placed in the cycle before, the next pick was
still let through, released the placed cell and moved the expected number
under the lookup, so the next cell was held at a stale distance and the
ready flag disagreed with the held window. Such a pick is now void. The
trace became the unit test settle_lookup.

Two faults planted in copies of the model were found. Without the soft
block a cell is lost, and without the forwarding of a window slide to the
lookup the ready flag disagrees with the held window.

The model follows the gap timer rules of interface 8.1. Each flow keeps a
lost count, a known-loss count from 0 to 3 (the numbers that can be sent and
not yet passed at this size) and a flag that it has released a cell since
its last gap sent alone. An expiry with a cell held leaves the flow pending
for a timed gap. An expiry with nothing held leaves it pending only while
the known-loss count is above zero and the flag is set, and otherwise
waiting. The pick of a pending flow with nothing held reads the count and
the flag again, sends the gap alone when both hold, clears the flag and
leaves the timer waiting. A failed cell of known flow and a dropped cell
restart the timer in any state while the flow holds nothing, and any loss
starts a stopped or waiting timer. A held cell with no held cell below it
restarts the timer, as every move of the expected number does, and a
restart overrides an expiry of the same cycle.

The model knows which cells were lost with known identity and which skipped
cells are still to arrive, so it checks the rule exactly. The checks are
listed in the following table. During a forced release the numbers below
its target that are not held are still to come off the known-loss count,
and the first two checks take them off first.

.. list-table:: Checks of the gap timer rule in the pipeline model
   :header-rows: 1

   * - Check
     - Form
   * - The known-loss count plus the skipped cells still to arrive is at
       most the number of cells lost with known identity at or above the
       expected number (or the target of a forced release).
     - invariant
   * - The known-loss count is at most the lost count.
     - invariant
   * - A flow pending with nothing held, outside a forced release, has
       released a cell since its last gap sent alone.
     - invariant
   * - A gap sent alone finds a cell lost with known identity at or above
       the expected number.
     - assertion at the pick
   * - A gap sent alone finds its expected cell sent and lost.
     - assertion at the pick
   * - A timed gap skips no cell that is still to arrive.
     - assertion at the step

The scan reads the known-loss count before the numbers that a timed gap
skipped in the cycle before come off, so a flow can be pending with nothing
held and no known loss left. Its pick then sends nothing, which a cover
shows. Further covers show that a gap is sent alone, a timed gap is declared
and a known loss meets a skipped cell still to come. At a window of 2, a
move that skips a cell still to arrive leaves the known-loss count at zero,
so a late cell that arrives while the count is above zero is not reached.

The first check rests on the credits. A move that skips a cell still to
arrive needs, for every such cell, a cell lost with known identity and its
credit returned in the window of the move, so a number given back after the
count stopped at zero is still backed by a known loss. In a copy of the
model with a quota of 3 for flow 0, one above the window, the first check
fails after 288 states. The unit case saturated_give_back holds SEQ_WINDOW +
1 cells of its flow in the planes and the egress at once (cells 1 to
SEQ_WINDOW + 1, of which cells 2 to SEQ_WINDOW - 1 are held), one more than
the credits allow.

Reassembly is left out, so the model checks when a gap is sent alone but not
which packet it discards. Replication is left out too, and with it the
paired copy whose twin can still deliver its cell, which arms no timer.

Six faults planted in copies of the model were found, each in under 5
seconds:

* The known-loss count left out of the scan and the pick, so that every
  flow that has released a cell since its last gap alone sends a gap alone
  at an expiry with nothing held. The known-loss assertion fails after
  3,818 states. With that assertion removed, the check of the expected cell
  fails. A failure of unknown flow arms flow 1 after it has released cell
  0, and the gap goes out alone while cell 1 is still to be sent.
* The known-loss count left out of the pick only. A timed gap skips cell 1
  and releases cell 2, the scan of the next cycle still reads the count of
  cell 1, and the pick sends a gap alone with no known loss left.
* No restart at a newly lowest held cell while the timer runs. A timed gap
  skips a cell still in a plane.
* No restart at a known failure. A gap goes out alone while the expected
  cell is still in plane 1.
* A window move that leaves the known-loss count unchanged. The count
  exceeds the known losses.
* A restart at a hold only for a timer that was waiting before the cycle.
  When the scan finds the flow expired with nothing held in the cycle in
  which its cell is held, the flow is left waiting with a cell held, and the
  check that an armed flow with held cells has a timer fails.

The results of the last ``make model`` run, on the model with the known-loss
count, are listed in the following table. Both models ran on two threads,
the default of ``THREADS`` in ``model/Makefile``, on a machine of 8 cores
shared with other jobs at a load average of about 10, and the whole run took
117 seconds. An earlier form of atq_rsq_pipe, before the known-loss count,
explored 872,064 states in 167 seconds at a load average of about 36, so the
present model can pass the 300-second limit on a machine loaded that much.

.. list-table:: Murphi models
   :header-rows: 1

   * - Model
     - States
     - Time, s
     - Result
   * - atq_msg
     - 962,112
     - 21
     - no error
   * - atq_rsq_pipe
     - 1,572,625
     - 87
     - no error

8 Not yet verified
==================

Of ``make measure``, every run was made with replication (16 ports, seed
1, results in the README). ``m_hotspot`` and ``m_single`` ran with the
command of ``make measure`` and ``TEST_TIMEOUT=7200``, because on a loaded
machine ``m_hotspot`` runs longer than the default limit of 900 seconds.
``seq_wrap`` paces its source by the packets the flow still owes, so that
no packet is dropped at admission and takes no sequence number, and it
checks that every packet was admitted. At most seven packets of 24 cells
are queued or in the switch, so the test sets VOQ_THRESH of its ingress to
184 cells, CLASS_THRESH to 184 for class 1 and to 24 for the other classes,
which keeps the sum of the admission rule at 256 (interface specification
5.1). With the command of ``make measure`` and ``TEST_TIMEOUT=7200`` (16
ports, seed 1) it passed in 270,776 cycles. Every one of its 2,761 packets
was admitted, 2,760 were delivered in order, the packet of the corrupted
cell was lost, and one gap was declared across the wrap. That run was made
on the RTL before the forced window move of atq_rsq, whose gap timer rules
it does not change. The share of the hot egress in
``m_hotspot`` is counted in packets of 512 bytes over a window of half the
run. At the former length of 20,000 cycles each ingress delivered about 19
packets in the window, so one packet moved a share by 5.3 percent and the 5
percent target could not be decided. The length of ``make measure`` for
``m_hotspot`` is now 240,000 cycles, at which one packet is under 0.5
percent of a share. That run on this release (seed 1, 16 ports, 314,549
cycles with the drain) gave a worst share deviation of 0.52 percent, within
the target, and a cold-egress delivery of 0.9155, below the 0.99 target. It
is a listed failure. A 48,000-cycle run had given 0.9886 and the 10,000-cycle
window 1.0000, so the fraction falls as the hot egress's backlog grows. The
cold-egress packets that were not delivered were admission drops, which the
model accepts in the uncertain band, and no packet was lost in the fabric.
The drop reasons were not read. The
twins_same_cycle test confirms with the outlet probe that both copies
reached their outlets in one slot and that the egress eliminated at least
one copy per such slot, but it does not observe which plane's copy was
eliminated. The twin checker asserts that the plane 1 copy is the one. The
pair_aging bound is the testbench's own (section 4), because the
specification states a wait bound per element only. The models of
``make model`` are not in CI. The resequencer proof is bounded (section 6), and the concurrent
SVA of the resequencer proof (``atq_formal_rsq_chk``) ran only in the atq_rsq
unit test and the 8-port top-level tests, not in a 16-port run.

A send that waits for a twin record needs all 16 records of one ingress
busy at once. An ingress takes at most one record per slot, and without a
failed copy a record stays busy only while a copy of its pair is in a plane
or its second copy is still to be sent. Sixteen busy records therefore need
pairs that each stay at least 16 slots between the first send and the last
outlet check. The twin_exhaust stimulus congests the planes only while the
credits of the held egresses last, and at most 11 pairs (8 ports) and 10
pairs (16 ports) of ingress 0 were in the planes at once. Whether congestion
alone can hold 16 records has been neither shown by a stimulus nor ruled
out, so twin_exhaust stays a listed failure. The twin_unid test reaches the
wait another way. A copy that fails its outlet check with no identity is
never accounted for, so its record stays busy until the record timer frees
it, 8,192 to 16,384 slots later (interface specification, section 7.5).
After 16 such copies, each with a twin that delivers the cell, the next pair
of that ingress waits for a record, TWIN_WAIT counts once, and every packet
is delivered. On 8 ports (``make cov-run-twin_unid``, seed 1) the 17th pair was
delivered 78,746 cycles after it was queued, TWIN_WAIT of the ingress read
1, and all 17 packets arrived once and in order. It also passes on the
16-port build in ``make ci`` (seed 1).

The atq_rsq checker asserts that a gap leaves without a release only two
cycles after the pick of a flow whose timer has expired with no cell held
and no forced release, whose known-loss count is above zero and which has
released a cell since its last gap alone or flush. A timer that expires
with nothing held becomes pending exactly when those two conditions hold
and waits otherwise, and the pick of such a pending flow sends the gap
alone exactly when they still hold. The checker rebuilds the known-loss
count of every flow from the events of the interface specification
(section 8.1) and compares it with the unit's count in every cycle
(``a_known_count``). The numbers skipped by a step or a window move are
taken off one cycle after it, as in the unit. ``a_restart`` checks the
restarts at a loss of the flow's own, at a failure of unknown flow and at
a newly lowest held cell, and ``a_gap_held_age`` that a timed gap that
skips releases a cell held for at least the gap age that the scan
compared. RSQ_GAP counts only releases that carry a gap. Outside an egress
flush, a flow whose expected cell is held or whose timer has expired is
stepped within 8N cycles in which no forced release takes the pick
(``a_ready_served``, ``a_pend_served``). The checker also measures the age of
every gap timer in its own 32-bit slot count, from the last event that
starts or restarts it. ``a_expiry_age`` checks that an expiry comes no
earlier than the GAP_AGE of its cycle, and ``a_expiry_due`` that a running
timer leaves T_RUN within FLOWS cycles after its age reaches the GAP_AGE in
force. A write of GAP_AGE below the age starts that count, and a write
above it ends it. During a
flush, held cells are discarded only at phases 1 to 3 and only while the
discard queue has room, so ``a_flush_pace`` bounds instead the cycles of
that kind without a discard to five while any cell is held. The atq_rsq
unit cases last_lost and flush_ready drive these two cases.

The atq_rsq unit cases move_pause, blind_pause, late_give_back,
hold_restart and pend_hold drive the gap rule. In move_pause a window move
skips the one lost cell of the flow, and in blind_pause a failure of
unknown flow arms every flow. A packet that then pauses in its middle for
longer than the gap age is released whole with no gap alone. In
late_give_back a window move skips a slow cell and a lost cell, the slow
cell arrives late and gives its number back, and the expiry after a lost
last cell above the move sends the gap alone. A later pause of the same
flow, still armed by the skipped loss, sends none. In hold_restart a cell
is held shortly before the gap age of an earlier failure, and in pend_hold
while the flow already waits for the pick of its gap alone. Its
predecessor arrives less than the gap age after it and is released. The
case pend_hold keeps that pick off with a forced release of another flow
and eliminated copies of its own flow, and is timed from the timer of the
unit. On the RTL before the rule (commit 86d42ea) all five fail at 8 and
16 ports. So do forced_dr26, forced_dr29 and forced_dr30, whose flows send
a gap alone without a known loss, and the random cases, in which the test
reference finds timed gaps less than the gap age after a restart of the
rule. With the rule the whole unit test passes at 8 and 16 ports.

The atq_rsq unit case gap_age_top sets GAP_AGE to 65535 and loses a cell
in each of seven flows, each with three cells held behind the loss and its
timer started at a different point of the scan. Each flow must declare its
gap between 5 x GAP_AGE cycles and 5 x GAP_AGE + 8N + 10 cycles after the
verdict of its first held cell, and release its held cells in order. A
second pass at GAP_AGE 65530 follows without a reset, so its timers run
across the next wrap of the slot count. With the 16-bit timer age (commit
1492f59) the case fails at 8 ports, where six of seven flows stall, and at
16 ports, where all seven stall. It passes at both with the 17-bit age.
``make unit NAME=rsq`` and CI run it at 16 ports.
The top-level test gap_age_top gives the same input at the switch ports
of both builds. Every ingress but egress 2 loses its lone first cell to
egress 2 through an injected fault and then sends three packets held behind
it, at GAP_AGE 65535. Each flow must release its held packets within
GAP_AGE slots plus 8N cycles of its timer start, as seen at the egress, and
RSQ_GAP must count one gap per flow. Before the turn bit six of seven flows
at 8 ports declared no gap. With it the test passes at 8 ports (337 s) and
16 ports (727 s), each run on one core of a loaded machine.

The case saturated_give_back runs only with the plusarg ``known_issues`` and
fails, because the rule of section 8.1 gives the outcome that it checks
against. Cell 0 of a flow fails and cell 1 is slow, and the window move to
cell ``SEQ_WINDOW`` + 1 skips both numbers. The known-loss count stops at
zero for the second number, so the late arrival of cell 1 raises it to one
although no cell at or above the expected number was lost. A later packet
that pauses in its middle is then discarded by a gap alone. The input holds
SEQ_WINDOW + 1 cells of one flow in the planes and the egress at once, one
more than the credits of the flow allow (interface specification, section
8.1), so the switch cannot produce it. The case is listed in the README
known issues. It is left out of the default run, because a failing unit test
would also kill every mutant of the rsq unit.

The resequencer tests follow the forced window move of the interface
specification (8.1). The model applies the move at the forcing arrival and
times the forced release by its stated release steps, so that it decides
whether a later arrival falls inside the release. An outcome that the step
rule leaves open fails the test as undecided.

The late_window test loses cell 0 of a flow whose OTHER quota equals
``SEQ_WINDOW``, so that cell ``SEQ_WINDOW`` arrives while cells 1 to
``SEQ_WINDOW`` - 1 are held. The window moves to 1, no held cell lies below
it, and the held cells leave in order with the forcing cell after them. Only
the packet of cell 0 is lost and RSQ_LATE stays 0. On the first RTL of the
move (8 ports, seed 1) the test fails. The assertion ``a_held_in_window`` of
the atq_rsq checker fires at cycle 741, eight cycles after cell 128 moved
the window with cells 1 to 127 held, where the model releases cells 1 to
128 in order. The assertion fires at the same cycle after the fix of the
move mask. In the forced_stream
test the flow loses cell 0 and about one cell a slot up to half a window,
so every later cell that reaches a missing number one window back moves
the window again. The test checks every delivered packet against the model
and needs at least two moves. On 8 ports (seed 1) it passed with 59
failed cells, 59 moves, 9 packets lost and RSQ_LATE 0. Because every
missing number lies at the
head of the window, no move there owes a held cell, and no arrival falls
inside a forced release of more than one step.

The forced_dr26 test fails one cell of a flow per round under background
load (half load from the other ingresses, a fifth of it to the flow's
egress), with PMON_WINDOW 256 and PMON_THRESH 255 so that both planes stay
in service. Rounds go on until the model sees a cell that arrives after the
forcing cell numbered above it, which is the case of design review DR-26.
That cell must be placed, so RSQ_LATE stays 0 and only the packets of the
failed cells are lost. In its first 8-port run (seed 1) the case came in
the fourth round, the cell was kept and RSQ_LATE read 0. That run then
failed because the flow stopped before the window moved past its fifth
failed cell, so a timed gap released cells that the model still held. The
flow now runs until that move, and the test then passed (8 ports, seed 1)
with the case in the fourth round, five failed cells, five moves, five
packets lost and RSQ_LATE 0.

The late_cell test sends one-cell packets of one flow through planes at 80
percent load with AGING 255 and GAP_AGE 1, and fails one cell of the flow
every 40 slots. A timed gap then skips a cell that is slower than a later
one by more than the gap age, and that cell arrives late. The gap timer is
not modelled, so the flow is not tracked by the model's resequencer. Because
every packet is one cell, no packet is open when a gap is declared, and the
test checks that the packets lost equal RSQ_FAILED plus RSQ_LATE, that no
packet was discarded in reassembly and that RSQ_LATE is above zero. The
counter read of RSQ_LATE hits ``cover_late_cell``. Its first 8-port run
(seed 1) produced one late cell in six rounds. It then failed because the
source of the flow ran into VOQ_THRESH. The model's lower bound on queued
cells counts a lost cell as queued until the loss is found, so it predicted
certain drops where the switch admitted. The source is now paced by the
packets that the flow owes, and the test then passed (8 ports, seed 1) in
three rounds, with three failed cells, three gaps, one late cell and four
packets lost. On the 16-port build no cell arrived late in 120 rounds,
because a paced flow with an empty inlet queue sends every cell on plane 0
and so stays in order. Each round now takes plane 1 out of service for 100
slots, so that the flow's cells queue in a congested plane 0, and then puts
it back, so that later cells take plane 1 and overtake them. The 16-port
build then made its late cell in round 98 of 120 and the 8-port build in
round 22 (seed 1), so another seed may need more rounds on 16 ports.

The share_weights test gives four ingresses IN_WEIGHT 1, 2, 3 and 4 at one
hot egress with classes 1 to 3. Before the turn class of interface 6.2 the
8-port build gave 0.1322, 0.2200, 0.2800 and 0.3678 against 0.1 to 0.4,
because new packets to the hot egress took the class of highest ingress
weight and left the other classes of an ingress without a packet queued at
the egress. With the turn class the 8-port build gives 0.1000, 0.2000,
0.3000 and 0.4000 on the reset quotas (seed 1). The 16-port build gives
0.1344, 0.2622, 0.2956 and 0.3078 on the reset quotas, each class alike. A
probe of the live credit counters showed every sender short of OTHER credit
in 69 to 86 percent of slots, so its class queues at the egress ran empty
and the shares followed the credits. share_weights_reset keeps the reset
quotas and is a listed failure at 16 ports.

share_weights now takes the OTHER quotas of the hot egress from the quota
rule of interface 6.4, computed from the PROT quotas and weights read back
from the switch. The rule gives 29, 59, 64 and 64 to the senders and 29 to
the other ingresses at 16 ports, and 54, 109, 128 and 128 and 54 at 8
ports, and the test checks these against the worked example. The run of
``make test-top TOP_PORTS="8 16" TOP_TESTS="share_weights
share_weights_reset"`` (seed 1) gave the shares of the following table.

.. list-table:: Shares of the hot egress in share_weights, seed 1
   :header-rows: 1

   * - Build and quotas
     - IN_WEIGHT 1
     - IN_WEIGHT 2
     - IN_WEIGHT 3
     - IN_WEIGHT 4
     - Worst deviation
   * - 8 ports, quota rule
     - 0.1000
     - 0.2000
     - 0.3011
     - 0.3989
     - 0.37 percent
   * - 8 ports, reset quotas
     - 0.1000
     - 0.2000
     - 0.3000
     - 0.4000
     - 0
   * - 16 ports, quota rule
     - 0.1044
     - 0.2033
     - 0.3078
     - 0.3844
     - 4.44 percent
   * - 16 ports, reset quotas
     - 0.1344
     - 0.2622
     - 0.2956
     - 0.3078
     - 34.4 percent

The 16-port run on the rule's quotas is within the 5 percent limit by 0.56
percent. Seeds 2 and 3 of the same build, run by hand, passed with worst
deviations of 2.22 and 1.11 percent, and no other seed was run. After the
traffic the test raises the PROT quota of ingress 1 by 20 through the rule.
Written first, that register alone would take the sum to 1,030 (16 ports)
or 1,034 (8 ports) and be refused, and the rule's order of writes was
accepted on both builds. Equal weights then give the reset quotas again,
which the test checks. The OTHER quota of 128 at 8 ports was accepted, so
the register limit there is 128 (1024/N) and not 64.

``m_hotspot_weights`` ran with ``make measure
MEASURE_TESTS=m_hotspot_weights TEST_TIMEOUT=7200`` (seed 1, 16 ports,
263,719 cycles with the drain, 1,725 s). On the rule's quotas of 24, 26, 40
and 53 for IN_WEIGHT 1 to 4 every share of the hot egress was within 1.11
percent of its weight (the worst was ingress 0 with 0.0253 against 0.025),
the cold egresses delivered 1.0000 of their packets and the counter check
passed. The 28,174 packets that were not delivered were all VOQ-threshold
drops for the hot egress. The shares of classes 1 to 3 alone depart from
the weights by up to 35 percent (ingress 3 with 0.1351 against 0.1), and
only the share of all classes together is checked, as the target asks. The
same traffic on the reset quotas (the plusarg ``+hotspot_keep_quotas``,
seed 1, 16 ports, run outside ``make measure`` with the same build) gave a
worst share deviation of 1.35 percent, a cold-egress delivery of 1.0000 and
28,141 VOQ-threshold drops, so with every ingress sending to the hot egress
the shares were kept on both sets of quotas. In these runs the quota rule
changed the result only in share_weights, where four ingresses share the
hot egress.

Coverage was measured by the first CI run of this release with the builds and run
commands of ``make coverage`` (unit testbenches and the 8-port CI set, seed 1) and
reported by ``make coverage-report``. Points are merged by source position,
so the branch counts are lower than those of earlier releases, which counted
every instance and loop iteration of a point on its own. The result per unit
is given in the following table.

.. list-table:: Coverage of the unit testbenches and the 8-port CI set
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 83 of 83 (100 %)
     - 65 of 65 (100 %)
   * - csr
     - 514 of 514 (100 %)
     - 175 of 178 (98.3 %)
   * - dc
     - 371 of 372 (99.7 %)
     - 180 of 181 (99.4 %)
   * - egress
     - 387 of 387 (100 %)
     - 210 of 211 (99.5 %)
   * - fabric
     - 235 of 235 (100 %)
     - 123 of 123 (100 %)
   * - ing
     - 483 of 491 (98.4 %)
     - 225 of 227 (99.1 %)
   * - pmon
     - 117 of 117 (100 %)
     - 45 of 46 (97.8 %)
   * - rsq
     - 450 of 451 (99.8 %)
     - 227 of 229 (99.1 %)
   * - rsv
     - 274 of 294 (93.2 %)
     - 129 of 137 (94.2 %)
   * - twin
     - 203 of 203 (100 %)
     - 112 of 112 (100 %)
   * - total
     - 3,117 of 3,147 (99.0 %)
     - 1,491 of 1,509 (98.8 %)

Every unit is at or above 90 percent of lines and of branches. The 20 lines
that atq_rsv missed are the bodies of the constant function ``log2`` in four
of its files, which are not excluded while those files are being rewritten.
Of the 32 cover points of the test plan, 31 were hit in that run.
``cover_reset_mid_packet`` was not, because its flag in ``atq_tb_cover`` was
a pulse raised only while ``rst_n`` was low, where the point is disabled.
The flag is now held to the first cycle after reset, and the CI run of
this release hits that point. The late_cell test produces a late cell on the 8-port build, and the CI run
of this release hits all 32 cover points. Every unit stays at or above 90 percent of
lines and branches in that run. The line and branch points that were not reached are written by
the report to ``build/coverage/uncovered.txt``.

9 Mutation runs
===============

The mutant table ``dv/mutants/mutants.tsv`` holds 44 rows, M01 to M44, each
a deliberate test bug with its file, line, old text, new text and test.
``make mutants`` runs the rows whose test is a unit testbench and ``make
mutants-top8`` the rows whose test is an 8-port top-level test. Both run in
``make ci``, and ``dv/mutants/run.sh`` fails a row whose test neither target
selects, so every row runs in CI. A row is killed only by a failed check, an
assertion or the cycle watchdog of its test. A build error, a crash, a
wall-clock time-out or a run without a verdict fails the mutant run.

``dv/mutants/run.sh`` copies ``rtl/``, ``dv/``, ``syn/`` and the Makefile
into a folder of the row, writes the mutant there and runs ``make unit
NAME=<unit>`` or ``make test-top TOP_PORTS=8 TOP_TESTS=<test>`` in the copy
with seed 1, under a limit of 1,800 s of wall time. The copy builds with
the Verilator and C++ options of the CI build of its unit or of the 8-port
build, so it uses the compiler cache of that build. ``make mutants`` and ``make
mutants-top8`` start only after those builds, and each runs at least two
copies side by side (``MUTANT_JOBS`` and ``MUTANT_TOP_JOBS``). The rows of
the slowest tests (``MUTANT_SLOW``: twin_smoke, plane_smoke and rsv_smoke)
are started first, so that a set ends with short copies. Every copy prints
its wall and processor time, and it is removed once its verdict is written.

A survivor is counted as proved equivalent when ``dv/mutants/equivalent.tsv``
names its proof, and as waived when ``dv/mutants/waived.tsv`` holds its
argument. The runner prints the counts of killed, proved equivalent, waived
and surviving rows. It fails on any other survivor, on a killed row that
either file lists, and on more than two waived rows. ``waived.tsv`` holds no
row. The proofs are listed in the following table.

.. list-table:: Equivalence proofs of surviving mutants
   :header-rows: 1

   * - Row
     - Method
     - Target
     - In CI
     - Processor time, s
   * - M02
     - eqy with PDR on every partition (``dv/mutants/equiv.sh``), with the
       error flag and setup state left unmatched
     - ``make mutant-equiv``
     - yes
     - 205
   * - M16
     - eqy with PDR on every partition (``dv/mutants/equiv.sh``), with the
       hide counter and cut state left unmatched
     - ``make mutant-equiv-slow``
     - no
     - 1,935
   * - M28
     - next-state miter at 4 ports (``dv/mutants/equiv_next.sh``), proof
       equiv_M28 and its strength check equiv_M28_strength
     - ``make formal``
     - yes
     - 36 and 33
   * - M42
     - protocol miter under the upstream credit rule
       (``dv/mutants/equiv_protocol.sh``), proof equiv_M42 and its strength
       check equiv_M42_strength
     - ``make formal``
     - yes
     - 162 and 105

The M02 and M16 proofs were run with ``dv/mutants/equiv.sh`` on the RTL of
commit c4504e6, one eqy job each, at load averages from 13 to 28, and the
times are those of the whole run. The M02 proof has 401 partitions and runs in CI.
Its two runs took 205 processor seconds, and 164 under ``make
mutant-equiv``.
The M16 proof has 4,134 partitions and takes longer than the five processor
minutes allowed to a proof in CI, so it is run by ``make mutant-equiv-slow``
outside CI. M02 changes the reset value of ``error_reg`` in atq_csr, which
the setup cycle of every access loads before it is used. M16 changes the
count of the hide counter of atq_ing_voq from 3, 2, 1 to 3, 0, 1, so the cut
starts after the same two steps. An earlier form of ``equiv.sh`` tried a SAT
strategy first, which was found to pass a deliberately broken copy, and both
proofs now use PDR alone. With the options of the M02 proof, a copy whose
error check is inverted (``!mapped`` made ``mapped``) is found not
equivalent at PSLVERR and the write enable. That check was run by hand with
``dv/mutants/equiv.sh --fault`` and took 285 processor seconds. M28 and M42
are described in section 6.

Four rows left the table in earlier releases when their lines were
rewritten, without a result at that point. They are back with their
original faults, each on the line that now does the job of its old line, as
listed in the following table. They were run with ``dv/mutants/run.sh`` on
the RTL of commit c4504e6, seed 1.

.. list-table:: Rows added back
   :header-rows: 1
   :widths: 8 22 8 36 26

   * - Row
     - File
     - Line
     - Fault
     - Result
   * - M11
     - ``rtl/ing/atq_ing_seg.v``
     - 282
     - The stage write test of each beat lane is inverted. It was
       ``position != 2'd3`` made ``==``, and the test now reads the
       registered position copy of the lane.
     - killed by unit_ing (payload of cell 0 differs)
   * - M14
     - ``rtl/ing/atq_ing_voq.v``
     - 395
     - ``cfg_in_flush && !flush_level_reg`` made ``||`` in the start of an
       ingress flush. The flag of a running flush now takes the place of
       the idle state of the old flush state machine.
     - killed by unit_ing (event vector differs at cycle 9)
   * - M18
     - ``rtl/rsq/atq_rsq_flow.v``
     - 555
     - The gap flag of the next release is written 0 instead of 1 when a
       forced gap settles. The line that now sets it also serves a window
       move, and it was ``gap_next_next[arr_flow] = 1'b1`` in the arrival
       settle case.
     - killed by unit_rsq (``a_release_consecutive`` of the atq_rsq
       checker). With the window move of DR-29 a move with no held cell
       below the new expected number no longer settles, and M18 then
       survived in the CI run of this release. The unit case settle_skip,
       a forced release that ends below a skipped number, kills it again
       through the same assertion (run by hand with ``dv/mutants/run.sh
       M18``).
   * - M33
     - ``rtl/dc/atq_dc_link.v``
     - 127
     - The beat compare of the injected bit, ``==`` made ``!=``, on the
       registered phase copy of each plane.
     - killed by unit_dc_smoke

M34 marks a record's first copy as sent when it is planned, not when it is
sent. It survived the earlier runs and was waived on the argument that a
planned first copy whose send is called off at a slot boundary leaves its
second copy behind it unable to go until the next boundary. That holds when
the first copy's own plane leaves service. When the plane of the cell in
front of it leaves service, the first copy is called off with that cell
although its own plane stays in service, and it heads the buffer in the
second slot after its plan. In that slot both planes can be in service, and the mutant checks the
second copy early and plans it in the same slot as its first copy when the
first copy's plane is preferred again. The unit case test_service_credit of
unit_dc_smoke takes one plane out of service for single slots under random
credit returns, and a probe counts the plans that reach this state (1 to 4
per run on seeds 1 to 5). M34 is killed there by ``a_two_records`` of the
atq_dc checker.

The lines of several rows moved in earlier releases, and each of these rows
was updated to plant the same fault as before.

* M02, M03, M07, M13, M19, M24, M26 and M27 were moved to new line numbers
  after edits of atq_csr, atq_csr_cnt and atq_pmon.
* M04, M06, M08, M09, M12, M16, M18, M20, M21, M23, M25 and M28 had their
  lines followed to their text after edits of atq_egs, atq_rasm, atq_ing_voq
  and atq_rsq.
* M08, M18, M20, M21, M23 and M28 followed their lines from atq_rsq into
  atq_rsq_flow. M28 was then put on the saturating subtract of the lost
  count, which does the job of its old line
  (``lost_next[rel_flow] = (lost_next[rel_flow] > rel_covered)``), with the
  same fault. These six rows were moved again with the release step that
  writes one cycle later, and all of them but M18 with the forced window
  move.
* M06, M16 and M31 were moved with the registered VOQ select of atq_ing,
  and M29 with the position table of the SECDED encoder.
* Sixteen rows from M02 to M35 were set to the present line of their text
  in this release. The faults that they plant are unchanged.

The arrival of atq_rsq_flow now writes the flow tables through the one-hot
select of the arriving flow, so the lines of M08, M20 and M23, which indexed
the tables by ``arr_flow``, are gone. Each row was moved to the statement of
the arrival loop that writes the same bit, with the same fault: M08 to the
ready flag of an on-time held cell (line 630), M20 to the held bit of the
stored cell (line 628) and M23 to the gap flag of a window slide (line 635).
Run with ``dv/mutants/run.sh`` on the RTL of commit 8f491a9, seed 1, all
three are killed by unit_rsq, M08 and M20 by ``a_ready_matches`` and M23 by
``a_release_consecutive`` of the atq_rsq checker.

The rows M33 to M39 were drawn with
``dv/mutants/draw.py --count 2 --unit atq_dc --unit atq_twin --unit
atq_flush --unit atq_top``. atq_top holds no control line with an operator
of the list, so it has one row. Each row was run on a copy with its test
(``dv/mutants/run.sh``, seed 1). Their results are listed in the following
table.

.. list-table:: Mutant rows M33 to M39
   :header-rows: 1

   * - Row
     - Unit
     - Test
     - Result
   * - M33
     - atq_dc_link
     - unit_dc_smoke
     - killed, and again on its present line
   * - M34
     - atq_dc_twin
     - unit_dc_smoke
     - killed by test_service_credit, described above
   * - M35
     - atq_twin_record
     - unit_twin_smoke
     - killed
   * - M36
     - atq_twin_record
     - unit_twin_smoke
     - killed by the twin_smoke case in which an old copy moves and fails on
       plane 1 while the record holds only its first copy on plane 0
   * - M37, M38
     - atq_flush
     - unit_flush_smoke
     - killed
   * - M39
     - atq_top
     - top8_smoke
     - killed

The rows M40 to M44 were drawn with ``dv/mutants/draw.py --count 2 --unit atq_rsv --unit
atq_se_queue --unit atq_plane`` once those sources were settled, and
committed before their first run. atq_plane holds no data line with an
operator of the list, so it has one row. Their results in one run of
``.ci/run`` are listed in the following table.

.. list-table:: Mutant rows M40 to M44
   :header-rows: 1

   * - Row
     - Unit
     - Test
     - Result
   * - M40, M41
     - atq_rsv, atq_rsv_pick
     - unit_rsv_smoke
     - killed
   * - M42
     - atq_se_queue
     - unit_plane_smoke
     - survived, and proved equivalent under the upstream credit rule
       (section 6). It differs only when an arrival meets a full queue,
       which that rule never allows.
   * - M43
     - atq_se_queue
     - unit_plane_smoke
     - killed
   * - M44
     - atq_plane
     - unit_plane_smoke
     - killed

Until this release a copy of the RTL whose make failed without a test
verdict was counted as a kill. That happened to every row once the
Makefile included ``syn/pnr.mk``, which the copies did not take. The
runner now copies ``syn/``.

10 Synthesis and layout runs
============================

This section keeps the method and the history of the synthesis and layout
runs. The summary tables of both are in the README.

10.1 Synthesis
--------------
``make synth`` runs the OpenROAD flow for IHP SG13G2 through synthesis and the
pre-placement timing estimate at 80 MHz (12.5 ns) on the slow corner (1.08
V), with the cell RAMs and the counter RAM mapped to the PDK's SRAM macros
through the RAM wrappers. ``syn/report.sh`` prints one row per run. The
estimated slack is after the flow's buffering estimate, because the
floorplan slack before buffering is dominated by unbuffered high-fanout
nets. The rows of the README's synthesis table were measured by ``make synth``,
and the runs with kept modules also by ``make synth-units``, each on the RTL
named in its last column.

The switch element keeps its storage with a write enable per place and beat
and reads it through a beat select per place, shared by both outputs, and
then a place select per output. Every unit that decodes the slot phase keeps
registered copies of it, so that no slot-timing net is meant to drive more
than about a hundred loads. Copies written as one vector can be merged by
synthesis, as listed under Known issues.

The plane, the twin unit and the whole switch are synthesized with their
repeated modules kept, and every set of copies with equal content is mapped
once (``syn/merge.tcl``), because the slang front end builds each instance as
a module of its own. The copies are compared after elaboration
(``syn/module_classes.py``), so copies that take different parameters stay
apart. The 16-port plane maps its 32 elements as four modules, one per
stage. The twin unit maps its 16 ingress blocks as one module, its lookups
as one module per stage and its two event decoders as one module. In the
whole switch, atq_dc and atq_rsq take the port index and are kept once per
port, and their submodules are mapped once.

The flow's buffering estimate did not end on the whole plane (stopped after
35 minutes at 4.9 GB), so ``make synth`` stops a whole-switch run at its
netlist and then times it unit by unit (``syn/unit_timing.sh``), in the job
slots of the same make. Every module that the top level instantiates is
timed on its own with the port budgets of ``syn/atq.sdc`` (``timing.tcl``
with ``ATQ_MODULE``) and written as a timing model. OpenSTA then times the
top level with every instance in place, so a path that crosses a module
boundary is timed through both modules. The top-level nets keep their
synthesized fanout and ideal wires in that step, because the models have no
layout view for the buffering estimate. The models hold only the paths that
reach a module port, so the slack of the whole switch is the lower of the
assembled figure and the worst path between registers of every unit run,
and of a unit timed from its own modules (the 16-port plane), the paths
between those modules. ``make synth-units SYNTH_UNIT_RUN=<run>`` repeats the
unit timing of a netlist where a model is missing.

A run of ``make synth`` fails on a missing or unparsed report and on a
negative estimated slack, and ``syn/report.sh`` then lists the failing paths
with their logic depth and the unit models that they pass. The runs share
one job per processor that ``nproc`` reports and at most one per 3 GiB of
memory available at the start, each with one OpenROAD thread
(``SYNTH_CORES``).

Each unit run of the unit timing is named after its module with the
instance path appended (``atq_csr_atq_top_u_csr``), so the rows of the SDC
table of late interfaces, which match the plain unit name, do not apply to
it. This changes the unit's figure alone but neither its model nor the
assembled slack.

The reset port of a unit is left out of the buffering estimate, because the
estimate does not repair the port buffer that it puts on that net, and the
estimate is not a sign-off. At the top level every unit takes ``rst`` from a
register of its own in ``atq_rst_sync``, so the port arrives within the input
budget, and the unit's layout buffers and times its reset tree. The path into
those registers is an ordinary path of the assembled top level, and its worst
case is listed in the reset section of ``atq_assembled.rpt``. Each estimate
also writes ``atq_timing_ports.rpt``, with every failing path from an input
and from a register to an output, one per endpoint, and the worst path
between registers.

The figures of the two 16-port units are listed in the following table.
Between modules means a path from a register of one module to a register of
another or of the top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assembled worst slack (ns)
     - Between modules (ns)
     - Module runs
     - Assembly
   * - atq_plane
     - +0.26
     - +5.93 (stage 1 to stage 2 sideband)
     - 4, 122 to 142 s and 0.3 to 0.4 GB each
     - 4 s, 0.1 GB
   * - atq_twin
     - +2.73
     - +6.18 (ingress block to the outlet register)
     - 6, 15 to 370 s and 0.2 to 0.8 GB each
     - 154 s, 1.8 GB


The synthesis took 738 s at 0.4 GB for the plane and 1,417 s at 0.7 GB for
the twin unit. The twin row differs from its earlier figure (747,575 cells,
8,978,801 um2) because the event decoders are now kept, while the flops are
unchanged. Before buffering, the whole plane gave +0.55 ns and the whole
twin unit +4.21 ns.

The first 8-port run, without merged copies, was stopped in Yosys's fine
passes after 26 minutes. A second run with merged copies, on a loaded
machine, was still in ABC after 106 minutes, where it spent 24 minutes on
atq_rsq_flow, and was stopped. The third run (``make synth
SYNTH_RUNS=atq_top_8 SYNTH_NETLIST=atq_top_8``), on the previous release's RTL, wrote
the netlist in 2,510 s at 2.0 GB: 3,734,290 cells, 445,551 flops and 258
SRAM macros. ``make synth-units SYNTH_UNIT_RUN=atq_top_8 SYNTH_UNIT_JOBS=3``
then timed its 25 unit instances and the assembly in 1,737 s at 2.5 GB. The
8-port build fails timing: atq_rsq alone gives -5.93 ns, the assembled
top level -1.66 ns on the grant path from atq_rsv to atq_ing, where the
scheduler's grant output arrives 7.51 ns after the clock and the ingress
needs it 6.39 ns before the next, and atq_rasm alone -1.25 ns, although the
16-port atq_rasm run passes with 0.91 ns. Every
other unit passes in place.

The whole 8-port build on the RTL of commit 0c90aec, before the timing fixes
of atq_rsv, atq_csr, atq_rasm and atq_rsq, was synthesized by ``make synth``
in 3,401 s at 2.2 GB (3,954,481 cells, 452,150 flops, 258 SRAM macros) and
timed unit by unit on two jobs in 5,880 s, with 11,471 s of unit runs and a
peak of 2.6 GB (the flat plane). The timing model of atq_twin took 3,057 s of
that, 35 minutes of it in writing the model. The worst paths are listed in
the following table. Every path between two units passes, the worst being
+1.19 ns from atq_dc to the ``tw_take_valid`` input of atq_twin, and the
worst hold slack is +0.05 ns at the ``irq`` output.

.. list-table::
   :header-rows: 1

   * - Path
     - Units
     - Slack (ns)
   * - atq_csr register to the ``s_apb_pslverr`` output of the switch
     - atq_csr
     - -1.66
   * - ``s_apb_psel`` input to the ``s_apb_pready`` output of the switch
     - atq_csr
     - -1.37
   * - atq_ing register to the ``s_axis_tready`` output of each port
     - atq_ing
     - -1.28
   * - ``step_flow`` register to a ``force_mask`` register inside
       ``atq_rsq_flow``, every egress
     - atq_rsq
     - -0.03

The three outputs of the switch are stated late in the SDC table of late
interfaces (4.0 ns and 6.5 ns), and those rows apply only where the design
is the sending unit, so the top level times them against the 2.0 ns send
budget.

The plain ``make synth`` of the final RTL (commit 0c90aec with the atq_rsv,
atq_rasm and atq_ing timing changes) ran from a clean checkout with three
jobs of one core, the number that the available memory allowed on a
machine shared with several layouts, and had not ended when this section
was written. Its finished runs are listed in the following table. The
8-port netlist has 3,983,722 cells, 452,814 flops and 258 macros, and its
unit timing had not started.

.. list-table::
   :header-rows: 1

   * - Run
     - Estimated worst slack (ns)
     - Wall time (s)
     - Processor time (s)
     - Peak (GB)
   * - atq_plane, 16 ports
     - +0.16
     - 7,141
     - 4,331
     - 5.4
   * - atq_rsv, 16 ports
     - -1.39
     - 7,057
     - 4,230
     - 3.3
   * - atq_rsq, 16 ports
     - +0.71
     - 1,498
     - 1,501
     - 1.1
   * - atq_csr, 16 ports
     - -0.44
     - 716
     - 718
     - 0.9
   * - atq_pmon, 16 ports
     - +0.91
     - 736
     - 737
     - 0.6
   * - atq_top, 8 ports, netlist
     - not timed
     - 5,213
     - 2,716
     - 2.3

The wall times are about 1.7 times the processor times because the machine
was loaded past its eight cores. On an idle machine with five jobs the whole
target is estimated at about two hours, from about 29,000 s of runs of which
the 8-port netlist (about 3,400 s) and the atq_twin model of its unit timing
(about 3,100 s) form the longest chain.

The 16-port build (``make synth SYNTH_RUNS=atq_top_16
SYNTH_NETLIST=atq_top_16``) was synthesized on the RTL of commit e242e2e,
where one shared reset register drives every unit, before the resequencer
fix. It wrote the netlist in 3,715 s at 3.1 GB: 9,561,851 cells, 1,074,353
flops and 514 SRAM macros (265,259,045 um2). ``make synth-units`` then
timed it with the split port budgets of the current SDC. Within the hour
that each unit run is given, the flat plane (718,977 cells) was still in
its first buffering pass and the twin unit was still writing its timing
model, so the top level was not timed. The plane was then timed from its
four element models in 90 s (``ATQ_NESTED``, which names the plane by
default in a 16-port run), and the twin unit alone with a two-hour limit in
5,958 s at 3.3 GB. The top level was timed with all 41
unit models in place in 8 s, with the same figures whether or not the reset
net is left out. The following table lists the worst paths.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ns)
   * - atq_csr register to the ``s_apb_pslverr`` output of the switch
     - -2.73
   * - atq_dc ``tw_take_valid`` output (8.44 ns) to an atq_twin register,
       ingress ports 7, 11 and 13
     - -2.10
   * - atq_plane ``sb_unc_count`` output (9.60 ns) to an atq_csr register
     - -1.56
   * - ``s_apb_psel`` input to the ``s_apb_pready`` output of the switch
     - -1.39
   * - Worst hold path (``irq`` output)
     - +0.05

In the unit runs of the 16-port build every unit fails its port budgets
except atq_pmon (+0.93 ns). The plane with its elements in place gives -7.96
ns on its ``sb_unc_count`` output, through the element sideband counts,
atq_dc -4.66 to -6.73 ns on the twin take outputs and ``sched_pop``, atq_rasm
-6.32 ns, atq_rsq -5.79 ns, atq_csr -4.97 ns, the elements -3.23 to -3.89 ns
on ``sb_unc``, atq_flush -2.75 ns, atq_twin -2.08 ns on ``tw_query_failed``,
atq_egs -1.58 ns, atq_ing -1.51 ns and atq_rsv -0.39 ns on ``quota_full``.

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

Under the port budgets of ``syn/atq.sdc`` a sending unit reaches its output
by 2.0 ns and a receiving unit sees its input at 2.5 ns. A path from an input
of a unit to one of its outputs therefore cannot pass, because it starts at
2.5 ns and must end by 1.75 ns, the sending budget less the setup
uncertainty. Nor can an output read from an SRAM macro through logic alone,
because the macros take 7.3 to 7.4 ns from clock to data at the slow corner.
The estimates of the following table were made with that SDC on the unit RTL
of this release. Between registers is the worst path from a register to a
register of the unit. The port columns give the worst slack of every failing
output, with the number of failing bits of a bus in parentheses.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst slack (ns)
     - Between registers (ns)
     - Outputs failing from inputs (ns)
     - Outputs failing from registers (ns)
   * - atq_egs, 16 ports
     - -1.58
     - +4.35
     - rsq_credit_ready -1.58, rasm_credit_ready -1.48, sel_valid -1.40,
       beat_ready -1.20, credit_valid -1.17, egr_flush_idle -1.15, from
       flush_active, m_axis_tready and rsq_idle
     - none
   * - atq_flush, 16 ports
     - -3.08
     - +8.03
     - flush_restore_early -3.08 (16), from ing_flush_busy, void_valid,
       void_dest, tw_credit_dest, tw_credit_valid and chk_valid
     - flush_restore_early -0.31 (15)
   * - atq_rasm, 16 ports
     - -6.32
     - +0.76
     - free_valid -5.82, free_addr -4.91 (10), sel_ready -1.52, beat_valid
       -1.47, from rd_valid and flush_active
     - free_addr -6.32 (10) from the link RAM macro, beat_data -5.24 (128),
       beat_err -3.57, beat_keep -2.66 (15), beat_class -2.46 (2), beat_last
       -2.19, beat_cell_end -1.89, beat_src -1.47 (4), free_valid -0.84
   * - atq_dc, 16 ports
     - -5.25
     - +2.67
     - tw_take_dest -5.25 (4), tw_take_seq -5.15 (16), sched_pop -5.08,
       fetch_valid -4.76, fetch_mode -4.48, tw_take_valid -4.40,
       tw_sent_second -2.49 (2), tw_sent_valid -2.32 (2), fetch_voq -2.04
       (6), m_p0_valid -1.87, m_p1_valid -1.86, from planes_in_service and
       sched_voq_a
     - tw_take_dest -4.68 (4), tw_take_seq -4.59 (16), tw_take_valid -4.27,
       tw_query_pair -4.26 (4), sched_pop -3.03, fetch_valid -2.70,
       fetch_mode -2.42, fetch_voq -0.19, tw_sent_second -0.08
   * - atq_pmon, 16 ports
     - +0.91
     - +7.53
     - none
     - none
   * - atq_ing, 16 ports
     - -1.46
     - +0.88
     - voq_pending -1.46 (64), from cfg_out_flush
     - s_axis_tready -1.21, voq_pending -0.12 (7)
   * - atq_csr, 16 ports
     - -5.76
     - +3.18
     - flush_req -5.76 (16), s_apb_pslverr -1.41, s_apb_pready -1.39, from
       s_apb_paddr and s_apb_psel
     - flush_req -3.39 (16), s_apb_pslverr -2.44
   * - atq_rsq, 16 ports
     - -5.79
     - +1.05
     - gap_valid -2.52, rel_valid -2.40, rsq_credit_valid -2.26, from
       flush_active
     - rel_bytes (7), rel_first, rel_index (5), rel_last and rel_pkt_len
       (11), each -5.79 from the information RAM macro of the release output
   * - atq_rsv, 8 ports
     - -1.42
     - +3.18
     - none
     - quota_full -1.42 (8)
   * - atq_rsv, 16 ports
     - -0.30
     - +0.08
     - none
     - quota_full -0.30 (16)

The only failing input path that ends at a register is flush_active of
atq_rasm (-0.02 ns).

The cells, flops, SRAM macros and cell area of every unit at 16 ports are
listed in the following table, with the number of instances of each unit
in each build, from the rows above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances, 16-port build
     - Instances, 8-port build
     - Cells
     - Flops
     - Macros
     - Area (um2)
   * - atq_ing
     - 16
     - 8
     - 144,175
     - 11,288
     - 12
     - 4,934,867
   * - atq_rsv
     - 1
     - 1
     - 475,165
     - 28,772
     - 0
     - 5,954,515
   * - atq_dc
     - 16
     - 8
     - 71,399
     - 6,832
     - 0
     - 1,016,667
   * - atq_plane
     - 2
     - 2
     - 717,278
     - 177,853
     - 0
     - 15,277,742
   * - atq_pmon
     - 1
     - 1
     - 130,039
     - 2,950
     - 0
     - 1,384,721
   * - atq_twin
     - 1
     - 1
     - 693,596
     - 28,275
     - 0
     - 8,962,195
   * - atq_flush
     - 1
     - 1
     - 11,727
     - 624
     - 0
     - 138,462
   * - atq_rsq
     - 16
     - 8
     - 159,703
     - 11,241
     - 18
     - 5,939,570
   * - atq_rasm
     - 16
     - 8
     - 94,511
     - 9,287
     - 2
     - 1,751,407
   * - atq_egs
     - 16
     - 8
     - 11,212
     - 1,462
     - 0
     - 189,050
   * - atq_csr
     - 1
     - 1
     - 194,245
     - 16,925
     - 2
     - 2,878,255
   * - 16-port build
     - 
     - 
     - 10,635,328
     - 1,075,012
     - 514
     - 271,178,608


The units shrink with the port count, so the 8-port total cannot be formed
from these rows. The whole 4-port switch, synthesized for the gate-level
checks below, has 1,443,623 cells, 191,223 flops and 130 macros (53,993,463
um2). Where a unit's logic is far above its state, a word-level Yosys ``stat``
at 16 ports names the cause:

* atq_plane: every storage flop of an element has its write multiplexer
  (5,232 against 5,559 flops), and each output reads a 128-bit beat out of
  20 stored beats. Flops are still 60 % of the plane's area.
* atq_twin: each plane's event decoder turns 192 move and drop ports into
  256 record hits, about 50,000 AND and 50,000 OR bits per plane.
* atq_rsq: ``atq_rsq_flow`` keeps the state of all 64 flows (expected number,
  held bitmap, lost count, timer) in flops, read through about 900 indexed
  selects with a 16-bit sequence compare per flow.
* atq_ing: ``atq_ing_voq`` keeps the pointers and counts of the 64 VOQs in
  flops, read through 64-way selects for admission, grant, fetch and flush.
* atq_csr: 640 event pre-counters, each with its own incrementer and clear,
  and two 640-way read-out selects of 40-bit words.



10.2 Layout
-----------
``make pnr`` runs the OpenROAD flow for IHP SG13G2 from ``syn/config.mk`` and
``syn/atq.sdc`` through placement, clock tree, routing, fill and the final
report, in its own folder under ``build/pnr``. ``syn/signoff.tcl`` then reads the
routed design with its extracted parasitics and reports the worst setup and
hold slack at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners, and
``syn/pnr_report.sh`` prints one row per run. The sign-off reads the shipped
SDC, not the SDC that the flow wrote for its own steps, and the report gives
its checksum. A run passes when every net is routed, the detailed router
reports no DRC violation, no slack is negative at either corner and the
sign-off SDC is the shipped one. A run that stops before its final report fails and is listed
with the last stage that it reached.

The port budgets of ``syn/atq.sdc`` are listed in the following table. A
path between two units is split into 2.0 ns for the sender, 0.5 ns of wire
and the rest of the period for the receiver, and every sender keeps its
output until 0.3 ns, the input minimum of every receiver. An interface whose
sender output comes from a RAM macro or from an input of the same cycle has
a stated time in the table of late interfaces of the SDC, which sets the
sender's output delay and the receiver's input delay from the same number.
The delays are counted from the clock at one register of the unit (the first
register clock pin by name), because the registers of the neighbouring units
are clocked from the same tree. Counted from the clock port, a port path
would be charged the whole insertion delay of the unit's own tree. Each
unit's ``rst`` port is driven by its own copy of the last reset stage, so it
takes the ordinary input budget and is timed to every register in the
unit's own run.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Inputs
     - Outputs
   * - Maximum delay
     - 2.50 ns, or the stated time plus 0.50 ns
     - 10.50 ns, or the period less the stated time
   * - Minimum delay
     - 0.30 ns
     - -0.20 ns
   * - Drive or load
     - ``sg13g2_buf_4``
     - 10 fF


Hold repair after clock tree synthesis stops 0.1 ns above zero
(``HOLD_SLACK_MARGIN``), on top of the 0.1 ns hold uncertainty of the SDC. The
sign-off script also fails a run in which a data port has lost its minimum or
maximum delay.

The 8-port build is not laid out whole. Its synthesis gives about 3.98
million cells, far past what routes in one working day here. ``make pnr``
lays out the 16-port build unit by unit. The units of about 11,000 cells
(``atq_egs``, ``atq_flush``) are laid out whole at 16 ports, and every other
unit at 4 ports, the smallest size that elaborates. The runs of this
release and their figures are listed in the Layout table of the README.
atq_dc and atq_pmon pass, and no other unit has a passing layout on this
release. The flow settings of this release (global-route layer adjustment
of 50 % on every layer, cell rails ending at the core edge) were not used
for the atq_egs and atq_flush runs, which passed on the previous release.

The sizes at 4 ports after synthesis are listed in the following table,
from ``make pnr`` on this release. ``atq_dc`` keeps its full size at 4
ports, and atq_ing keeps state for 64 VOQs at every port count.

.. list-table::
   :header-rows: 1

   * - Unit, 4 ports
     - Cells after synthesis
   * - atq_pmon
     - 17,867
   * - atq_rasm
     - 29,420
   * - atq_dc
     - 70,685
   * - atq_plane
     - 89,382
   * - atq_rsq
     - 92,662
   * - atq_ing
     - 147,246


The whole switch is also simulated at gate level at 4 ports. The netlist was
synthesized by ``make synth SYNTH_RUNS=atq_top_4 SYNTH_BARE=atq_top_4`` in the
flow's hierarchical mode, which keeps every instance as a module of its own
(1,443,623 cells, 191,223 flops, 130 SRAM macros; 86 minutes and 4.47 GB in
Yosys), on the RTL of an earlier release, before the resequencer, flush
and scheduler changes of the previous one. With the present ``syn/config.mk`` the same command merges equal copies
instead. The netlist is simulated with the SRAM macros as in the product, read
through the PDK's behavioural macro models. ``make gate-top-reset`` starts the
netlist from unknown state in Icarus, holds ``rst_n`` low for 8 cycles, and
checks that every ``tready``, ``tvalid``, ``pready``, ``pslverr`` and ``irq`` is known
after the internal reset is released and stays known for 200 cycles. It passed
on that netlist (compile 109 s at 13.7 GB, run 106 s at 4.8 GB) and was not
run again on the previous release. 608 of the 644 data output
bits stay unknown, as the data registers and RAMs have no reset. ``make
gate-top`` runs tb_top with the C model on the same netlist in Verilator. It
has not run: Verilator exceeded a 12 GB memory limit while reading the
netlist. A 4-port run with merged copies (``make synth SYNTH_RUNS=atq_top_4
SYNTH_NETLIST=atq_top_4``) was still in ABC after 106 minutes at 1.6 GB, with
23 of its 40 modules mapped and 39 minutes spent on atq_rsq_flow, so ``make
gate-top`` has not run on a merged netlist either. The bound checkers are left
out of that build, because the netlist keeps none of the RTL names they bind
to. ``make gate-test`` and ``make gate-reset`` pass on the atq_egs and atq_flush
netlists.

10.3 Area account
-----------------

The four largest units at 16 ports are accounted for in the following
table. The structures and shares come from ``make synth-stat`` (Yosys
``stat -width`` after ``proc``, and a quick ABC mapping to the typical
library, whose cell counts are below the flow's and serve only to compare
parts of a unit). The cell counts before and after come from ``make
synth``. A saving marked measured was found by synthesizing a copy of the
module with that logic removed, so it is an upper bound.

.. list-table:: Area account of the largest units, 16 ports
   :header-rows: 1

   * - Unit
     - Main structure
     - Share of the quick mapping
     - Cells before and after (``make synth``)
     - Logic beyond what the throughput needs
   * - atq_twin
     - 64 element lookups of two lanes each, every lane narrowing each
       reachable ingress (2, 4, 8 or 16) from 16 records to a 6-bit view
       for two offers in turn (960 16-way selects, 5,760 flops); 256
       records of 46 flops; two event decoders of 23,040 decoded bits per
       plane
     - lookups 46 percent, records 28 percent, decoders 17 percent,
       measured before the shared lanes
     - 697,222 before and 360,662 after (21,309 flops), because each lane
       narrows offer l at phase 1 and offer l+2 at phase 2 into registers
       without enable or reset. The 64 lookups fell from 397,440 to 63,584
       cells and from 15,360 to 8,320 flops. The figure before was taken
       from a netlist-only run of the previous release's RTL
     - None left in the lookups. Phases 0 and 4 cannot narrow, because the
       records settle at phase 0 and the results are presented at phase 4,
       so two narrowings per element is the least that keeps every result
       registered and valid at phase 4.
   * - atq_rsv
     - 16 credit blocks of 32 counters, each counter with one 12-bit add
       and subtract for its take and twin return, one 12-bit subtract for
       the live counter and two 11-bit compares, and each block with one
       shared return subtract and two 14-bit margin sums; send schedules,
       picks and replica logic
     - credit blocks 60 percent, schedules 18 percent, picks 15 percent,
       measured before the shared return
     - 475,165 before and 447,899 after, because each credit block shares
       one return subtract and takes the raise test from the live counter
       of the cycle start (18,742 and 16,149 cells per block)
     - None left in the credit blocks. Every counter can take a grant and a
       twin return in the same cycle, and a decrease written in the cycle
       is compared on its own counter, because it may hold an increase
       written with it.
   * - atq_csr
     - 640 pre-counters of 11 bits (7,040 flops), each with its own
       incrementer, one 640-way select of 11-bit pre-counters, 16 port
       blocks of 568 configuration flops
     - pre-counters 48 percent
     - 194,641 before and 185,324 after, because the counter RAM flush and
       the APB read now share one select instead of two
     - None left: every pre-counter can take an event in every cycle. About
       99,000 of the reported cells are ABC buffers that the floorplan step
       removes.
   * - atq_rsq (per egress)
     - ``atq_rsq_flow``, 64 flows of 114 bits of state in flops, read
       through about twelve 64-way 16-bit selects
     - flow module 82 percent
     - 159,703 before and 169,124 after, because the arrival and release
       rows are now read through one-hot selects to meet timing
     - Each flow has its own lost-count subtract, add and compares, but only
       a failure of unknown flow touches every flow at once: 5,908 cells per
       egress (measured), about 86,000 for 16 egresses, not built.
