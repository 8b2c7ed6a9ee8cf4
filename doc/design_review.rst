=============================
Antequera-SF Design Review
=============================

1 Method
========

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. They worked concrete
cases through the plan step by step, recomputed its budgets, and reported
only faults they could show with a failing case. A second review of the plan
added cases DR-14 to DR-19. Cases DR-20 and DR-21 were found by working
the replication and egress flush rules through step by step while they were
specified, and have not had an independent review. Cases DR-22 to DR-24
were found from measurements and a failing top-level test after the design
was built. Their fixes change the architecture, and cases DR-25 to DR-27
were found by an independent review of those fixes, made from the
requirements and the specification alone. Cases DR-28 to DR-34 were found
by a second such review of the forced window move of the resequencer (DR-26
and DR-27). Each fault, its fix and the test or run that
covers it are listed below. The status column says whether that test runs
today.

2 Findings
==========

The findings are listed in the following table.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 30 6 28 20 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-01
     - Singles from two busy ingresses hold one output of a stage-1 element
       every slot, and an original and a replica for that output lose every
       contention and never reach the outlet.
     - high
     - An offer whose contention counter reaches the aging limit wins
       whatever its role (interface specification 7.1).
     - atq_se unit testbench against the contention model; wait bound proved at 4 ports (make formal)
     - passes
   * - DR-02
     - Cell n of a flow is delayed in one plane past the gap age while n+1
       is held. n+1 is released with a gap, the packet is discarded and n is
       dropped as late.
     - high
     - A gap timer is armed only by the discard of a cell that was the only
       copy of its sequence number (8.1).
     - Top-level test gap_hold: GAP_AGE of one slot, an egress sink held, loaded fabric
     - passes (8 and 16 ports)
   * - DR-03
     - Eight pair identifiers per ingress committed at reservation are too
       few, and identifiers of pairs later sent single or discarded leak.
     - high
     - Twin records, 16 per ingress, are taken when the first copy's header
       is built and released when both copies are accounted for (interface
       7.5). A first send that finds none waits and counts in TWIN_WAIT.
     - atq_dc unit test (all 16 records busy: one wait, nothing lost);
       atq_twin unit test (take, release, timer release); twin checker
       (records in use equal live pairs); top-level twin_exhaust
     - unit tests pass; twin_exhaust fails (no wait produced at top level)
   * - DR-04
     - A protected pair that needs two units of one table entry waits for an
       empty entry, which misses the latency budget.
     - high
     - A pair grant and its replica pick are made in different tables of
       the same ingress, the replica as pick A of a later slot (interface
       6.2).
     - atq_rsv unit test against the model (pair grants, replica picks);
       protected latency measurement m_latency
     - model agrees; m_latency misses its target (1,170 cycles at the 99.9th
       percentile against 320)
   * - DR-05
     - A shaped egress with a class-2 backlog holds every credit of an
       ingress, so protected cells cannot enter the egress buffer.
     - high
     - Separate protected and other credit counters, one unprotected packet
       in progress per (ingress, egress), quotas of at least M + 1 and M.
     - Top-level test shaped: egress shaped to a fifth of line rate with a class-2 backlog and protected traffic
     - passes (8 and 16 ports)
   * - DR-06
     - Packets of 16 bytes or less arrive at one cell per beat, five cells per
       slot into a RAM with room for three.
     - medium
     - The ingress deasserts ``tready`` when its write path is full.
     - atq_ing unit testbench, minimum-size packets at line rate
     - passes
   * - DR-07
     - A 2x2 element with FIFO input queues saturates at 0.75 per input,
       close to the 0.64 load of the throughput target.
     - medium
     - Each input queue offers its oldest cell for each output.
     - Measurement m_load85 on the 16-port build
     - passes: 100 percent delivered at full length, no fabric drop
   * - DR-08
     - The last cells of two packets of one (ingress, egress) fail their
       outlet check. Nothing is held, the open contexts keep their credits,
       and the flows deadlock.
     - high
     - A sole-copy discard arms the gap timer even with nothing held.
     - Top-level test crc; atq_rsq unit cases of a loss with nothing held
     - passes
   * - DR-09
     - A flipped pair identifier in an unchecked sideband releases the wrong
       pair, and a flipped destination misroutes a cell.
     - high
     - SECDED on the sideband, corrected at every element input, and a
       sideband that disagrees with the header fails the outlet check.
     - Plane and switch-element testbenches flip one and two sideband bits
       inside the plane; top-level sb_flip on paired copies
     - passes
   * - DR-10
     - A quota write with credits outstanding reloads the counters and
       overfills the egress buffer.
     - high
     - A quota write changes the live counter by the difference, and a
       negative counter grants nothing.
     - atq_rsv smoke test of a quota cut; atq_rsv model testbench episode with a decrease under load
     - passes
   * - DR-11
     - Both planes reach the error threshold in one slot and both are
       quarantined.
     - medium
     - Quarantine is decided in a fixed order, plane 0 first.
     - atq_pmon smoke test with both planes crossing the threshold in one window
     - passes at unit level
   * - DR-12
     - Tables already in the ring hold two cells for an egress after a
       quarantine.
     - low
     - The cap is the number of planes in service when the table was
       cleared.
     - Cap assertions in the atq_rsv checkers, cap proved at 4 ports; top-level test plane
     - passes
   * - DR-13
     - An egress flush waits for the packet on the wire, which never ends
       while the sink holds ``tready`` low.
     - low
     - The packet on the wire is cut short with ``tlast`` and the error bit
       (interface 8.4).
     - Egress smoke test (cut-short beat with ``tready`` held low, then
       released); top-level out_flush
     - pass
   * - DR-14
     - A protected cell's first copy fails on plane 1, plane 1 is
       quarantined, and the rule that a second copy not yet sent is not sent
       cancels the good-plane copy too.
     - high
     - After a quarantine an unsent second copy is cancelled only if its
       first copy has passed the outlet check, or if it was bound for the
       quarantined plane and its first copy has not failed. Otherwise it is
       sent on the good plane (interface 7.5). The message model showed that
       the simpler rule still loses the cell when the first copy fails on
       the good plane.
     - Message model (make model); atq_dc unit test (all three one-plane
       outcomes); top-level dr14 and failover
     - pass
   * - DR-15
     - With tau even the first reserver always has the parity of N-1. With
       one plane and a hot egress the even ingresses never get a grant.
     - high
     - A weighted allowance per (ingress, egress), renewed when no ingress
       with demand has any left (6.3).
     - atq_rsv model testbench with one plane and a hot egress; measurement m_hotspot
     - every ingress granted in the unit run; m_hotspot delivers every cold
       packet, and its share figure (5.61 percent from the weight against 5)
       is within one packet of its window, so undecided
   * - DR-16
     - Two cells of one flow are lost within one gap age. After the first gap
       the flow waits for the second forever and blocks its credits.
     - high
     - A flow counts its lost cells and stays armed while any are not
       covered by a declared gap.
     - Message and pipeline models; atq_rsq unit case two_losses
     - passes
   * - DR-17
     - Quotas moved between ingresses under load: a decrease waits on a
       negative counter while an increase is used at once, and 1,032 cells
       are granted into a 1,024-cell buffer.
     - high
     - An increase is held until no counter of that egress is negative, and
       a write that makes the quotas of an egress sum above 1,024 is
       rejected.
     - atq_rsv smoke test of a held increase; atq_rsv model testbench quota-move episode
     - passes
   * - DR-18
     - After a gap with nothing held, the next packet's cells arrive out of
       order, the expected number jumps to the later one and the earlier
       good cell is dropped as late.
     - high
     - With nothing held at expiry the expected number stays, and the timer
       restarts when a cell ahead of it is held.
     - Message and pipeline models; atq_rsq unit cases
     - passes
   * - DR-19
     - A cell whose sideband is uncorrectable is discarded and its credit,
       owned by an unknown flow, leaks until an egress flush never ends.
     - medium
     - A failure with no identity sets its egress bit in UNID_STAT and
       status bit 9. An egress flush restores every credit counter of that
       egress to its quota once nothing for it is in flight, so the lost
       credit is recovered (interface 8.4).
     - Top-level flush_unid
     - pass on both builds
   * - DR-20
     - Sixteen protected cells of one ingress are half sent, each holding a
       twin record, and their second copies sit in the send schedule behind
       a first copy that waits for a record. No record is ever released.
     - high
     - A pair grant is made only while the ingress has at most 12
       outstanding pair sends, so a waiting first copy leaves at least one
       record with both copies in the planes (interface 6.2).
     - Scheduler checker on the count; atq_rsv unit test against the model;
       top-level twin_exhaust
     - checker and model agree
   * - DR-21
     - During an egress flush a pair cell is fetched new and discarded, and
       the send slot of its replica pick then fetches a VOQ that holds no
       granted cell.
     - medium
     - The ingress owes a void send slot for that egress and the replica's
       slot uses it without a fetch (interface 8.4).
     - atq_dc unit test (flush voids); top-level out_flush with protected
       traffic
     - pass
   * - DR-22
     - A 512-byte protected packet is eight cells and spends the whole
       allowance of its (ingress, egress), which all four classes share.
       The next protected packet of that ingress for that egress waits
       until every other ingress with demand for the egress has spent its
       own allowance, about 120 cells, so protected latency has no bound of
       a few tens of slots.
     - high
     - Not fixed. Taking class 0 out of the allowance was built and
       withdrawn, because it lets the ingresses of the first reserver's
       parity starve the others at a hot egress (architecture 4.4). A
       separate class 0 allowance is the open candidate.
     - atq_rsv unit test against the model; protected latency measured
       at 80 percent load (make measure, m_latency)
     - open, listed in the README
   * - DR-23
     - With the reset thresholds (VOQ_THRESH 256) the four class VOQs of a
       hot egress hold 1,024 cells, the whole ingress buffer, and packets
       for the other egresses are dropped as buffer full.
     - high
     - Reset values with which the four VOQs of one egress hold at most a
       quarter of the buffer, and a rule that software keeps when it
       changes them (interface 5.1).
     - Top-level test that bursts one ingress to one egress up to its
       thresholds while its other destinations run; hot spot measured at
       full length (make measure, m_hotspot)
     - voq_burst passes on the 8-port build; see README for m_hotspot
   * - DR-24
     - A busy flow loses one cell, and 64 more of its cells arrive before
       GAP_AGE. The cell one window ahead forces a gap, and every good cell
       of the flow that arrives while the held cells are released is
       dropped as late, so several packets more are lost.
     - high
     - The forcing cell and every good cell of the flow up to one window
       beyond it are parked during the release and delivered in order
       (interface 8.1).
     - Top-level late_window and forced_stream on both builds; atq_rsq unit
       case forced_stream; Murphi pipeline model
     - pass
   * - DR-25
     - A trial pick rule put class 0 ahead of the class round robin with no
       allowance. Class 0 spread over two egresses at 45 percent each takes
       every pick of its ingress, and that ingress's class 1 VOQ, never
       picked, keeps the allowance of its egress from reloading, which
       stops classes 1 to 3 of every other ingress there.
     - high
     - The trial rule was withdrawn before release. Any later rule that
       lets class 0 go first must bound its share of the picks.
     - atq_rsv unit test against the model
     - rule withdrawn
   * - DR-26
     - A flow loses cell 800 and holds 801 to 862. Cells 863 and 864 leave
       in one slot on different planes, 864 arrives first and forces a gap
       with the expected number set to 864, and 863, a good cell still in
       its plane, is dropped as late with its packet.
     - high
     - A forced move sets the expected number to s - SEQ_WINDOW + 1 and
       releases only the held cells below it (interface 8.1). In this case
       the new expected number is 801, nothing is released early, and 863
       is placed and delivered.
     - atq_rsq unit case forced_dr26; Murphi pipeline model; top-level
       late_window and forced_stream
     - fixed; forced_dr26 passes (make unit NAME=rsq, 16 and 8 ports), the
       pipeline model finds no error (make model), and top-level
       forced_stream passes on 8 ports. Top-level late_window stopped on
       the window check of the atq_rsq checker, whose order was then
       corrected, and has not been run since
   * - DR-27
     - The egress has one park store. A second loss in the parked range
       keeps it taken until that flow's gap timer expires (GAP_AGE slots),
       and meanwhile every cell that would force a gap on any flow of the
       egress is dropped.
     - medium
     - A parked cell is placed into the window in the cycle after the step
       that frees its position, and the store is free once the forced
       release ends, at most 5 * SEQ_WINDOW / 2 + 3 cycles after the forcing
       cell (interface 8.1). A missing cell never holds it.
     - atq_rsq unit cases forced_dr27 and forced_beyond; the checker bound
       on the time the store is taken; Murphi pipeline model
     - fixed; forced_dr27 and forced_beyond pass (make unit NAME=rsq, 16
       and 8 ports), and the pipeline model finds no error (make model)
   * - DR-28
     - Cell 100 of a flow is slow, cells 110 and 150 fail (lost count 2),
       and 164 forces a move to 101. If the move reduced the lost count by
       the numbers it skips, the count would fall for cell 100, which was
       never counted, and reach zero while a real loss is still missing, so
       no timer would run for the cells held behind it.
     - medium
     - A window move leaves the lost count unchanged (interface 8.1), so the
       timer runs while any counted loss is not covered by a declared gap.
     - atq_rsq unit case move_keeps_lost; Murphi pipeline model
     - fixed; move_keeps_lost passes (make unit NAME=rsq, 16 ports) and the
       pipeline model finds no error (make model)
   * - DR-29
     - The park store is taken by every forcing cell of a flow with cells
       held, even when no held cell lies below the new expected number and
       nothing needs to be parked. Two flows of one egress that each lost a
       cell and hold 63 cells force in one slot, and the second flow's
       forcing cell is dropped with its packet, although its position is
       free.
     - medium
     - When no held cell lies below the new expected number, the move takes
       effect at once without the store, as with nothing held. Cells at or
       above the new expected number stay held and the forcing cell is held
       at once (interface specification 8.1).
     - atq_rsq unit case forced_dr29 (two flows of one egress force in one
       slot); forced_dr26 now checks that its move takes no store
     - fixed; forced_dr29 and forced_dr26 pass (make unit NAME=rsq, 16 and
       8 ports), and top-level forced_dr26 passes on both builds against the
       reference model of the new rule (seed 1, make ci). The top-level
       forced_dr29 has not yet brought the two forcing cells into one slot
       and is listed in the README
   * - DR-30
     - Cells 100 and 105 of a flow are lost and 101 to 104 and 106 to 163
       are held. Cell 164 on plane 0 forces a move to 101, and 165 on plane
       1 in the same slot is a second forcing cell and is dropped, although
       after the move it fits the window. In the other plane order both are
       kept.
     - medium
     - Not fixed. A second forcing cell should wait in the store and be
       handled again as an arrival when the forced release ends.
     - None yet
     - open, listed in the README
   * - DR-31
     - The completion count of an egress flush (interface 8.4) counts the
       cells granted and the cells that left an outlet, not the cells still
       in the resequencer. A flush can therefore complete while a forced
       release still has held and parked cells to step, and the text gives
       no outcome for them.
     - medium
     - Flush completion also waits until the resequencer of the egress
       holds no cell and its park store is free (interface specification
       8.4). The resequencer reports its store to the flush control.
     - atq_rsq unit case flush_forced (flush during a forced release);
       atq_rsq checker (no restore while the store is taken); flush smoke
       test (the store alone holds back an idle egress)
     - fixed; flush_forced and the flush smoke test pass (make unit
       NAME=rsq, 16 and 8 ports; make unit NAME=flush_smoke), and top-level
       out_flush and flush_unid pass on 8 ports
   * - DR-32
     - Both copies of a protected cell outlive the twin record timer and are
       eliminated as stale at their outlets. An eliminated copy arms no gap
       timer, and under the default quotas (PROT 28) the flow can never send
       a cell SEQ_WINDOW ahead, so its later cells stay held until an egress
       flush. This needs a plane residence above 8,192 slots, which the
       bound of interface 7.1 allows for AGING above 4 at 16 ports.
     - medium
     - Not fixed. A stale elimination should arm the gap timer of its flow
       as a failed cell does.
     - None yet
     - open, listed in the README
   * - DR-33
     - Interface 8.1 says that a flow is not stepped in the cycle in which
       one of its cells is handled, and also that a release step and an
       arrival of the same flow in one cycle take the step first. The two
       give different outcomes for a cell that a timed gap skips in that
       cycle.
     - low
     - Not fixed. One of the two rules should be kept in the text, the one
       that the RTL and the C model follow.
     - None yet
     - open
   * - DR-34
     - The park store has no stated capacity or content, and RSQ_LATE also
       counts good cells dropped ahead of the window (DR-29, DR-30), which
       the register description does not say.
     - low
     - Not fixed. Credits bound the store to 32 entries at 16 ports and 64
       at 8 ports. Both facts should be stated in interface 8.1 and 9.1.
     - None yet
     - open

3 Status
========

The status column gives the result of the last run of each named test. The
known failures are listed in the README.
