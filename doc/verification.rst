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

The hardest units have testbenches of their own: the common library, the
ingress (``atq_ing``), the resequencer (``atq_rsq``), and the scheduler
(``atq_rsv``) and switch element (``atq_se``), whose testbenches compare the
grants, the send schedule and the contention decisions with the C model
cycle by cycle. The other units carry smoke testbenches written during their
design, with expected values worked out in the testbench.

2 Make targets
==============

The targets that run tests are listed in the following table.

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
     - Verilator ``-Wall`` and slang on both shipped builds.
     - yes
   * - ``make elab``
     - Yosys with ``read_slang`` on the whole design: no latch, no
       combinational loop, no undriven or multiply driven net.
     - yes
   * - ``make measure``
     - The long measurement runs of section 4.
     - no
   * - ``make model``
     - The Murphi models of the egress ordering protocol.
     - no

3 Features and tests
====================

The features, the tests that cover them and the cover points that count
toward coverage are listed in the following table. The test names are those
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
     - first reserver equals last reserver's successor; tau 2 to N-2; search
       depth 1 and N; two picks in one slot to one VOQ
   * - Credits and quotas
     - atq_rsv unit test; top-level shaped-egress test
     - counter at zero with a pending VOQ; negative counter after a quota
       decrease; held quota increase
   * - Plane choice and send
     - top-level uniform test
     - both planes in one slot; wait on a full inlet
   * - Contention and aging
     - atq_se unit test against the model
     - aging win; full tie; each role pairing
   * - Outlet check and gap recovery
     - top-level error-injection test; atq_rsq unit test
     - gap with cells held; gap with nothing held; two losses in one gap age;
       sequence wrap during a gap
   * - Reassembly and egress scheduling
     - top-level uniform and shaped tests
     - protected bucket empty; DRR deficit carry; back-to-back packets
   * - Registers and counters
     - top-level register test
     - every PSLVERR cause; W1C with a hardware set in the same cycle;
       64-bit counter carry
   * - Reset
     - top-level reset test; atq_ing unit test
     - reset in mid-packet; AXI4-Stream and APB access in the first cycle
       after reset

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
     - SECDED, CRC-32 and FIFO against testbench references
     - passes
   * - ing
     - ingress admission, drop reasons, line rate, fetches, reset
     - passes
   * - rsq
     - resequencing, gaps, window, wrap, 14 directed cases
     - passes
   * - se
     - switch element against ``ref_se_decide`` each slot
     - passes
   * - rsv
     - scheduler against the ``ref_rsv_*`` tables each pick
     - fails (known issue)
   * - rsv_smoke, dc_smoke, pmon_smoke, plane_smoke, egress_smoke
     - designer smoke tests with testbench-side expectations
     - pass
   * - smoke, regs, counters, reset, crc, plane, gap_hold, shaped, uniform,
       hotspot
     - top level against the C model (``dv/top/tests.txt``)
     - pass on 8 ports; on 16 ports every test but reset passes
   * - drops
     - top-level admission drops
     - fails on both builds (known issue)

6 Not yet verified
==================

Replication, twin records, elimination and egress flush are not built, so
their tests, the failover target and the corner cases on twins are not run.
When replication is built, the planned top-level cases include a protected
cell whose first copy fails on a plane that is then quarantined, with its
second copy due on the good plane (design review DR-14), and a send with a
sideband made uncorrectable inside a plane (DR-09, DR-19).
The cover points of section 3 are not collected yet, because coverage is not
run. The mutation table ``dv/mutants/mutants.tsv`` is drawn and committed but
has not been run. The SymbiYosys proofs of ``make formal`` pass (section 4 of
the README) and are not in CI.
