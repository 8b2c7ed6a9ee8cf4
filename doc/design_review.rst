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
and DR-27). Case DR-35 was found from a measurement, and DR-36 by working
the plane residence bound against the twin record timer. Cases LR-1 to LR-4
were found by an independent review of the direction of a redesign of the
protected-class scheduling, and R1-1 to R1-10 by a review of that rule as
written, together with the admission and flush rules, both made from the
requirements and the specification alone. The rule is not in this release
because of R1-1 to R1-3. Cases R2-1 to R2-11 were found by such a review of
the twin record timer, the stale copy rule and the second forcing cell
(DR-30, DR-32, DR-36). Cases DR-37 to DR-41 were found by working the
scheduler's grant bound, the registered scheduler outputs and the shared twin
lookups through while they were built, and R1-11 by running the fixed rule
in the scheduler probe. Cases R3-1 to R3-6 were found by an independent
review of the quota rule of interface specification 6.4, made from the
requirements and the rule alone. Cases DR-42 to DR-47 were found by timing
the units against composed port budgets and by running the bound checkers
against legal register writes. Cases R4-1 to R4-7 were found by an
independent review of the gap sent alone, the registered sideband counts and
the wait bound under AGING writes, made from the requirements and the rules
alone. Cases R5-1 to R5-11 were found by such a review of the known-loss
count and the timer restarts that fix R4-1 and R4-2, and DR-48 to DR-51 by
reading the resequencer, reassembly and twin records for other places of
the same cause. Cases DR-52 to DR-55 were found by reading every unit, bound
checker, model and proof harness for other ages and counts that can pass
their modulus, after the gap timer fault DR-48. Cases R6-1 to R6-11 were
found by an independent review of the move of the egress flush mask from
the ingress pending flags into the scheduler, made from the requirements
and the rule alone. Each fault, its fix and the test or run that covers it are listed
below. The status column says whether that test runs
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
     - The last cells of two packets of one (ingress, egress) fail their outlet
       check. Nothing is held, the open contexts keep their credits, and the
       flows deadlock.
     - high
     - A sole-copy discard arms the gap timer even with nothing held. A timer
       that expires with nothing held sends its gap to reassembly alone when
       the known-loss count of the flow is above zero, which discards the open
       packet and returns its credits, so a flow whose expected cell is lost
       with known identity never keeps credits on which its own recovery
       depends (8.1, 8.2).
     - Top-level tests crc and last_lost; atq_rsq unit cases gap_nothing_held,
       last_lost and late_give_back
     - fixed; unit cases pass at 8 and 16 ports, crc and last_lost pass at 8
       and 16 ports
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
     - Cells 100 and 105 of a flow are lost and 101 to 104 and 106 to 163 are
       held. Cell 164 on plane 0 forces a move to 101, and 165 on plane 1 in
       the same slot is a second forcing cell and is dropped, although after
       the move it fits the window. In the other plane order both are kept.
     - medium
     - A good cell of the forced flow beyond the window above the current
       target moves the target, and the held and parked cells below the new
       target are released in order (interface specification 8.1).
     - atq_rsq unit case forced_dr30 in both plane orders; top-level
       forced_dr30
     - fixed; forced_dr30 passes (make unit NAME=rsq, 16 and 8 ports) and
       top-level forced_dr30 passes on 8 ports (make test-top)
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
       timer, and under the default quotas the flow can never send a cell
       SEQ_WINDOW ahead, so its later cells stay held until an egress flush.
     - medium
     - A stale copy is decided by its sequence number. It is kept as a good
       cell when it is at or ahead of the expected number and its number is
       neither held nor parked, and eliminated otherwise, so the first stale
       copy delivers the cell (interface specification 7.5, 8.1). The record
       timer also takes its period from AGING (DR-36), so a copy becomes
       stale only through a fault.
     - atq_rsq unit cases stale_first, stale_released, stale_held,
       both_stale, stale_behind and stale_parked; top-level stale_pair, which
       forces the record timer tick with pairs in the planes
     - fixed; the unit cases pass (make unit NAME=rsq, 16 and 8 ports) and
       stale_pair passes on 8 ports (make test-top)
   * - DR-33
     - Interface 8.1 said both that a flow is not stepped in the cycle in
       which one of its cells is handled and that a release step and an
       arrival of the same flow in one cycle take the step first.
     - low
     - The rule that the RTL follows is kept: a flow is not stepped in the
       cycle in which its cell is handled or in its lookup cycle (interface
       specification 8.1).
     - atq_rsq checker assertions on the step and arrival cycles
     - fixed in the text; the checker runs in the atq_rsq unit testbench
   * - DR-34
     - The park store had no stated capacity or content, and RSQ_LATE also
       counts good cells dropped ahead of the window, which the register
       description did not say.
     - low
     - Interface 8.1 states the store's capacity (SEQ_WINDOW entries, at most
       SEQ_WINDOW / 2 in use) and that RSQ_LATE includes good cells dropped
       ahead of the window.
     - none (text)
     - fixed in the text
   * - DR-35
     - A cell of a pair grant whose first copy has left while its second copy
       waits for a replica pick at a congested egress still counted against
       VOQ_THRESH and CLASS_THRESH. m_hotspot (16 ports, seed 1) dropped a
       packet at port 6 for the VOQ threshold that the model did not allow.
     - medium
     - Interface 5.1 states when every kind of cell stops counting and when
       its place is freed. A cell of a pair grant stops counting when its
       first copy is taken, and atq_ing follows it.
     - atq_ing checker assertions a_queued_listed, a_ungranted_listed,
       a_class_sum, a_kept_listed and a_idle_counts_zero in every unit and
       top-level test; drained-count check of the atq_ing unit testbench;
       top-level half_sent; m_hotspot
     - fixed; the unit testbench, half_sent and m_hotspot on 8 ports pass.
       m_hotspot has not been run again on 16 ports
   * - DR-36
     - The twin record timer released a record after 8,192 to 16,384 slots,
       while the plane residence bound of interface 7.1 exceeds 8,192 slots
       for AGING above 4 on 16 ports and above 10 on 8 ports. At the reset
       AGING of 16 a copy could outlive its record and be looked up in a
       record of a later pair.
     - high
     - The tick period is taken from AGING by a constant table, always above
       the residence bound, and AGING is limited to 1 to 20 with larger
       writes clamped. A raise applies to the timer at once and a lowering
       after a whole period of the larger value (interface specification 7.1,
       7.5, 9.1).
     - twin_smoke cases on the period at the largest AGING; atq_twin checker
       assertion that no record is released while one of its copies is in a
       plane; top-level aging_worst
     - fixed; twin_smoke, the checker and aging_worst pass on 8 ports
   * - DR-37
     - The shipped allowance rule stated no grant bound. At 16 ports and tau
       2, every ingress sends class 0 to one egress, or the odd ingresses
       send class 0 and one even ingress class 1 there, on one plane and on
       two.
     - medium
     - The bound B_i of interface specification 6.3, 288 slots at N = 16 and
       136 at N = 8 at the reset registers, for senders that each offer one
       VOQ, keep credit and stay within the pair-send limit.
     - atq_rsv unit bound cases on both builds, one and two planes, tau 2
       and N/2 (worst 80 of 288 and 40 of 136 slots)
     - fixed; make unit NAME=rsv passes on seeds 1 to 4
   * - DR-38
     - The bound of 6.3 assumes that no sender is at the pair-send limit. At
       16 ports, tau 8, two planes and every ingress sending class 0 to one
       egress, only ingresses 7 and 15 are first reservers and the limit is
       reached in 24 percent of the cycles.
     - low
     - Not fixed. A bound that charges the slots spent at the limit is still
       needed. The worst wait measured is 116 slots.
     - atq_rsv bound case at tau N/2
     - open; the case runs and its waits are printed, not checked
   * - DR-39
     - The bound of 6.3 does not cover an ingress that also has eligible
       VOQs of other classes or egresses, where the class round robin and the
       search window choose at a pick with room.
     - medium
     - Not fixed. It needs a wait bound of the class round robin (R1-6).
     - none yet
     - open
   * - DR-40
     - With the grant driven from a register, a grant reached atq_ing one
       cycle after its pick. If an ingress flush started in the pick cycle,
       the VOQ was hidden in the cycle the grant arrived, its masked
       last-cell flag read 0, and a one-cell packet left its in-progress lock
       set. The flush sequence of atq_ing also read its start and pending
       flags from before the arriving grant, so it could hide or cut a VOQ
       by its old state.
     - high
     - The last-cell flag has no flush mask and is read in the cycle the
       grant arrives, and the flush sequence takes the arriving grant into
       its flags (architecture 3.1).
     - atq_ing checker assertion a_grant_last_flag; atq_ing unit case that
       sweeps a flush start around a one-cell grant, which fails on the
       masked flag
     - fixed; make unit NAME=ing passes
   * - DR-41
     - With two lookup lanes per element, a cancel at phase 1 would change a
       record between the phase 1 and phase 2 narrowings, so offers l and
       l+2 of one element would read different records.
     - low
     - A cancel is raised at phases 2 to 4 only, as atq_dc already does
       (architecture 3.12, 3.13).
     - atq_twin checker assertions a_no_cancel_at_phase1 and a_result0/1,
       which compare every result with a lookup in the records of phase 1
     - fixed; twin_smoke, plane_smoke and 18 top-level tests on 8 ports
       pass
   * - LR-1
     - A protected allowance of its own starves the other parity. At 16 ports
       and tau 2 the odd ingresses send only protected traffic to egress 0
       and ingress 2 sends class 1 there. The odd ingresses exhaust and
       reload their protected allowance together, no table reaches ingress 2
       below the cap, its class 1 demand keeps the shared allowance of egress
       0 from reloading, and classes 1 to 3 of every other ingress stop
       there.
     - high
     - Class 0 is charged to the shared allowance and alone may overdraw it
       to a programmable floor, and a reload adds the weight allowance,
       capped, instead of setting it.
     - atq_rsv unit testbench, this case on one plane and on two, with a
       stated grant bound for every ingress and class with demand
     - the shipped rule has no protected allowance of its own. Its grant
       bound (interface specification 6.3) is checked by the atq_rsv bound
       cases of this case on one and two planes, which pass (make unit
       NAME=rsv, seeds 1 to 4)
   * - LR-2
     - The class round robin splits a protected packet's grants. With weights
       8, 4, 2, 2 and three class 0 counts left, three pair grants go out,
       classes 1 to 3 take the next eight picks, and the rest of the packet
       follows four slots later. Two protected packets of one ingress to
       different egresses alternate through the class 0 pointer.
     - high
     - Class 0 is charged once per packet in the round robin, and its VOQ
       pointer is held on a packet until its last cell is granted.
     - m_latency per-step figures (make sched-probe, make measure); atq_rsv
       unit case with two protected packets to two egresses
     - open; the protected-class rule is not in this release (R1-3 shows that
       the hold as written delays protected traffic to idle egresses)
   * - LR-3
     - A lower integer cap for unprotected grants is a cap of 1 on two planes
       and 0 on one. Two ingresses sending class 1 to one egress at 70
       percent each get 80 percent of line rate, and a quarantine stops all
       unprotected traffic.
     - medium
     - Fractional precedence, for example the last unit of an entry kept for
       class 0 from the first N/2 reservers of a table, off with one plane.
     - m_load85, m_hotspot and m_failover at full length on the final rule
     - open; the protected-class rule is not in this release (R1-2 and R1-5
       show faults in the precedence rule as written)
   * - LR-4
     - Wording the table invariant as planes in service contradicts DR-12. A
       table cleared with cap 2 takes a pair, a plane is quarantined, the
       next reserver grants a single, and the slot carries two cells with one
       plane in service.
     - low
     - The invariant keeps the requirements' wording: no table grants more
       cells to an egress than the cap set when it was cleared, and a
       quarantine in the middle of a table's round leaves its cap.
     - atq_rsv table proof (make formal) and the a_target_cap assertion of
       the atq_rsv checker, with quarantine in mid-traffic (top-level
       failover)
     - fixed in the text of interface 6.1; the proof and the checker pass
   * - R1-1
     - Under the proposed overdraw rule a class 0 debt is never repaid while
       another ingress keeps demand. At 8 ports and tau 2, ingress 1 sends
       class 0 and class 1 to egress 2 and ingress 0 sends class 1 there.
       After the first reload ingress 1's allowance cycles between 8 and -24
       through class 0 alone, and its class 1 gets no grant in 4,000 slots.
     - high
     - While the allowance of (i, e) is at or below zero, class 0 of (i, e)
       stays a candidate only while classes 1 to 3 of (i, e) have no demand.
     - directed 8-port atq_rsv case against the model; assertion that no
       allowance stays below zero across two reloads while classes 1 to 3
       have demand
     - fix run in the scheduler probe on a copy of the reference model
       (architecture 4.7): class 1 waits at most 109 slots, against no grant
       in 36,000 slots without it. It costs 150 to 180 cycles of the
       protected 99.9th percentile. The rule is not in this release
   * - R1-2
     - The proposed precedence rule locks an ingress's own classes 1 to 3 out
       of the only table position where it finds room. At 16 ports, tau 2,
       PROT_RESERVERS 8, the odd ingresses overload egress 5 with one-cell
       protected packets and ingress 1 also sends class 1 there. Class 1 gets
       no grant in 4,000 slots.
     - high
     - The room for classes 1 to 3 is not reduced while the ingress's own
       class 0 VOQ for that egress is a candidate.
     - directed 16-port atq_rsv case against the model
     - fix run in the scheduler probe on a copy of the reference model
       (architecture 4.7): class 1 waits at most 120 slots, against no grant
       in 36,000 slots without it. The rule is not in this release
   * - R1-3
     - The proposed protected hold does not give way while its egress is
       congested in the tables, so protected traffic of the same ingress to
       an idle egress waits up to 187 slots.
     - high
     - The hold also gives way at any pick where its VOQ is a candidate but
       the table's count for its egress is at the room.
     - directed test of protected latency to the idle egress against a stated
       bound
     - fix run in the scheduler probe on a copy of the reference model
       (architecture 4.7): the idle egress waits at most 9 slots, against 179
       without it. The rule is not in this release
   * - R1-4
     - The admission thresholds let a stalled egress take the class space of
       the others. With VOQ_THRESH 64 and CLASS_THRESH 64, a stalled egress 3
       holds 48 queued class 1 cells, and every 24-cell class 1 packet to an
       idle egress is dropped for the class threshold.
     - medium
     - Not fixed. Interface 5.1 should require every CLASS_THRESH to be at
       least VOQ_THRESH + 24 and state how many stalled egresses a setting
       tolerates.
     - admission test with one and three stalled egresses and traffic of the
       same class to another egress
     - open
   * - R1-5
     - The unit count of the proposed precedence rule holds only when
       gcd(tau, N) is 2. At 16 ports, tau 8 and PROT_RESERVERS 12, eight
       ingresses are always first reservers and get 1 unit per slot, below
       line rate.
     - medium
     - State the count as 2 - k/m with m = N / gcd(tau, N), and limit
       PROT_RESERVERS.
     - register test of the rejections; single-flow line-rate test for every
       accepted tau
     - open; the protected-class rule is not in this release
   * - R1-6
     - The class pointer rule "p stays on the chosen class" is ambiguous when
       the class at p is not eligible, and the stated wait bound for a class
       0 packet fails under one reading.
     - medium
     - Define p exactly and state the wait bound as 2(w1 + w2 + w3).
     - model cross-check with classes made ineligible at random picks
     - open; the present RTL and model agree bit-exactly, and the text is to
       be made exact with the protected-class rule
   * - R1-7
     - An egress flush falls between a pair grant and its first fetch. The
       replica's void send slot was named neither in the flush count of 8.4
       nor in the pair-send count of 6.2, so OUT_FLUSH could stay set and the
       pair-send count could keep one per such pair.
     - medium
     - The RTL already counts the void slot in both, and interface 6.2 and
       8.4 now say so.
     - flush_smoke and dc_smoke 16-round void-slot cases; atq_dc checker
       assertions a_void_slot_no_fetch and a_void_slot_reported
     - passes (make unit NAME=flush_smoke, make unit NAME=dc_smoke)
   * - R1-8
     - SCHED_EN is cleared while replicas are owed. Replica picks go on, and
       a TAU write N slots later is accepted while tables still hold counts,
       so three cells of one egress fall in one send slot.
     - medium
     - A TAU write is accepted only while CTRL.SCHED_IDLE is set, that is
       SCHED_EN clear, no replica owed and N slot starts since the last pick
       (interface specification 6.2, 9.1).
     - atq_rsv checker assertions a_idle_tables_empty and a_tau_change_idle;
       unit csr case with the scheduler busy; top-level tests that change tau
       wait for SCHED_IDLE
     - fixed; make unit NAME=csr passes, and the top-level tests that change
       tau pass on 8 ports
   * - R1-9
     - The bound on half-sent cells was given as 24 in 5.1 and 15 in 6.2,
       while the pair-send limit gives 14.
     - low
     - One bound of 14 is stated in 5.1 and 6.2, with the place figures 270
       and 754.
     - atq_ing checker assertion on the kept table
     - fixed in the text
   * - R1-10
     - The order of a flush restore clearing the protected hold and a grant
       setting it in the same cycle is not stated.
     - low
     - State that a hold written by a grant in the restore cycle is kept.
     - directed test with a restore timed to a class 0 grant
     - open; the protected-class rule is not in this release
   * - R1-11
     - With the fixes of R1-1 to R1-3, a protected packet is charged once in
       the class round robin for all its cells. At 8 ports, with ingress 1
       sending 80 percent protected packets to egress 2, its class 1 receives
       3.6 percent of the egress, against 19.8 percent under the shipped
       rule.
     - medium
     - None, because the rule is not in this release. Its best figure in the
       probe, 603 to 652 cycles at the 99.9th percentile, misses the target
       (architecture 4.7).
     - ``make sched-probe PROBE_ARGS="-case debt"`` on the trial copy of the
       model
     - open; the rule is not in this release
   * - R2-1
     - A window move leaves the lost count unchanged (DR-28). In the DR-30
       case the count stays at 1 after the gap at 105 is declared, so the
       flow stays armed, and a later fault-free cell delayed beyond GAP_AGE
       is skipped and dropped as late.
     - medium
     - Not fixed. At a move the count could become max(count - skipped,
       min(count, free window positions below s)).
     - DR-30 directed test that checks the lost count after each move and
       gap, followed by a delayed fault-free cell
     - open
   * - R2-2
     - The text gives no release for a move that takes effect at once when
       the new expected number is already held.
     - medium
     - Not fixed. State that the run at the new expected number is released
       in ordinary steps.
     - single loss, full window, one forcing cell, then no traffic
     - open; not checked against the RTL
   * - R2-3
     - A loss with no identity is not counted in any flow's lost count. Cell
       100 is lost with no identity and 110 with a known identity, the gap at
       100 takes the count to zero, and 110 never gets a timer.
     - medium
     - Not fixed. An unknown-flow failure could set a per-flow flag that
       keeps the flow armed and absorbs the first number its next gap skips.
     - directed test with a no-identity failure at 100 and a known failure at
       110
     - open
   * - R2-4
     - Both copies of a pair fail in one cycle, or the first copy fails in
       the send slot of a second copy that is cancelled for a plane out of
       service. If each event reads the record as it stood before the other,
       neither arms the gap timer.
     - medium
     - Both copies failing in one cycle was already handled, because the
       plane 1 copy takes the plane 0 failure of the same cycle. A cancel in
       the cycle of its twin's failure now counts as a lost twin in the
       record, so the failure is a sole-copy discard. In the switch the
       outlet verdict at phase 0 comes before the send check at phases 1 to
       3, so that case arises only at the record's own interface.
     - twin_smoke cases for both orders; atq_twin checker assertion
       a_one_sole_per_lost_pair
     - fixed; twin_smoke passes (make unit NAME=twin_smoke). No top-level
       case yet
   * - R2-5
     - A stale copy whose record was reused by a later pair updates that
       pair's record through its moves and verdicts, which can lead to the
       later pair's copy being dropped for lag or eliminated with no timer.
     - medium
     - Not fixed. Tag each copy with a generation bit and ignore updates with
       a mismatched tag. With the record timer of DR-36 a copy becomes stale
       only through a sideband fault that decodes to a live pair.
     - top-level test with a sideband error that decodes to a live pair
     - open
   * - R2-6
     - A third forcing cell arrives while a parked cell already waits for the
       position it would be parked at, and the text allows two outcomes.
     - low
     - Not fixed. The drop as a lost cell should take precedence, with the
       target still moved.
     - directed atq_rsq case in both plane orders
     - open
   * - R2-7
     - A stale duplicate that stays more than 32,768 slots in a plane looks
       ahead of the window after the sequence wraps and is delivered again.
       The residence bound allows this from AGING 8 on 16 ports.
     - low
     - Not fixed. Eliminate a stale copy whose timestamp is 2^15 or more
       slots old.
     - formal or directed test
     - open
   * - R2-8
     - The only remaining copy of a cell, stale and behind the expected
       number, counts in RSQ_ELIM, so the loss is not visible to software.
     - low
     - Not fixed. A counter of its own for eliminated stale copies.
     - counter check in the stale tests
     - open
   * - R2-9
     - A write of 0 to AGING was not covered by the record timer table.
     - low
     - None needed. Interface 9.1 already refuses a write of 0 to AGING, and
       the period table covers 1 to 20.
     - csr unit case that refuses AGING 0
     - passes (make unit NAME=csr)
   * - R2-10
     - If a raise of AGING were compared with the register rather than the
       timer's own copy, alternating writes of 19 and 20 would restart the
       period each time and a leaked record would never be released.
     - low
     - Raises were already compared with the timer's own copy, but every
       lowering write restarted the period. Now only a value above the
       timer's copy restarts it, and a lowering applies at a tick only when
       AGING has not changed since the previous tick.
     - twin_smoke case alternating AGING 10 and 11 on the 8-port unit
     - fixed; twin_smoke passes
   * - R2-11
     - A link that corrupts both CRC and sideband can leak all 16 records of
       one ingress before its plane is quarantined, when PMON_THRESH is 16 or
       more. Its protected pairs then wait for the record timer, up to 66 ms
       at the reset AGING on 16 ports.
     - medium
     - Not fixed. When a plane out of service becomes empty, every copy still
       recorded on it is treated as failed.
     - plane monitor test that corrupts a link until quarantine
     - open
   * - R3-1
     - At 16 ports, 16 ingresses with classes 1 to 3 share 576 OTHER cells
       of a hot egress, 12 per (ingress, class), so the egress DRR cannot
       keep a packet of each queued. A cell-level model of the credits gave
       25 to 41 percent error for any OTHER rule.
     - high
     - No RTL change. Interface specification 6.4 states the limit. The
       shares over all classes are kept, because the allowance of 6.3 sets
       the grants of a congested egress.
     - m_hotspot_weights (16 ports)
     - shares over all classes within 1.11 percent; the shares of classes 1
       to 3 alone depart by up to 35 percent and are not checked (open)
   * - R3-2
     - A flat 24 credits per ingress plus a proportional share of 192 cells
       misallocates. With IN_WEIGHT 1, 2, 3 and 4 on four ingresses, the
       weight-4 ingress was 19 percent low in the model.
     - medium
     - The rule is OTHER(i, e) = min(S, max(24, floor(t * IN_WEIGHT[i] /
       W))) with the largest t whose quotas fit in 1024 - P (6.4).
     - share_weights on the rule's quotas, which also checks the worked
       examples of 6.4
     - fixed; passes on 8 ports (0.37 percent) and 16 ports (4.44 percent)
   * - R3-3
     - Equal weights at N = 8 were taken to give min(64, 80) = 64, not the
       reset 80.
     - low
     - None needed. SEQ_WINDOW is 1024/N, 128 at N = 8, and 6.4 now states
       it for both builds.
     - share_weights at 8 ports writes OTHER 128 and reads back 80 for
       equal weights
     - passes
   * - R3-4
     - The quotas depend on the PROT quotas but were rewritten only when a
       weight changed, so a PROT raise could be refused for the sum.
     - low
     - The rule is applied again on every PROT or IN_WEIGHT change, with
       the registers whose sum falls written first (6.4).
     - share_weights raises one PROT quota through the rule
     - fixed; passes on both builds
   * - R3-5
     - No settling bound is stated after a weight change. A quota lowered
       from 58 to 32 leaves a counter at -26, and the increase of another
       ingress is held until it recovers.
     - low
     - 6.4 says that the new shares are reached once the cells above the
       lowered quotas have left the egress. No bound is given.
     - none yet (a weight swap in mid-traffic)
     - open
   * - R3-6
     - A quota below 56 caps a lone flow below line rate at 16 ports, and
       6.4 gives no figure for it.
     - low
     - None yet. 6.4 gives the quotas for line rate (60 and 49).
     - m_single measures the reset quota
     - open
   * - DR-42
     - The port budgets did not compose. Each unit was timed with 2.5 ns of
       every port path given to its neighbour, so a unit could use 9.75 ns
       after an input while its neighbour used 9.75 ns before the matching
       output. atq_rsv at 16 ports used about 9.7 ns after ``voq_pending``,
       which atq_ing forms from four terms after its registers. For hold,
       every receiver assumed inputs at 0.30 ns that no sender was checked
       to keep.
     - medium
     - The SDC splits every unit boundary: the sender reaches its port by
       2.0 ns, the wire takes 0.5 ns and the receiver sees the input at
       2.5 ns. Interfaces whose sender output comes from a RAM macro or
       from an input of the same cycle get a stated time in a table of the
       SDC, which both ends read. Every output is held until 0.3 ns, the
       input minimum of every receiver.
     - ``make synth`` estimates of every unit at 4 ports, and of atq_egs,
       atq_flush and atq_rasm at 16 ports, under the shipped SDC
     - every unit meets its side at 4 ports; the 16-port estimates of the
       larger units are not taken under the split (see the README)
   * - DR-43
     - The synchronous reset left one register and reached every unit
       through an untimed net (445,551 flops at 8 ports), so units could
       leave reset in different cycles and be out of step with the slot
       counter.
     - medium
     - Every unit instance takes its own copy of the last reset stage. The
       copies are loaded from one stage and release on one edge, and each
       drives only its own unit's ``rst`` port, which the unit's run times
       as an ordinary input.
     - top-level tests reset and reset_first_apb; unit layouts time the
       reset port to every register
     - fixed; reset and reset_first_apb pass (8 ports)
   * - DR-44
     - The layouts were timed again against the SDC that each run wrote for
       itself, so a layout made under older constraints passed on them.
     - low
     - Sign-off reads the shipped SDC, and the layout report fails a run
       whose sign-off SDC differs from it.
     - ``make pnr`` of atq_egs and atq_flush at 16 ports
     - see the layout rows of the README
   * - DR-45
     - Under the composed budgets the sideband event counts of a plane
       followed the inlet valids, which atq_dc drives late in the cycle,
       and atq_csr added them into its counters in the same cycle. The path
       through three units missed the period by about 0.4 ns at 4 ports.
     - low
     - The plane registers the counts, so SB_COR and SB_UNC count in the
       cycle after the header beat (7.2).
     - atq_plane checker assertion a_sb_counts_after_header; top-level
       tests sb_flip and counters
     - fixed; plane_smoke, sb_flip and counters pass (8 ports)
   * - DR-46
     - The bound assertion of the switch-element wait compared the losses
       since an offer began with the AGING of the current cycle. With AGING
       lowered from 20 to 1 to 6 while offers wait, it fired on legal input.
     - low
     - Each loss is held to the AGING of its own decision, so a wait is
       bounded by the largest AGING in force during it. The proof takes
       AGING as a free nonzero input.
     - atq_se unit case that lowers AGING in mid-wait; top-level test
       aging_lower; se proofs
     - fixed; se unit testbench and se proofs pass
   * - DR-47
     - The service bound of a resequencer flow counted the cycles of an
       egress flush, in which held cells are discarded one per pick at
       phases 1 to 3 only, and the cycles in which a forced release takes
       the pick. It fired on legal input at 8 and 16 ports.
     - low
     - The service bound leaves out flush cycles and forced-release picks.
       A separate assertion bounds the flush by its discard pace.
     - atq_rsq unit case flush_ready; top-level test flush_gap
     - fixed; rsq unit testbench passes at 8 and 16 ports
   * - R4-1
     - A flow armed by a failure of unknown identity, or one that keeps its
       lost count after a window move, has not lost its expected cell. When its
       open packet's next cell comes more than GAP_AGE after the timer starts
       (for example an ingress waiting for credit at a shaped egress), the gap
       sent alone discards a good packet, protected ones included.
     - high
     - Each flow keeps a known-loss count beside its lost count. It rises at a
       failure of its own known flow, at a good cell dropped as lost and at a
       late cell, falls by one for each number skipped by a timed gap, a window
       move or a forced release, and is left alone by a failure of unknown
       identity. A gap is sent alone only while it is above zero, and a known
       failure with nothing held restarts the timer (8.1).
     - Top-level tests armed_pause, blind_pause and loss_rounds; atq_rsq unit
       cases move_pause, blind_pause and late_give_back; proof rsq_gap; Murphi
       model atq_rsq_pipe
     - fixed; armed_pause and blind_pause fail on the RTL before the fix and
       pass after it at 8 and 16 ports
   * - R4-2
     - The timer of an armed flow runs from the arming or from the last move of
       the expected number, not from the arrival of the held cell. A cell sent
       just before a held cell on a slow plane can be skipped by the gap and
       dropped as late, and when the lost count then reaches zero with a later
       loss still ahead, that loss has no timer.
     - high
     - A cell held with no held cell between the expected number and it
       restarts the timer in every state but stopped, the pending state
       included, so a timed gap comes at least GAP_AGE slots after its lowest
       held cell arrived (8.1).
     - atq_rsq unit cases hold_restart and pend_hold; checker assertion
       a_gap_held_age
     - fixed; both cases fail on the RTL before the fix and pass after it at 8
       and 16 ports
   * - R4-3
     - Both copies of a pair fail, or the original fails and the replica is
       dropped for lag in the next cycle, and nothing arms.
     - high
     - No change. Both failures in one cycle arm through the plane 1 copy
       (R2-4), and a copy is dropped for lag only when its twin has passed
       its outlet check (7.5), which a failed copy never does.
     - twin_smoke cases of R2-4
     - not a fault of the specification
   * - R4-4
     - Credits of cells flushed from an egress could return after the flush
       reset the counters, and the ingress sequence numbers could stay.
     - medium
     - No change. Credit returns for the egress are ignored while the flush
       runs, and completion clears the sequence state at both ends (8.4).
     - out_flush, flush_gap
     - not a fault of the specification
   * - R4-5
     - A gap sent alone while no packet of its flow is open, or during a
       run of discarded cells, can be counted or not in RASM_DISC.
     - low
     - RASM_DISC counts a gap sent alone only when it discards an open
       packet (8.2).
     - atq_rsq unit case last_lost; top-level test last_lost
     - open; the case of a discard run is not stated
   * - R4-6
     - The cycle from which a new AGING applies and the owner of a
       contention count when a cell leaves without winning are not stated.
     - low
     - A write applies from the cycle after its access phase (9.1). The
       owner of the count is not stated.
     - none
     - open
   * - R4-7
     - An uncorrectable sideband is forwarded unchanged, so it can be
       counted in SB_UNC once per stage.
     - low
     - Not changed. SB_UNC counts uncorrectable words at every element
       input that finds one.
     - sb_flip
     - open; the count per stage is not stated
   * - R5-1
     - A protected copy fails after its twin was delivered and arms the flow,
       so a gap sent alone discards a good protected packet.
     - high
     - No change. A failed copy whose twin has passed arms no timer (7.5), and
       the text of 8.1 now says so.
     - repl and twins_same_cycle
     - not a fault of the specification
   * - R5-2
     - A PROT quota above SEQ_WINDOW credits would let more than SEQ_WINDOW
       numbers of a protected flow be out at once, so a move could skip a slow
       copy.
     - low
     - No change. QUOTA rejects a PROT or OTHER quota above SEQ_WINDOW (9.1),
       and a pair takes two credits.
     - regs
     - not a fault of the specification
   * - R5-3
     - A good cell dropped as lost also counts in RSQ_LATE, so a count keyed on
       RSQ_LATE raises the known-loss count twice.
     - medium
     - 8.1 states that a late cell for the count is one that counts in RSQ_LATE
       and not as lost, and that a cell never raises the count twice.
     - checker assertion a_known_count; proof rsq_gap
     - fixed
   * - R5-4
     - An expiry and a hold or a known failure of the same flow in one cycle:
       the wait of the expiry can overwrite the restart and leave a held cell
       with no timer.
     - medium
     - A restart takes precedence over an expiry in the same cycle (8.1).
     - checker assertion a_restart; proof rsq_gap; a planted fault in the
       Murphi model
     - fixed
   * - R5-5
     - A restart at every known failure postpones a timed gap without bound
       while later cells of the flow keep failing.
     - medium
     - A known failure restarts the timer only while nothing is held. With
       cells held the move of the expected number that empties them restarts it
       (8.1).
     - checker assertion a_restart
     - fixed
   * - R5-6
     - The widths of the two counts are not stated, and a count that wraps
       stops the timer of a flow with held cells.
     - medium
     - Both counts are 16 bits and saturate at 2^16 - 1 (8.1).
     - checker assertion a_known_count
     - fixed
   * - R5-7
     - An egress flush that leaves the known-loss count can discard the first
       good packet after it.
     - medium
     - The flush clears the known-loss counts with the other sequence state
       (8.4).
     - flush_gap
     - fixed
   * - R5-8
     - A cell removed from a quarantined plane reaches no egress, so its flow
       neither arms nor sends a gap alone.
     - medium
     - No change. A plane out of service drains through its outlet checks
       (7.4), so every cell in flight on it reaches its egress as a good or a
       failed cell.
     - plane, m_failover
     - not a fault of the specification
   * - R5-9
     - A count that falls at a forced move and again at its steps takes a
       skipped number off twice.
     - low
     - 8.1 states that the count falls once for each number, at the step or
       move that skips it.
     - checker assertion a_known_count
     - fixed
   * - R5-10
     - A loss of unknown identity leaks its credit, and a timed gap that skips
       its number takes one off the known-loss count, which can leave a later
       known loss of the flow without its gap sent alone.
     - low
     - Stated in 8.1 as part of the known limit of a loss of unknown identity
       (7.3). The open packet waits until a timed gap of the flow or an egress
       flush.
     - none
     - open; known limit, listed in the README
   * - R5-11
     - The example of a second forcing cell holds 65 cells of one flow, more
       than its credits allow.
     - low
     - Cell 164 of the example is lost too (8.1).
     - none, a text change
     - fixed
   * - DR-48
     - With GAP_AGE at 65,524 or above (16 ports) or 65,530 or above (8 ports),
       the age of a running timer stays at or above GAP_AGE for fewer cycles
       than the scan takes to visit all flows, and the scan can miss the expiry
       on every turn of the slot count, so the held cells of the flow wait
       until an egress flush.
     - medium
     - The resequencer keeps a turn bit above the slot count, formed from the
       count in the wrap cycle itself, and every gap timer stores it with its
       start slot. The scan compares a 17-bit age with GAP_AGE, so a running
       timer stays at or above any GAP_AGE from 1 to 65535 for at least 65,537
       slots and the scan finds every expiry within 4N cycles.
     - atq_rsq unit case gap_age_top; top-level test gap_age_top; checker
       assertions a_expiry_due and a_expiry_age; proof rsq_expiry
     - fixed
   * - DR-49
     - A window move skips the number of a slow good cell when a later cell of
       the flow was lost and its credit returned, so a good packet is lost (8.1
       states that such a cell is late).
     - high
     - Not fixed. A failed cell could keep its credit until its number is
       released or skipped, so that no cell can land beyond the window.
     - none
     - open, listed in the README
   * - DR-50
     - A failure of unknown identity adds one to the lost count of every flow
       of every egress, and only a timed gap of the flow takes it off, so after
       one such failure the flows stay armed until their egress is flushed, and
       a timed gap can skip a slow cell whenever the fabric delay difference
       exceeds GAP_AGE. At AGING 10 or more on 16 ports the plane residence
       bound exceeds the largest GAP_AGE.
     - medium
     - Not fixed. The known-loss count keeps the gap sent alone off such flows,
       and a timed gap waits GAP_AGE from its lowest held cell.
     - none
     - open, listed in the README
   * - DR-51
     - A copy of known identity fails while its twin is in flight, so it arms
       nothing, and the twin then fails with no identity, so the cell raises no
       known-loss count although its flow was known.
     - low
     - Not fixed. Part of the known limit of a loss of unknown identity (7.3,
       8.1).
     - none
     - open; known limit, listed in the README
   * - DR-52
     - The send schedule of atq_rsv reads its lag behind the slot count from
       the sign of a 16-bit difference. When the data path stops its read
       pointer for 32,768 slots or more, which a twin record held for up to two
       timer periods allows (R2-11, at the reset AGING on 8 ports), the lag
       reads as negative, so grants resume while the pointer is behind and the
       ingress sends nothing until the difference wraps, up to 32,768 slots
       later. No cell is lost.
     - medium
     - Not fixed. A late flag set when the lag reaches N and cleared only when
       the pointer steps to within N, or a saturating count of slots behind.
     - none
     - open, listed in the README
   * - DR-53
     - The bound of 8N cycles on a gap after GAP_AGE slots (8.1) covers the
       scan and one round of the pick. A timer started at phase 0 of a slot
       can reach the pick one cycle after it, and while a forced release of
       another flow takes the pick the wait grows to about 14N cycles. The
       checker counts only the cycles in which no forced release takes the
       pick (a_pend_served), and the reference model allows 8N + 12 cycles.
     - low
     - Not fixed. State the bound as GAP_AGE slots plus 4N cycles plus the
       pick bound with its forced-release cycles, or give pending flows
       priority at the pick. Found by reading, no run shows it.
     - none
     - open, listed in the README
   * - DR-54
     - Sequence distances are 16 bits. A good cell that a timed gap skipped,
       and that arrives after its flow has advanced by 32,768 numbers or more,
       is held as a new number and delivered in its place. This needs a
       plane delay of at least 26,215 slots, which the plane residence bound
       allows from AGING 8 on 16 ports and from AGING 18 on 8 ports. The fix
       proposed for R2-7 reads the same 16-bit timestamp and has the same
       limit.
     - medium
     - Not fixed. An upper limit of AGING that keeps the residence bound under
       26,214 slots, or a wider timestamp in the cell. Found by reading, no
       run shows it.
     - none
     - open, listed in the README
   * - DR-55
     - A shaper BURST or RATE of zero is accepted and keeps the token count
       of the egress from ever becoming positive, so the port sends nothing.
       The register table states no range for these fields.
     - low
     - Not fixed. State the range and reject zero, or state that zero stops
       the port.
     - none
     - open, listed in the README
   * - R6-1
     - The pending flag must come from the state after a grant, or a one-cell
       VOQ picked at phase 1 is picked again at phase 3.
     - high
     - No fault in the change. The pending term is the unchanged ungranted
       register, and the pick reads it two cycles after the previous grant.
       The move changes only the flush and hide terms.
     - ``make unit NAME=ing``, ``make unit NAME=rsv``, ``make test-top8``,
       ``make test-top16``
     - see the README
   * - R6-2
     - A flush that rises or falls next to a pick or a grant in flight.
     - none
     - No fault. The live flush term is the last term of each candidate and
       of the egress demand, so a rise hides the VOQs in its own pick cycle
       as before.
     - atq_rsv_chk checks that no grant names an egress whose flush input
       was set at its pick; ``out_flush`` and ``in_flush_disable`` top-level tests
     - see the README
   * - R6-3
     - A flush mask applied after the pick window would let VOQs of a
       flushed egress take the window.
     - none
     - No fault. The mask is applied to the candidates before the pick.
     - found by reading
     - read, no run
   * - R6-4
     - The quiet count of SCHED_IDLE taken from a registered pick.
     - none
     - No fault. SCHED_IDLE is a status bit, and the flag masks the cycle
       after a pick.
     - ``regs`` top-level test
     - see the README
   * - R6-5
     - Other readers of the pending flags that relied on the mask.
     - low
     - Only atq_rsv reads them. The candidates and the egress demand take
       the live flush term. The class turn order of classes 1 to 3 reads the
       unmasked flags in the first flush cycle, when no VOQ of that egress
       can be picked, so no pick or count depends on it.
     - found by reading
     - read, no run
   * - R6-6
     - A flush completion test on the pending flags would wait for cells that
       are never picked.
     - none
     - No fault. The ingress flush busy flag is formed from the ungranted
       flags and the flush input, not from the pending output.
     - ``out_flush`` top-level test
     - see the README
   * - R6-7
     - The egress decode of the mask at 8 ports.
     - none
     - No fault. The mask is formed only for egress numbers below the port
       count.
     - ``make lint`` at both builds; ``make test-top8``
     - see the README
   * - R6-8
     - The pair-send count taken from the registered pair grant.
     - none
     - No fault. The count tracks the pair cells in flight, not a table, and
       picks come only at phases 1 and 3, two cycles after a grant.
     - ``make unit NAME=rsv``; the replica-count proof (``make formal``)
     - see the README
   * - R6-9
     - The registered quota_full flag after a quota write.
     - none
     - No fault. The flag is loaded from the next counts, and the top level
       leaves the output open.
     - found by reading
     - read, no run
   * - R6-10
     - Reset of the hide register.
     - none
     - No fault. The register has a synchronous reset to zero.
     - ``reset`` top-level test from random initial state
     - see the README
   * - R6-11
     - The hide register must follow the cut VOQ index every cycle.
     - none
     - No fault. It is loaded every cycle from the next cut state and the
       next VOQ index.
     - ``make unit NAME=ing``
     - see the README

3 Status
========

The status column gives the result of the last run of each named test. The
known failures are listed in the README.
