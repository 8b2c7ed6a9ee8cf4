=====================================
Antequera-SF Interface Specification
=====================================

1 Design
========

Antequera-SF switches packets between N ports, with N = 16 or N = 8 in the
shipped builds and N = 4 for formal proofs. Each port has a 128-bit
AXI4-Stream slave for ingress and a 128-bit AXI4-Stream master for egress,
both at one beat per cycle of the 80 MHz switch clock. An APB4 slave on the
same clock gives access to the registers and counters, and one level
interrupt reports events. All timing in this document is in cycles of
``clk`` or in slots of five cycles.

2 Ports
=======

2.1 Top-level ports
-------------------

The top level ``atq_top`` has the parameter ``N_PORTS`` (16, 8 or 4). Per-port
signals are flat vectors, port k in bits ``[k*W +: W]``.

.. list-table:: Top-level ports
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - Switch clock, 80 MHz.
   * - ``rst_n``
     - 1
     - in
     - Reset, active low, asynchronous assertion. It is synchronized inside
       and applied synchronously.
   * - ``s_axis_tvalid``
     - N
     - in
     - Ingress beat valid.
   * - ``s_axis_tready``
     - N
     - out
     - Ingress beat accepted.
   * - ``s_axis_tdata``
     - 128N
     - in
     - Ingress data. Byte k of a beat is ``tdata[8k+7:8k]``.
   * - ``s_axis_tkeep``
     - 16N
     - in
     - Ingress byte enables.
   * - ``s_axis_tlast``
     - N
     - in
     - Last beat of a packet.
   * - ``s_axis_tuser``
     - 8N
     - in
     - First beat of a packet: bits 3:0 egress port, bits 5:4 class.
       Ignored on other beats.
   * - ``m_axis_tvalid``
     - N
     - out
     - Egress beat valid.
   * - ``m_axis_tready``
     - N
     - in
     - Egress beat accepted.
   * - ``m_axis_tdata``
     - 128N
     - out
     - Egress data.
   * - ``m_axis_tkeep``
     - 16N
     - out
     - Egress byte enables.
   * - ``m_axis_tlast``
     - N
     - out
     - Last beat of a packet.
   * - ``m_axis_tuser``
     - 8N
     - out
     - Every beat: bits 3:0 source ingress, bits 5:4 class. Bit 6 is the
       error bit, valid on the last beat and zero on others.
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - 1 each
     - in
     - APB4 control.
   * - ``s_apb_paddr``
     - 16
     - in
     - Byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - 32
     - in
     - Write data.
   * - ``s_apb_pstrb``
     - 4
     - in
     - Write strobes. A write with any strobe low is rejected with PSLVERR.
   * - ``s_apb_pprot``
     - 3
     - in
     - Ignored.
   * - ``s_apb_pready``
     - 1
     - out
     - Transfer complete.
   * - ``s_apb_prdata``
     - 32
     - out
     - Read data.
   * - ``s_apb_pslverr``
     - 1
     - out
     - Transfer error.
   * - ``irq``
     - 1
     - out
     - Level interrupt, high while any enabled status bit is set.

2.2 Ingress AXI4-Stream
-----------------------

A packet is 1 to 1536 bytes. Every beat but the last must have all 16
``tkeep`` bits set. The last beat must have ``tkeep`` set contiguously from
bit 0. The egress and class are taken from ``tuser`` on the first beat. The
ingress holds ``tready`` low while reset is asserted and during the
initialization after it, and when its write path is full, which happens only
under a sustained run of packets shorter than 64 bytes. Otherwise ``tready``
is high, also while the ingress is disabled.

2.3 Egress AXI4-Stream
----------------------

Packets of one port leave one at a time. Within a packet every beat but the
last carries 16 bytes, and the last carries 1 to 16 bytes with ``tkeep``
contiguous from bit 0. ``tvalid`` is not dropped within a packet while
``tready`` is low, and ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` hold.
Packets are sent back to back when data and tokens allow. The error bit is set
on the last beat of a packet whose readout CRC check failed or that was cut
short by an egress flush.

2.4 APB4
--------

The APB slave completes every access. ``pready`` is low while reset is
asserted and during the initialization after it. Otherwise a transfer
completes in the first cycle of its access phase, so an access takes two
cycles. The exception is a read of a counter low word (9.2), which has
three wait states and takes five cycles. ``pready`` is high only in the access
phase. PSLVERR is raised for any access to an unmapped address, and, with
the write having no effect, for a write to a read-only register, a write
with a strobe low, and a rejected value as listed in section 9. A write
applies from the cycle after its access phase unless its register says
otherwise.

3 Reset
=======

``rst_n`` low resets every control register, queue, list, counter and
register field to its reset value. RAM contents are not reset and no RAM word
is read before it is written, because every free list hands out never-used
addresses first. The internal reset is released four cycles after ``rst_n``
rises. ``tready`` and ``pready`` are low while ``rst_n`` is low and until the
internal reset is released. They rise in the cycle after the fourth rising
edge of ``clk`` that samples ``rst_n`` high, which is the first cycle of
slot 0. An APB access whose setup phase falls in reset and that is held
over it completes in that cycle, with the read data and PSLVERR of the last
reset cycle. Such a write takes effect unless it completes with PSLVERR. A
read of a counter low word held over reset therefore returns zero and has no
wait states. A reset in mid-traffic discards every packet and
cell in the switch.

The port partners are reset with the switch. A packet on an egress port when
``rst_n`` falls ends without ``tlast``, and an ingress takes its first beat
after reset as the first beat of a packet.

4 Cells
=======

A packet of L bytes is cut into ceil(L/64) cells. Cell k carries packet bytes
64k to 64k+63 (the last cell fewer). Each cell is five beats on the fabric: the
header, then four payload beats. Unused payload bytes of a last cell are zero.

.. list-table:: Cell header, beat 0
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - dest
     - Egress port.
   * - 7:4
     - src
     - Ingress port.
   * - 9:8
     - class
     - Traffic class. Class 0 is the protected class.
   * - 10, 11
     - first, last
     - Cell position in its packet.
   * - 12
     - prot
     - Protected cell (class 0).
   * - 13
     - paired
     - The cell is one copy of a replicated pair.
   * - 14
     - ierr
     - The ingress RAM reported an uncorrectable error for this cell.
   * - 20:16
     - index
     - Cell number within its packet.
   * - 30:24
     - bytes
     - Payload bytes in this cell, 1 to 64.
   * - 42:32
     - len
     - Packet length in bytes.
   * - 47:44
     - pair
     - Twin record index, valid with paired.
   * - 79:64
     - seq
     - Flow sequence number, per (src, dest, class), modulo 2^16.
   * - 95:80
     - ts
     - Slot count at the send slot of the cell's first copy.
   * - 127:96
     - crc
     - CRC-32 over the cell with this field zero.

Unlisted bits are zero. The sideband carries dest (3:0), src (7:4), class
(9:8), paired (10), pair (14:11) and prot (15) under SECDED. The CRC and the
SECDED code are defined in the microarchitecture document, sections 2.4 and
2.5.

5 Ingress
=========

5.1 Admission
-------------

An ingress writes each packet into its cell buffer as it arrives and decides
at ``tlast`` whether to admit it whole or drop it whole. The first applicable
reason in the following table drops the packet. Every received packet counts
once in RX_PKT (counter 31), and either in ADMIT for its class or in DROP for
its reason.

.. list-table:: Drop reasons, in order of precedence
   :header-rows: 1

   * - Code
     - Reason
     - Condition
   * - 6
     - Ingress disabled
     - IN_DISABLE of the ingress was set at the first beat.
   * - 5
     - Bad destination
     - The egress in ``tuser`` is N or above.
   * - 4
     - Malformed tkeep
     - A beat other than the last has a ``tkeep`` bit low, or the last beat's
       ``tkeep`` is zero or not contiguous from bit 0.
   * - 3
     - Oversize
     - The packet is longer than 1536 bytes. Beats past 1536 bytes are
       accepted and discarded.
   * - 7
     - Egress disabled
     - OUT_DISABLE of the egress was set at ``tlast``.
   * - 8
     - Flush
     - An ingress flush of this ingress, or an egress flush of its egress,
       was in progress at ``tlast``.
   * - 2
     - Buffer full
     - A cell of the packet found no free place in the cell buffer.
   * - 1
     - Class threshold
     - Queued cells of the class at this ingress plus the packet's cells
       exceed CLASS_THRESH of the class.
   * - 0
     - VOQ threshold
     - Queued cells of the VOQ plus the packet's cells exceed VOQ_THRESH.

An admitted packet is appended to its VOQ (egress, class) in arrival order.
Its cells are queued from the admission until each is taken for sending,
in the slot its schedule entry is taken (6.5). The two thresholds count
queued cells only. The decision is made in the cycle after ``tlast`` and
sees every cell admitted or taken before that cycle. Every cell also holds
a place in the cell buffer, from its first beat until the place is freed.

A cell of a pair grant is taken twice. It stops being queued when its first
copy is taken, and it is then half sent until its second copy is taken.
A half-sent cell keeps its place, but it no longer counts against either
threshold, and its second copy never does. An ingress holds at most 14
half-sent cells, because each of them still owes one cell to the pair-send
count of 6.2.

The following table gives the event at which a cell stops counting against
the thresholds and the event that frees its place.

.. list-table:: End of a cell's count
   :header-rows: 1

   * - Cell
     - VOQ_THRESH and CLASS_THRESH
     - Place in the cell buffer
   * - Cell of a dropped packet
     - Never counted
     - Freed from the cycle after ``tlast``
   * - Single cell (classes 1 to 3, or class 0 granted single)
     - Taken
     - Freed when taken
   * - Cell of a pair grant
     - First copy taken
     - Freed when the second copy is taken, whether that copy is then sent
       or cancelled (7.5)
   * - Ungranted cell discarded by an ingress or egress flush (8.4)
     - Discarded
     - Freed when discarded
   * - Granted cell of an egress under flush, not yet taken
     - Taken
     - Freed when taken, also with the pair flag
   * - Half-sent cell of an egress under flush
     - Not counted
     - Freed when its second copy is taken

The thresholds keep a congested egress from taking the buffer space of the
other egresses. Software must keep the following rule at every ingress when
it changes VOQ_THRESH or CLASS_THRESH. The sum over the four classes of the
smaller of VOQ_THRESH and CLASS_THRESH of the class must not exceed 256
cells, a quarter of the cell buffer, so the four VOQs of one egress never
hold more than 256 queued cells. With the half-sent cells, one egress holds
at most 270 places and at least 754 stay open to the other egresses.
VOQ_THRESH and every CLASS_THRESH must also be at least 24, the cells of a
1536-byte packet, or such a packet can never be admitted. The reset values
of section 9.1 keep the rule. The registers accept values that break it.

5.2 Ingress rate
----------------

The ingress accepts one beat per cycle. It deasserts ``tready`` when its
buffer write path is full, which needs a sustained run of packets shorter
than 64 bytes, and for one to three cycles when a cell finds the buffer full
while freed places are still being returned to the allocator. No
packet is lost while ``tready`` is low.

6 Reservation and credits
=========================

6.1 Tables and ring
-------------------

The scheduler holds N reservation tables. Each table has one count per
egress, 0 to 2, and a cap, the number of planes in service when the table
was cleared. In slot t ingress i holds one table, and its reservation
interval is ``CRI_i(t) = (i + tau*t) mod N``, with t the slot count since
reset (``slot_count``; tau*t is taken modulo N). At phase 0 of slot t+1
ingress i receives the table that ingress ``(i + 1 + tau) mod N`` held in
slot t. In slot 0 ingress i holds table i. The ingress with CRI = N-1, the
first reserver, clears every count of the table it receives and sets its cap
before it picks. The ring step and the CRI read TAU with one cycle of delay.

A cell granted by ingress i in slot t is sent in slot ``t + CRI_i(t) + 3``.

6.2 Picks
---------

Each ingress makes up to two picks per slot, pick A at phase 1 and pick B at
phase 3. Pick B sees the table, credits, allowances and VOQ state left by pick
A. A pick is made only when all of the following hold: SCHED_EN is set, the
number of picks already made in this slot is below the number of planes in
service, the send-schedule entry of the target slot holds no cell that has
not been sent, and the oldest send-schedule entry that the data path has not
taken became due fewer than N slots ago.

A VOQ (e, c) of ingress i is a candidate when:

- it holds an ungranted cell;
- the credit counter of (i, e) for its class group is at least 1 (protected
  for class 0, other for classes 1 to 3);
- for c not 0, no packet of another class from i to e is in progress, and
  when no packet is in progress, c is the turn class of (i, e) defined below;
- the allowance of (i, e) is above zero.

A candidate is eligible when, in addition, the table's count for e is below
the table's cap. The search depth limits only the match against the table, as
in the scheduler paper. A window taken over VOQs that merely hold cells can
deadlock, because its VOQs may all lack credit or allowance while the
ingresses that have them never reach the table entry.

A packet of classes 1 to 3 is in progress from its first granted cell until
its last cell is granted. Class 0 has one VOQ per egress and needs no lock.

Every (i, e) has a turn pointer, reset to class 1. The turn class of (i, e)
is the first class in the order pointer, pointer+1, ... over classes 1 to 3
(3 is followed by 1) whose VOQ (e, c) holds an ungranted cell. A grant of
class c in 1 to 3 to egress e moves the pointer of (i, e) to the class after
c. New packets to one egress therefore take the classes with cells in turn.
Without the turn, the class of each new packet at an egress short of credit
would be the class that the ingress WRR picks first. That favours the
class of highest weight and leaves the other classes of the ingress with no
packet queued at the egress, so the class DRR of section 8.3 serves other
ingresses in their place and the shares of IN_WEIGHT are not kept.

The class is chosen by weighted round robin. Each ingress has a class pointer
p (reset 0) and a count per class (reset to its weight). Let E be the classes
with an eligible VOQ in the search window below. If some class in E has a
count above zero, the first such class in the order p, p+1, p+2, p+3 (mod 4)
is chosen. Otherwise, if E is not empty, every count is reloaded with its
weight and the first class of E in that order is chosen. The chosen class's
count then decrements. If it reaches zero, p moves to the next class,
otherwise p stays on the chosen class.

Inside class c the ingress keeps a VOQ pointer q_c (reset 0). The search
window is the first d candidates of class c, in the order q_c, q_c+1, ...
(mod N), with d the search depth. The first eligible VOQ of the window is
granted, and q_c moves to the egress after it.

The following details are part of the rule:

- Tables reset to count 0 and cap 2. The ring step and the first reserver's
  clear take effect at phase 0, and the cap is set from the planes in service
  in that cycle.
- The picks already made in a slot are counted as grants, replica picks
  included.
- A send-schedule entry holds a cell not yet sent when it holds more cells
  than this slot's own grants. An entry taken by the data path in the pick
  cycle still counts as holding cells in that cycle.
- Credits, demand and eligibility use the counter values at the start of the
  cycle. A return or a quota change in the same cycle counts from the next
  cycle.
- A class 0 grant leaves the in-progress lock and the turn pointer
  unchanged. A search depth of 0 grants nothing. The turn class uses the VOQ
  state of the pick cycle, and a flush restore leaves the turn pointers
  unchanged.
- A new search depth is used from the cycle after its write. It changes no
  table count, so it needs no wait beyond the DEPTH rule of 9.1.

A grant increments the table's count for e, takes one credit of (i, e) for the
class group, decrements the allowance of (i, e), and sets or clears the
in-progress lock of (i, e). The granted VOQ's cell is appended to the
send-schedule entry of the target slot.

A class 0 grant made while two planes are in service is a pair grant. Its
VOQ is a candidate only with at least two protected credits, it takes two,
and it adds one to the replica count R of (i, e). The cell is then sent as an
original and a replica (7.5). A class 0 grant made with one plane in service
takes one credit and its cell is sent single.

Pick A of every slot is a replica pick when some egress e has R(i, e) above
zero and the table's count for e below its cap. The first such egress in the
order r_i, r_i+1, ... (mod N) is chosen, with r_i the replica pointer of
ingress i (reset 0), which then moves to the egress after it. A replica pick
increments the table's count for e, decrements R(i, e) and appends VOQ (e, 0)
to the send-schedule entry. It takes no credit and leaves the allowance, the
lock, the class counts and pointers and the VOQ state unchanged. When no
egress qualifies, pick A is an ordinary pick. Replica picks obey every
condition of a pick above except SCHED_EN, so that a cell already granted
always receives its second grant.

Whether a class 0 grant is a pair grant, and whether its VOQ needs two
credits, is decided from the planes in service in the pick cycle. The replica
candidates are taken from the counts R and the table at the start of the
cycle, so a pair grant made at pick A is replicated at the earliest at pick A
of the next slot.

A TAU write is accepted only while SCHED_IDLE (CTRL bit 1) is set.
SCHED_IDLE follows, one cycle later, the condition that SCHED_EN is clear,
every replica count R is zero and at least N slot starts have passed since
the last pick of any kind. Reset counts as a pick. A table keeps its counts
until the first reserver clears it, at most N slots after its last pick, so
with SCHED_IDLE set every table is empty and no pick is made until SCHED_EN
is set again. A new ring step then moves no count to another target slot.
Waiting a fixed time after SCHED_EN clears is not enough, because replica
picks go on without SCHED_EN.
To change tau, software clears SCHED_EN, waits for SCHED_IDLE, writes TAU,
reads it back and sets SCHED_EN.

Each ingress counts its outstanding pair sends. A pair grant adds two, and
every send-schedule cell of a pair grant or replica pick subtracts one when
``atq_dc`` takes it, whether the cell is then sent, discarded by a flush or
used as a void send slot (8.4). A class 0 VOQ is a candidate for a pair grant
only while this count is at most 12. The count therefore never exceeds 14,
which keeps at most 14 protected cells half sent when a first copy waits
for a twin record, so at least one
of the 16 records belongs to a pair with both copies in the planes and will
be released. Without it, a first copy waiting for a record could block the
send slots of the second copies that hold every record.

6.3 Allowances
--------------

Every (ingress i, egress e) has an allowance, reset and reloaded to
8 * IN_WEIGHT[i] of egress e. At phase 0 of every slot, for each egress e, if
no ingress both has a demand for e and an allowance above zero, every
allowance for e is reloaded. Ingress i has a demand for e when some VOQ
(e, c) holds an ungranted cell, has credit, and is free of the in-progress
lock. Its credit is the candidate's credit condition of 6.2, so a class 0 VOQ
with both planes in service needs two protected credits, and a VOQ of an
egress under flush gives no demand. The allowance makes shares of a congested
egress follow the weights rather than the table order, because with tau even
the first reserver is always an ingress of the parity of N-1.

The allowance also bounds how long a sender to a congested egress e waits
for a grant. The bound covers a wait during which all of the following hold:

- every sender i of egress e offers exactly one VOQ (e, c_i) and no VOQ of
  another egress;
- every sender has the credit of its VOQ at every pick, as when the egress
  drains at line rate and returns every credit;
- no pair-send count exceeds 12;
- SCHED_EN is set, every send-schedule entry is taken in its slot, and the
  number of planes in service P does not change.

Class 0 needs no lock and a lone class of 1 to 3 is always the turn class, so
only the allowance and the table cap hold such a VOQ back. A class
0 grant made with two planes in service takes two counts of the tables, its
pair grant and its replica pick, and every other grant takes one, so sender
j takes at most ``U_j = 8 * IN_WEIGHT[j] * u_j`` counts for e between two
reloads, with u_j = 2 for a class 0 sender on two planes and 1 otherwise.
The number of slots from one grant of VOQ (e, c_i) of ingress i to its next
grant, or from the start of its demand to its first grant, is then at most
``B_i = 2N + ceil((2 * (sum of U_j over j not i) + 2 * n_0) / P)``, with n_0
the number of class 0 senders when two planes are in service and 0 with one
plane.

The bound follows from the ring and the reload rule. Every table visits every
ingress once in its N slots, because 1 + tau is odd and N is a power of two,
and a sender with allowance that finds room for e takes it. A wait contains
at most one reload, because after a reload ingress i keeps demand and
allowance until it is granted. Apart from the first N slots on each side of
that reload, every table that passes ingress i is full, and the other senders
fill those tables from at most two allowances each. The replica picks owed
when the wait starts add at most two per class 0 sender, because a sender
whose only traffic goes to e makes a pair grant at pick A only while it owes
no replica. The bound does not depend on tau, DEPTH or CLASS_WT, because each
sender has one eligible VOQ. Where an ingress also has eligible VOQs of other
classes or egresses, the class round robin and the search window choose among
them at a pick with room, and the bound does not apply.

The largest B_i of each case at the reset registers (every IN_WEIGHT 1) is
given in the following table. The largest figure, 288 slots for N = 16 and
136 slots for N = 8, belongs to every ingress sending class 0 on two planes.

.. list-table:: Grant wait bound at the reset registers (slots)
   :header-rows: 1

   * - Senders to egress e
     - P
     - N = 16
     - N = 8
   * - Every ingress, class 0
     - 2
     - 288
     - 136
   * - Every ingress, class 0
     - 1
     - 272
     - 128
   * - The N/2 ingresses of one parity, class 0, and one ingress of the other
       parity, class 1
     - 2
     - 168
     - 84
   * - The N/2 ingresses of one parity, class 0, and one ingress of the other
       parity, class 1
     - 1
     - 160
     - 80

6.4 Credits
-----------

Each ingress holds two counters per egress, protected and other, reset to the
quotas. A grant takes one credit, and a pair grant two. The credits leave the
counter in the cycle after the pick, which the next pick, two cycles later,
already sees. Every send-schedule entry therefore stands for one credit. The egress returns a credit when a
cell leaves its buffer on the wire or is discarded there. ``atq_twin``
returns the credit of a copy dropped for lag and of a second copy that is not
sent. A cell never enters a plane without a credit, so the egress never
back-pressures a plane.

A flow at line rate, one cell every four cycles, holds one credit for every
four cycles that a credit takes to come back to a pick. A credit returns two
cycles after the last beat of its cell leaves the egress. The longest loop
is that of the last cell of a 1,536-byte packet granted at pick A of a slot
whose CRI is N - 1. It takes up to 5(N + 2) - 1 cycles to the send slot,
5 log2(N) through the plane, 29 from the outlet to the first beat of the
packet (measured), 97 until the credit of that cell returns and 3 until the
next pick, 5(N + 2 + log2(N)) + 128 cycles in all. A quota of
ceil((5(N + 2 + log2(N)) + 128) / 4) credits, 49 when N = 8 and 60 when
N = 16, therefore gives a single flow line rate from every ingress to every
egress. The flows measured reached line rate with fewer credits, because the
longest loop needs one phase of the packets against the slot ring (Verification
Plan, section 4). The default OTHER quota meets the bound for N = 8 and not
for N = 16, where the defaults of one egress already sum to 1,024.

The egress DRR keeps the IN_WEIGHT shares of a congested egress (8.3) only
while every sender keeps a packet of each of its classes queued at the
egress, and the OTHER credits of those packets stay taken until their cells
leave. Software therefore derives the OTHER quotas of an egress from its
weights. Let P be the sum of the PROT quotas of egress e, W the sum of its N
IN_WEIGHT values and S the value of ``SEQ_WINDOW`` (1024/N, which is 64 at
N = 16 and 128 at N = 8). The OTHER quota of ingress i at e is

``OTHER(i, e) = min(S, max(24, floor(t * IN_WEIGHT[i] / W)))``

with t the largest integer for which the OTHER quotas of e sum to at most
1024 - P. The sum never falls as t grows, and it is 24N at t = 0 and
1,024 at t = S * W, so t exists whenever P is at most 1024 - 24N, and
every quota is then within the limits of QUOTA (9.1). Each ingress keeps
the 24 credits of a 1,536-byte packet, and the rest of the buffer is shared
in proportion to the weights up to the limit of S. Equal weights give the
reset quotas.

The rule divides the 1024 - P cells of the egress and no more. With the
reset PROT quotas at N = 16 these are 576 cells, 12 for each (ingress,
class) pair when 16 ingresses send classes 1 to 3 to one egress, which is
less than a 1,536-byte packet, so the shares of such a mix can depart from
the weights.

The rule is applied again whenever an IN_WEIGHT value or a PROT quota of
the egress changes. The QUOTA registers of e whose sum of PROT and OTHER
falls are written first and the others after them, so the sum of the
egress first falls and then rises to its new value and no write is
refused. A lowered quota can leave its counter negative (below), and a
raised one is then held, so the new shares are reached only once the cells
above the lowered quotas have left the egress.

The following table gives the rule's quotas with the reset PROT quotas.

.. list-table:: OTHER quotas of the quota rule, reset PROT quotas
   :header-rows: 1

   * - N
     - IN_WEIGHT of ingresses 0, 1, 2, ...
     - t
     - OTHER of ingresses 0, 1, 2, ...
     - Sum of PROT and OTHER
   * - 16
     - 1 for every ingress
     - 591
     - 36 for every ingress
     - 1,024
   * - 16
     - 1, 2, 3, 4, then 1
     - 659
     - 29, 59, 64, 64, then 29
     - 1,012
   * - 16
     - 1, 2, 3, 4 repeated
     - 539
     - 24, 26, 40, 53 repeated
     - 1,020
   * - 8
     - 1 for every ingress
     - 647
     - 80 for every ingress
     - 1,024
   * - 8
     - 1, 2, 3, 4, then 1
     - 769
     - 54, 109, 128, 128, then 54
     - 1,019
   * - 8
     - 1, 2, 3, 4 repeated
     - 646
     - 32, 64, 96, 128 repeated
     - 1,024

While an egress flush of e is in progress (8.4), no VOQ of egress e is a
candidate and every return for e is ignored. Replica picks for e go on, so
that every half-sent cell reaches its send slot. When the flush restores the
credits (``flush_restore``), every counter of e is set to its applied quota,
and every in-progress lock of e is cleared, because the rest of a packet cut
short by the flush is never granted. A quota written in the restore cycle
counts, and an increase still held is applied with the restore, because no
counter of e is negative after it. The counter and its applied quota
therefore both equal the quota register from the next cycle on. Returns in
the restore cycle are ignored.

A quota write changes the live counter by the new quota minus the applied
quota. A decrease is applied at once and may make the counter negative, and a
negative counter grants nothing. An increase is held until no credit counter
of that egress is negative, and then applied. The test is made on the values
after the returns and decreases of the cycle and the credits taken by the
grants of the cycle before, so an increase written in the same cycle as a
decrease that makes another counter of the egress negative is held, and a
return that brings the last negative counter to zero or above lets a held
increase apply in that same cycle. A take and a return on one counter in one
cycle are both applied, and so are an egress return and an ``atq_twin``
return.

6.5 Sending
-----------

The data path of each ingress binds, at the send slot, the oldest unsent cell
of the granted VOQ, and assigns its sequence number (per flow, starting at 0
after reset, +1 per cell, modulo 2^16) and its timestamp. A cell goes to the
plane in service whose first-stage queue holds fewer cells, plane 0 on a tie.
If no plane in service has space, the send waits and every later send of that
ingress waits behind it.

A send of VOQ (e, 0) takes, in this order: the second copy of the oldest
protected cell of e whose first copy has been sent and whose second copy has
not been sent or cancelled; otherwise the oldest unsent cell of the VOQ. A
cell granted by a pair grant is sent first as the original, on the plane in
service whose first-stage queue holds fewer cells, with a free twin record of
the ingress. When no record is free the send waits and counts once in
TWIN_WAIT. The second copy carries the same header, so the same sequence
number, timestamp, pair identifier and CRC, and goes to the other plane
unless section 7.5 cancels it or moves it. A protected cell granted
single is sent with ``paired`` clear and takes no record. Which schedule
entry serves which copy is free, because every entry stands for one credit.

A cell whose schedule entry is taken in slot s leaves at phase 0 of slot s+2
at the earliest. The send is planned at phase 4 of the slot before, from the
inlet credits and the planes in service of that cycle. The oldest ready cell
goes to the plane with more credits, and the next to the other plane if it is
in service and has a credit, otherwise in a later slot. The timestamp is the
slot of the actual send.

Copies of two different pairs of one ingress can enter the two planes in
the same slot. At most one of them is a first copy, because an ingress
reserves at most one twin record per slot. A second copy is checked against
the rule of section 7.5 at phases 1 to 3 of the slot before it is sent, and a
cancelled copy is reported in that slot. A pair cell whose
first copy is taken but still waiting already owes its second copy, so the
next schedule entry of its VOQ fetches that copy, which then waits behind the
first. A fetch of a protected VOQ waits while a new fetch of the same VOQ is
unanswered and its egress owes no second copy, because the pair flag of that
cell decides what the next fetch takes.

The egress flush of section 8.4 is applied when a schedule entry is taken,
two slots before its send slot. A cell bound before the flush started is
sent, and its egress discards it. A cell discarded at its fetch takes no
sequence number. A replica grant whose cell a flush discarded at its first
fetch has no cell left. It is reported on ``void_valid`` without a fetch and
does not count in FLUSH_DC, because its cell was counted once already.

7 Fabric
========

7.1 Switch elements
-------------------

Stage s of P routes on destination bit P-1-s, and a 0 goes to output 0.

Each plane is a baseline network of log2(N) stages of N/2 elements. Outlet e
of a plane receives every cell for egress e. Each element has two input
queues of four cells. Each queue offers, for each output, its oldest cell for
that output. At the end of every slot, each output of each element chooses
among its at most two offers for the next slot, but only if the queue it
feeds has space (outlets always have space).

.. list-table:: Contention decision for one output
   :header-rows: 1

   * - Step
     - Rule
   * - 1
     - An offer whose contention counter has reached AGING wins. If both
       have, step 6 decides.
   * - 2
     - A single beats an original, which beats a replica.
   * - 3
     - Two originals: the one leading its twin by more stages wins.
   * - 4
     - Two replicas: the one lagging its twin by more stages wins.
   * - 5
     - Equal roles and distances: the higher contention counter wins.
   * - 6
     - Full tie: the input that lost the last full tie of this output wins.
       Reset: input 0 wins the first.

The winner's counter is cleared and the loser's incremented, saturating at
255. A cell's counter belongs to the cell while it waits in that queue.

The role and the distances of a paired offer come from its twin record
(7.5). A copy is the original while it leads its twin, the replica while it
lags, and a single once its twin is lost. A copy's distance is the absolute
difference between its own position and its twin's.

A paired offer whose twin has passed its outlet check, and whose distance to
it is at least LAG, is dropped at the end of the slot instead of being
offered, whether or not its output has space. It takes no part in the
decision, its counter and the other offer's are left unchanged, and its place
is freed as after a departure. The drop counts in LAG_DROP of the cell's
source ingress, and ``atq_twin`` returns its credit.

A cell whose header arrives in slot s can be sent in slot s+1 at the
earliest. Offers are stable from phase 1 to phase 4, and the decision at phase
4 uses the space of that cycle. A queue can send to both outputs in one slot.
A place is freed after its last beat, its credit pulse follows at phase 0 of
the next slot, and a second place freed in the same cycle pulses at phase 1.
Distances order only two originals or two replicas, and role code 3 counts as
a single. A cell offered for an output loses at most max(AGING, 1) decisions
in which that output has space, while AGING is held. An offer loses a
decision only while its count is below the AGING of that decision, so a wait
is bounded by the largest AGING in force during it, and a count reached
under a larger AGING wins the next decision after AGING is lowered.

The time a cell spends in a plane follows from this wait bound, stage by
stage from the outlets back, with AGING held while the cell is in the plane.
Let m = max(AGING, 1) + 1. An output of stage P-1 has space at every slot
end, because outlets never refuse a cell. An output of stage s < P-1 whose
queue is full has space again within H(s) slot ends, where H(P-1) = 1 and
H(s) = m * H(s+1) + 2. The full queue holds either a cell being sent, whose
place is freed at the end of that slot, or an offered cell, which wins
within m decisions with space at its own output, and the freed place
returns its credit in the next slot before the decision. A cell waits
behind at most three older cells of its queue for the same output, so it is
sent from stage s at most 4 * m * H(s) slots after the slot in which its
header arrived there. A cell sent into a plane in slot t has therefore
crossed its outlet by the end of slot t + 4 * m * (H(0) + ... + H(P-1)).

The following table gives this bound, in slots including the send slot, for
some AGING settings. It is an upper bound derived from the wait bound, and
the longest residence that traffic can produce may be shorter.

.. list-table:: Plane residence bound in slots
   :header-rows: 1

   * - AGING
     - 16 ports
     - 8 ports
   * - 1
     - 297
     - 121
   * - 2
     - 913
     - 277
   * - 3
     - 2,225
     - 529
   * - 4
     - 4,641
     - 901
   * - 5
     - 8,665
     - 1,417
   * - 8
     - 36,865
     - 4,069
   * - 10
     - 77,265
     - 6,997
   * - 11
     - 106,897
     - 8,881
   * - 16 (reset value)
     - 399,297
     - 23,461
   * - 18
     - 611,345
     - 32,149
   * - 20 (maximum)
     - 898,465
     - 42,757

The twin record timer of 7.5 takes its period from this bound, so a copy
leaves its plane before the timer can release its record.

7.2 Sideband
------------

Each element corrects the sideband at its inputs and forwards the corrected
codeword. An uncorrectable sideband is forwarded unchanged and the element
routes that cell on the header's destination. Corrections and uncorrectable
words are counted in SB_COR and SB_UNC in the cycle after the header beat.

7.3 Outlet checks
-----------------

Every cell leaving a plane is checked: CRC-32 over the cell, sideband
decoding, and agreement of the sideband with the header. A cell that fails
counts in OUT_ERR of its egress and plane and is discarded at the egress.
Its credit is returned to the ingress and class group named by the header
when the CRC passed, otherwise by the sideband when it decoded. A cell with
neither is discarded without a credit return, which is a known limit.

7.4 Quarantine and re-admission
-------------------------------

Each plane counts its failed outlet checks, saturating at 255, over fixed
back-to-back windows of PMON_WINDOW slots from the first slot after reset.
Failures on a plane out of service are counted too. When the count reaches
PMON_THRESH inside a window, status bit 0 (plane 0) or 1 (plane 1) is set,
once per window, and the plane is quarantined if the other plane is in
service. Plane 0 is decided first, so both planes are never quarantined
together. A plane whose cells fail in slot t is out of service from slot t+2.

The planes in service are the PLANE_CTRL enables without the quarantined
planes. The set is constant within a slot and changes at phase 0. A PLANE_CTRL
write clears the quarantine and the error count of every plane whose enable
bit it sets, and that plane is back in service from the next slot. Status bit
2 or 3 is set when a plane out of service becomes empty.

7.5 Replication rules for the protected class
---------------------------------------------

A cell granted by a pair grant is sent twice, as two copies with the same
header, on the two planes. The first copy sent takes a twin record of its
ingress, whose index is the pair identifier of the header and sideband. Each
ingress has 16 records. The record holds, for each copy, its plane and its
position: -1 before it is sent, s while it waits in a queue of stage s
(including the link into that queue), and P once it has passed its outlet
check. A copy that leaves stage P-1 keeps position P-1 until its outlet
verdict. A copy can also be failed (outlet check failed), dropped (lag),
or cancelled (not sent). A copy is accounted for once it has passed, failed,
been dropped or been cancelled.

The first copy starts as the original. The roles swap when the replica's
position passes the original's, so the copy in front is the original. When
one copy fails, is dropped or is cancelled, the other becomes a single. Every
move of a copy and every outlet verdict updates the record in the slot in
which it happens, and the decisions at the end of that slot see it.

At the outlet a good copy is eliminated when its twin has already passed the
outlet check, or passes it in the same cycle on plane 0, and the copy on
plane 1 is then the one eliminated. An eliminated copy is discarded with its
credit returned and counts in RSQ_ELIM. A good copy whose record has been
released, or whose record now holds another sequence number, is stale. The
record no longer knows its twin, so a stale copy is not eliminated here.
``atq_twin`` marks it with ``tw_out_stale`` in the cycle in which it would
give ``tw_out_elim``, which stays low, and the egress decides on the copy by
its sequence number (8.1). A failed copy whose twin has passed, is in flight
or is still to be sent arms no gap timer, because the twin will deliver the
cell. A failed copy whose twin is failed, dropped or cancelled is a
sole-copy discard, and so is a failed copy that names no live record. When
both copies fail in one cycle, plane 0's verdict is taken first, so the copy
on plane 1 is the sole-copy discard. A first copy that fails in the cycle
that cancels its second copy is also a sole-copy discard. A pair in which
neither copy passed therefore gives exactly one sole-copy discard. The
exception is a second copy that an egress flush cancels after its first copy
failed, which needs none because the flush clears the sequence state of the
flow (8.4).

At the send slot of a second copy, the copy is cancelled when its first copy
has already passed the outlet check. With one plane in service it is also
cancelled when it was bound for the plane out of service and its first copy
has not failed. Otherwise it is sent, on the plane in service when its own
plane is out of service. A cancelled copy counts in TWIN_CANCEL of the
ingress and ``atq_twin`` returns its credit. A cell granted by a pair grant
and first sent while one plane is in service is sent as a paired original on
that plane, and its second copy then follows the same rule.

A record is released when both copies are accounted for and any credit that
``atq_twin`` owes for them has been returned. A copy lost with no identity
(7.3) is never accounted for, so a record whose two copies have both been
sent or cancelled is also released at the second tick of a record timer,
that is between one and two tick periods after the later of its two sends.
The timer is not GAP_AGE, which can be small, because it runs for every pair
and not only after a loss.

The tick period depends on AGING and the port count. It is the smallest
power of two of at least 8,192 slots that is not below the plane residence
bound of 7.1 for that AGING, as given in the following table. No legal
configuration therefore lets a copy stay in its plane after its record has
been released.

.. list-table:: Record timer tick period in slots
   :header-rows: 1

   * - AGING
     - 16 ports
     - 8 ports
   * - 1 to 4
     - 8,192
     - 8,192
   * - 5 and 6
     - 16,384
     - 8,192
   * - 7
     - 32,768
     - 8,192
   * - 8 and 9
     - 65,536
     - 8,192
   * - 10
     - 131,072
     - 8,192
   * - 11
     - 131,072
     - 16,384
   * - 12 and 13
     - 262,144
     - 16,384
   * - 14
     - 262,144
     - 32,768
   * - 15 to 17
     - 524,288
     - 32,768
   * - 18
     - 1,048,576
     - 32,768
   * - 19 and 20
     - 1,048,576
     - 65,536

A record leaked by a loss with no identity is held for at most two periods.
At the maximum AGING of 20 that is 2,097,152 slots (131 ms) on the 16-port
build and 131,072 slots (8.2 ms) on the 8-port build, and at the reset value
of 16 it is 1,048,576 slots (66 ms) and 65,536 slots (4.1 ms). The maximum
of AGING is set by this hold time, because a leaked record is one of the 16
records of its ingress.

The timer uses its own copy of AGING. A value above that copy applies to the
timer at once and starts a new period. A value below it applies at the first
tick that ends a whole period of the larger value with no further change of
AGING, because copies sent under the larger value can still be in the planes
until then. While no record has been held for two cycles, no copy of a pair
is in a plane, so a value below the copy then applies at once and starts a
new period. Otherwise only a value above the copy restarts the period, so
writes that raise and lower AGING in turn never stop the ticks. The period therefore
always covers the largest AGING that a copy in a plane has seen, on the
premise that such a copy stays no longer than the bound of 7.1 for that
largest value.

8 Egress
========

8.1 Resequencing
----------------

The egress keeps, for every flow (src, class), the next expected sequence
number, 0 after reset. A good cell with the expected number is released with
every held cell that continues the sequence. A cell ahead of the expected
number (by 1 to 2^15-1, modulo 2^16) is held. A cell behind it is late,
dropped, counted in RSQ_LATE and its credit returned. A copy that section
7.5 eliminates is discarded before these rules apply, so a late cell is
always one that was not eliminated. When both outlets of an
egress deliver a cell in one cycle, plane 0's is handled first.

A stale copy (7.5) is handled by its sequence number. When it is at or
ahead of the expected number and its number is neither held nor parked, it
is a good cell under the rules of this section, so it is released, held or
moves the window. When it is behind the expected number, or its number is
already held or parked, it is eliminated. It is then discarded with its
credit returned and counts in RSQ_ELIM, not in RSQ_LATE, and it arms no
timer. A stale copy whose twin was delivered is therefore eliminated, and
when both copies of a pair are stale the first to arrive delivers the cell,
so the flow never waits for it. The flow of a forced release measures a
stale copy from its target, like any other arrival.

A failed cell whose flow is known arms that flow's gap timer, unless it is a
paired copy whose twin has delivered or can still deliver the cell (7.5). A
failed cell with unknown flow arms every flow of every egress. Each flow
keeps two counts of its lost cells: the lost count, which arms its timer,
and the known-loss count, which decides what an expiry with nothing held
does.

An armed flow whose timer reaches GAP_AGE slots with a cell held declares a
gap: the expected number moves to the lowest held cell, which is released
with every cell that continues from it, and the open packet of the flow is
discarded. An expiry with nothing held declares no gap, and the expected
number stays. When the known-loss count of the flow is above zero and the
flow has released a cell since its last gap sent alone, its open packet is
discarded all the same, by a gap that reaches reassembly alone. Otherwise
nothing is sent. In both cases the timer then waits, and restarts when the
next cell ahead of the expected number is held. Without a failed cell no
timer runs, so a held cell waits for its predecessor however long the planes
take.

The timer of an armed flow starts when the flow is armed while its timer is
stopped or waiting, and restarts:

* at every failure of the flow's own known flow that arms it, and at every
  good cell of the flow dropped as a lost cell (table below), when no cell
  of the flow is held;
* when a cell of the flow is held and no cell between the expected number
  and it is held, so that it becomes the lowest held cell;
* whenever the expected number moves: at a release, a timed gap, a window
  move and each step of a forced release.

A failure of unknown flow starts the timers of the flows whose timers are
stopped or waiting, and restarts no other. A restart in the cycle in which
the scan finds the same timer expired takes precedence, so the expiry has no
effect. A timed gap therefore comes at least GAP_AGE slots after its lowest
held cell arrived, and every good cell below that cell, which was sent
before it, has arrived by then. A known failure while cells are held needs
no restart, because the flow can only come to hold nothing again by a move
of the expected number, which restarts the timer.

The lost count rises by one at each failure that arms the flow, of known or
unknown flow, and at each good cell of the flow dropped as a lost cell. A
timed gap reduces it by the number of sequence numbers that it skips,
saturating at zero, and a move leaves it unchanged (below). The flow is
armed while its lost count is above zero. With the count at zero its timer
stops.

The known-loss count rises by one at each failure of the flow's own known
flow that arms it, at each good cell of the flow dropped as a lost cell, and
at each late cell of the flow, that is a good cell behind the expected
number (or the target of a forced release) that counts in RSQ_LATE and not
as a lost cell. A cell never raises it twice. A failure of unknown flow
leaves it unchanged. It falls by one for each sequence number that the flow
skips without releasing it, once, at the timed gap, the window move, the
step of a forced release or the end of a forced release that skips that
number, saturating at zero. Both counts are 16 bits wide and saturate at
2^16 - 1. A late cell is a good cell whose number a gap or a move skipped
although it had not been lost, so its arrival gives back the number that the
skip took off, and a slow cell that fails after its number was skipped gives
it back as a failure. A known-loss count above zero therefore means that a
cell of the flow at or above the expected number was lost with known
identity. Its failure restarted the timer, or a later move of the expected
number did, and every cell sent before it, the expected cell among them,
reaches the egress within the largest difference in fabric delay between two
cells of one flow, which GAP_AGE exceeds (below). At an expiry with nothing
held and the count above zero, the expected cell has therefore been lost,
and the open packet can never be completed.

A flow whose expected cell is lost with known identity therefore never keeps
credits on which its own recovery depends: the cells of its open packet hold
credits that the next cell of the flow can need before it is sent, and the
gap sent alone returns them whether or not a later cell has arrived. A
packet whose next cell has not been lost is never discarded by a gap sent
alone, however long the pause between two of its cells, such as an egress
held by ``tready``, a shaped egress or credits taken by the other classes of
the pair.

A failure of unknown flow never leads to a gap sent alone, because it names
no flow. The open packet of the flow that lost such a cell is discarded at
the next timed gap of that flow, once a later cell of the flow is held, or
at an egress flush. Such a cell returns no credit either (7.3), which is a
known limit with two further effects. A pair at the OTHER quota of 24 can no
longer pass a 1,536-byte packet until an egress flush, and a pair whose next
packet needs the credits of that open packet waits for them until an egress
flush. A timed gap that skips a number lost with unknown identity also takes
it off the known-loss count, which that loss never raised, so a known loss
of the same flow can then be left without its gap sent alone, and its open
packet waits in the same way.

A gap is declared between GAP_AGE slots and GAP_AGE slots plus 8N cycles
after its timer starts, because the timers are visited one flow per cycle.
This holds for every value of GAP_AGE, also when the slot count wraps while
the timer runs.
GAP_AGE must exceed the largest difference in fabric delay between two cells
of one flow, or a timed gap can skip a slow cell that later arrives late,
and a gap sent alone can discard a packet whose next cell is still in a
plane. That cell is then discarded in reassembly (8.2).

Every release that carries a gap counts once in RSQ_GAP, whether the gap was
timed or follows a window move. A gap sent alone skips no number and is not
counted there. The packet that it discards counts in RASM_DISC.

A good cell s ahead of the expected number by SEQ_WINDOW or more (and by
less than 2^15) does not fit the held window and moves the window up to it.
The expected number becomes s - SEQ_WINDOW + 1, whether cells are held or
not, so only the numbers below the new expected number are skipped. A move
leaves the lost count of the flow unchanged. A skipped number can belong to
a slow good cell while the lost cell lies inside the new window, and taking
the skipped numbers off the count would leave that loss without a timer, so
the flow would wait for it without end. The flow stays armed until timed
gaps have covered its lost cells. The known-loss count does take the
skipped numbers off, because a slow good cell among them gives its number
back when it arrives late. When no held cell lies below the new
expected number, which includes a flow with nothing held, the move takes
effect at once. Held cells at or above the new expected number stay held,
and s is held at once, because its window position is free. The next
release of the flow carries a gap, because the number just below the new
expected number was skipped.

When a held cell lies below the new expected number, the move starts a
forced release instead. The held cells below the new expected number are
released in order, lowest first. Each carries a gap
when the number just before it was skipped. Held cells at or above the new
expected number stay held. When no held cell below the new expected number
is left, the forced release ends and the move takes effect. The expected
number then takes its new value, and the flow goes on with normal releases.
The cell at the new expected number is released when it is present, with a
gap when the number before it was skipped. If it is missing, the flow waits
for it under the gap timer rules above.

A held cell below the new expected number occupies the window position of
the number SEQ_WINDOW above it. The cell s, and every arrival during the
forced release whose position is occupied in this way, waits in the park
store of the egress. It is placed into the window as a held cell in the
release step that frees its position, and is later released from the window
like any other held cell, never from the store. An arrival whose position is
free is placed at once. For example, a flow that lost cells 800 and 830 and
holds 801 to 829 and 831 to 863 receives 865 before 864. The expected
number becomes 802. Cell 865 is parked, because 801 occupies its position,
and 864 is placed at once. Cell 801 is released with a gap and 865 is then
placed. Cells 802 to 829 follow in order, and the flow waits for 830 under
the gap timer rules. No cell is late.

Credits allow a flow at most SEQ_WINDOW cells in the planes and the egress
together, counting s. A good cell x below s - SEQ_WINDOW + 1 can therefore
still be in a plane when s arrives only if a cell numbered between x and s
was lost and its credit returned before s was sent. Such a cell x is late
when it arrives, and every other good cell of the flow is kept. In the same
way, every held cell below the new expected number needs its own lost cell
between the new expected number and s. A move that follows a single loss
therefore finds no held cell below the new expected number and takes effect
at once. After a loss inside a packet of several cells, the cells of the open
packet keep their credits, so no forcing cell can be sent and the flow
recovers at GAP_AGE.

The table below gives the outcome of an arrival during a forced release,
that is from the forcing arrival until the forced release ends. The target
is the expected number that the forced release will leave.

.. list-table:: Arrivals during a forced release
   :header-rows: 1

   * - Arrival
     - Outcome
   * - Good cell behind the target
     - Late. Dropped, counted in RSQ_LATE and its credit returned.
   * - Good cell of the flow from the target to the target plus
       SEQ_WINDOW - 1
     - Placed at once if its position is free. Otherwise parked, and placed
       in the release step that frees its position.
   * - Good cell x of the flow beyond that (a second forcing cell)
     - Moves the target up to x - SEQ_WINDOW + 1, and the forced release
       goes on. The held and parked cells below the new target are then
       released in order with the others. The cell x is placed at once if
       its position is free and otherwise parked.
   * - Good cell of the flow whose position is taken by a held cell below
       the target while a parked cell already waits for that position
     - Dropped, counted in RSQ_LATE and its credit returned. It also counts
       as a lost cell of the flow.
   * - Good cell of another flow that moves its window, with no held cell
       below its new expected number
     - Moves that flow's window at once, as above. The park store is not
       needed.
   * - Good cell of another flow that moves its window, with a held cell
       below its new expected number
     - Dropped, counted in RSQ_LATE and its credit returned. It also counts
       as a lost cell of its flow.
   * - Failed cell
     - Counted, and arms the flow, as in any other state. The release goes
       on unchanged.
   * - Eliminated copy
     - Discarded by the rule of section 7.5 and not seen here.

A second forcing cell moves the target rather than being dropped, because
the cells that it skips are below it in any case and every good cell of the
flow is then kept. For example, a flow that lost cells 100, 105 and 164 and
holds 101 to 104 and 106 to 163 at SEQ_WINDOW = 64 receives 165 on plane 0
and 166 on plane 1 in one slot. Cell 165 starts a forced release to 102 and
is parked behind 101. Cell 166 moves the target to 103 and is parked behind
102. Cells 101 and 102 are released, 165 and 166 are placed, and the flow
waits for 105 under the gap timer rules. In the same case with 164 not lost,
and 164 and 165 arriving in one slot, cell 164 moves the window to 101 at
once and 165 then starts a forced release to 102. No cell is late in either
plane order.

A dropped cell whose position is taken twice needs at least SEQ_WINDOW + 1
lost cells of its flow between the held cell and itself, because credits
allow the flow at most SEQ_WINDOW cells in the planes and the egress. Good
cells dropped in this way, and forcing cells of other flows dropped while
the store is taken, count in RSQ_LATE although they are ahead of the
window.

The egress has one park store, taken by a forcing arrival that starts a
forced release and free again in the cycle after the last step of that
forced release. It has SEQ_WINDOW entries, one for each window position,
and each holds the egress buffer address of a parked cell of the flow of
the forced release, whose cell is already written into the buffer. Every
parked cell waits for its own held cell of the same flow, so at most
SEQ_WINDOW / 2 entries are in use (32 at N = 16, 64 at N = 8). The store is
never held waiting for a missing cell.

The forced release goes ahead of every other flow. It takes a step at each
of phases 2, 3 and 4, starting two cycles after the forcing cell is handled,
and skips phase 2 of a slot in which plane 1 delivers a cell of its flow.
Each step releases the lowest held cell below the target. A step that finds
only parked cells below the target, still waiting to be placed, releases
nothing, and the step after the last release ends the forced release.
Credits bound the cells below the target to SEQ_WINDOW - 1 and the empty
steps to SEQ_WINDOW / 2, so outside an egress flush the park store is free
again at most 15 * SEQ_WINDOW / 4 + 3 cycles after the last forcing cell is
handled, that is 243 cycles at N = 16 and 483 cycles at N = 8.

When requests meet on one flow or resource, the outcome is as follows:

* Two cells that would move the window arrive in one slot. Plane 0's cell
  is handled first and, with a held cell below its new expected number,
  takes a free store. Plane 1's cell is then an arrival during that forced
  release, and moves the target again when it lies beyond the window above
  it. Two cells of different flows that need no store both move their
  windows at once.
* A release step and an arrival of the same flow. They never fall in one
  cycle, because of the step rule below. The arrival is compared with the
  expected number left by the last step before its lookup cycle, so a cell
  whose number a timed gap has skipped by then is late.
* A timer expiry and a forced release on the same flow. The forced release
  takes over, and an expiry during it has no effect of its own. The timer
  restarts at every step of the forced release and, once it ends, runs on
  while the lost count is above zero.
* The last step of a forced release falls in the cycle in which a cell of
  another flow would take the store. The store is still taken in that
  cycle, so that cell is dropped as above. A cell handled in the next cycle
  finds the store free.
* A stale copy whose twin is parked finds its number parked and is
  eliminated.
* An egress flush during a forced release. Arrivals are discarded (8.4).
  The forced release goes on without releasing. The held cells below the
  target are discarded, and the parked cells are placed and then discarded
  with the other held cells. Each counts once in FLUSH_RSQ. The flush
  completes only after the forced release has ended (8.4).

The egress takes at most one release step per cycle, and a step releases at
most one cell. A flow is not stepped in the cycle in which one of its cells
is handled, nor in the cycle before it, which is its lookup cycle. Plane 0's
cell is handled at phase 1 and plane 1's at phase 2, so a flow with a cell
on both outlets in every slot can still be stepped at phases 3 and 4. A
forced release never takes phases 0 and 1, which are left to the other
flows. A flow receives at most two cells per slot and, at the ingress port
rate, at most 1.25 cells per slot on average. A protected flow, whose two
copies carry one cell, receives at most one cell per slot. Two steps per
slot therefore drain any backlog of held cells, and the flow does not fall
behind.

A failed cell whose identity names another egress, or a source of N or
above, is treated as of unknown flow.

8.2 Reassembly
--------------

Each flow has one reassembly context. A released cell must continue its
context: a first cell opens a packet, the index must be one more than the
previous cell's, and the last cell's bytes must bring the total to the
packet length in the header. A packet that breaks a rule is discarded whole
with its credits. RASM_DISC counts discard actions: the open part of a packet
at a gap, and each run of cells discarded up to a last cell, a first cell or
a gap, count once each. A complete packet is queued for transmission on its
flow.

Every cell but the last must carry 64 bytes. A first cell that arrives while
a packet is open discards the open packet and opens a new one. A cell that is
not first and finds no packet open is discarded with the cells that follow it
up to its last cell, a first cell or a gap, and counts once in RASM_DISC. A
gap and a release of the same flow in one cycle apply the gap first. A gap
that arrives alone (8.1) discards the open packet of its flow, which counts
once in RASM_DISC, and does nothing to a flow with no open packet. The
resequencer sends a gap alone only when the next cell of the flow is known
to have been lost, so no packet that can still be completed is discarded in
this way. Nothing else closes a packet whose next cell was lost, so this discard returns the
credits that the later cells of the flow can need. The credits of a
discarded packet return in one return after its places are freed.

8.3 Scheduling and shaping
--------------------------

Class 0 has strict priority while the PROT_BUCKET token count is above zero.
Classes 1 to 3 share by deficit round robin with the CLASS_QUANTUM quanta.
Inside each class, ingresses share by deficit round robin with quantum
512 * IN_WEIGHT bytes. A packet starts only while the SHAPER token count is
above zero. Token buckets add RATE/16 bytes every slot up to BURST and are
charged the packet's bytes when it starts, so a count may go negative. Each
cell read from the buffer has its CRC checked after correction. A failure
sets the error bit on the packet's last beat and counts in RASM_CRC. Credits
return when a cell's last beat is accepted.

A deficit round robin adds its quantum when its pointer moves to a queue,
serves the head packet while the deficit covers its length, and clears the
deficit of a queue it leaves empty. Class 0 goes below the other classes only
while classes 1 to 3 hold no complete packet. Both token buckets are empty
after reset. Disable and the shaper act when a packet is taken for readout,
which can be one packet ahead of the wire. Cells are read at most once per
four cycles, so packets whose cells carry 48 bytes or fewer leave idle cycles
on the port.

8.4 Disable and flush
---------------------

A disabled egress finishes its current packet and then holds its queues.

An ingress flush discards every queued packet of the ingress that has no
granted cell. A packet that is partly granted is kept and granted to its end,
and the packets behind it are discarded. Discarded cells count in FLUSH_ING
of the ingress. The flush completes, and its IN_FLUSH bit clears, when no
queued packet without a granted cell remains from before the flush.
Discarded cells are counted one per cycle, so FLUSH_ING can reach its final
value up to one cycle per discarded cell after IN_FLUSH clears.

An egress flush of e discards every cell for e in the switch. Packets for e
are dropped at admission with reason 8. Every ingress discards its queued
cells for e that have no grant, and the cells already granted are discarded
at their send slot instead of being sent. The egress discards the cells for
e that arrive from the planes, the cells in its buffer and its reassembly
contexts. A packet on the wire is cut short, and its next beat carries
``tlast`` and the error bit. Every discarded cell counts once, in the flush
counter of the unit that discards it (FLUSH_ING or FLUSH_DC of the ingress,
FLUSH_RSQ or FLUSH_RASM of egress e). These counters also count one cell per
cycle, so each can reach its final value up to one cycle per discarded cell
after OUT_FLUSH clears. Credit returns for e are ignored while the flush
runs.

At the send slot of a protected cell of e whose first copy has been sent,
its second copy is cancelled (7.5). A fetch of a new cell of e frees it even
when it carries the pair flag, and the ingress then owes one void send slot
for e. A later class 0 send slot of e that finds no half-sent cell uses an
owed void slot, without a fetch, before it fetches a new cell. The void slot
is taken from the send schedule and reported on ``void_valid`` in the same
way as a discarded cell, so it lowers both the pair-send count of 6.2 and
the flush count below.

At the egress, a beat already presented when the flush starts is held until
it is accepted (2.3). If its packet is still open after it, the next beat is
the cut beat: 16 zero bytes with ``tkeep`` all ones, ``tlast``, the error bit,
and the source and class of the packet in ``tuser``. The port then stays idle
until the flush completes. The cut packet counts in TX_PKT of its class, and
its cells whose last beat was not accepted count in FLUSH_RASM, as do the
cells of the open contexts and queued packets. A cell counts in TX_CELLS
when its last beat is accepted, and the cut beat belongs to no cell. Every
cell that arrives from a plane while the flush runs counts in FLUSH_RSQ,
whether it passed its outlet check or not, and so does every cell held or on
its way out of the resequencer. A cell of unknown identity still arms every
flow (8.1), because it may belong to another egress.

The flush completes in three steps. It waits until no cell for e remains in
any send schedule, either plane or the egress, and until no replica pick for
e is owed. The count of e rises by one for every table grant for e, replica
picks included, and falls by one for every cell that leaves an outlet of e,
is dropped for lag, is cancelled or is discarded at its send slot, and for
every void send slot of e. A pair grant therefore adds two, and a pair
whose cell is discarded at its first fetch is removed by that discard and by
the void slot of its replica pick. The flush also waits until the
resequencer of e holds no cell and has no forced release in progress, that
is until its park store is free (8.1). It then sets every credit counter of
e to its quota and clears the sequence state of every flow to e at both ends
(sequence numbers, expected numbers, lost counts, known-loss counts and gap
timers). Its OUT_FLUSH bit clears and status bit 8 is set in the next cycle.
Completion does not wait for credits, so a credit lost with a cell of no
identity (7.3) is recovered by a flush of its egress.

9 Registers
===========

9.1 Register map
----------------

Registers are 32 bits wide. Unlisted bits read zero and ignore writes.
Access types: RW read-write, RO read-only, W1C write one to clear, W1S write
one to set. Reset values marked N-dependent are given for N = 16 and N = 8.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x41545153
     - Identification.
   * - 0x0004
     - CONFIG
     - RO
     - N | 0x100
     - 4:0 N_PORTS, 15:8 VERSION.
   * - 0x0008
     - CTRL
     - RW
     - 0x1
     - 0 SCHED_EN. Clearing it stops new grants. Cells already granted are
       sent. 1 SCHED_IDLE, read-only, set while no table holds a count and
       none can be added (6.2).
   * - 0x000C
     - TAU
     - RW
     - 2
     - 3:0 ring step tau. Rejected while SCHED_IDLE is clear and for a value
       that is odd, zero or at least N.
   * - 0x0010
     - DEPTH
     - RW
     - 4
     - 4:0 search depth d. Rejected while SCHED_EN is set and outside 1 to N.
   * - 0x0014
     - CLASS_WT
     - RW
     - 0x2248
     - Reservation class weights, 4 bits each: 3:0 class 0, 7:4 class 1,
       11:8 class 2, 15:12 class 3. A zero weight is rejected.
   * - 0x0018
     - PLANE_CTRL
     - RW
     - 0x3
     - 1:0 plane enable. Clearing a bit takes the plane out of service; it
       drains. Setting it re-admits the plane from the next slot. A write
       that clears both bits is rejected.
   * - 0x001C
     - PLANE_STAT
     - RO
     - 0x33
     - 1:0 planes in service, 5:4 plane empty (no cell in any queue), 9:8
       plane quarantined.
   * - 0x0020
     - AGING
     - RW
     - 16
     - 7:0 switch-element aging limit, 1 to 20. A write above 20 sets 20.
   * - 0x0024
     - LAG
     - RW
     - 2
     - 2:0 lag distance LD, 1 to 7.
   * - 0x0028
     - GAP_AGE
     - RW
     - 256
     - 15:0 gap age in slots, 1 to 65535.
   * - 0x002C
     - INJ_CTRL
     - RW
     - 0
     - 0 ENABLE, 1 PLANE, 7:4 INGRESS, 8 ALL (every ingress), 31:16 COUNT.
       While ENABLE is set and COUNT is not zero, each cell sent by a
       selected ingress on the selected plane has payload bit INJ_BIT
       inverted after its CRC is computed, and COUNT decrements. Hardware
       clears ENABLE when COUNT reaches zero. An APB write in the same cycle
       as a decrement takes effect and the decrement is lost.
   * - 0x0030
     - INJ_BIT
     - RW
     - 0
     - 8:0 payload bit index, 0 to 511.
   * - 0x0034
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt status bits (9.3). A hardware set in the same cycle as a
       clear wins.
   * - 0x0038
     - IRQ_ENABLE
     - RW
     - 0
     - One enable per status bit.
   * - 0x0040
     - IN_DISABLE
     - RW
     - 0
     - One bit per ingress. A disabled ingress accepts and drops packets.
   * - 0x0044
     - OUT_DISABLE
     - RW
     - 0
     - One bit per egress. Packets to a disabled egress are dropped at
       admission, and the egress stops after its current packet.
   * - 0x0048
     - IN_FLUSH
     - W1S
     - 0
     - One bit per ingress. Discards the queued packets of the ingress that
       have no granted cell. The bit reads one until the flush completes.
   * - 0x004C
     - OUT_FLUSH
     - W1S
     - 0
     - One bit per egress. Egress flush (section 8).
   * - 0x0050
     - PMON_WINDOW
     - RW
     - 4096
     - 15:0 error window in slots, at least 1.
   * - 0x0054
     - PMON_THRESH
     - RW
     - 4
     - 7:0 plane error threshold per window, at least 1.
   * - 0x0058
     - SB_COR
     - RO, write clears
     - 0
     - Sideband words corrected in the planes, saturating at 2^32-1.
   * - 0x005C
     - SB_UNC
     - RO, write clears
     - 0
     - Uncorrectable sideband words seen in the planes, saturating.
   * - 0x0060
     - UNID_STAT
     - W1C
     - 0
     - One bit per egress. Set when a cell failed its outlet check at that
       egress with neither a good CRC nor a decodable sideband, so that a
       credit of that egress may be lost. An egress flush recovers it.

Port k has a block of registers at 0x1000 + 0x100k, for k below N.

.. list-table:: Per-port registers, offset from the port block
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - VOQ_THRESH
     - RW
     - 64
     - 10:0 cells. A packet is dropped if the cells queued in its VOQ plus its
       own cells exceed this.
   * - 0x04 + 4c
     - CLASS_THRESH[c]
     - RW
     - 256
     - 10:0 cells, for class c = 0 to 3 at this ingress, summed over
       egresses.
   * - 0x14
     - PROT_BUCKET
     - RW
     - 0x0C000280
     - Egress protected-class token bucket. 11:0 RATE in 1/16 byte per slot,
       31:16 BURST in bytes.
   * - 0x18
     - SHAPER
     - RW
     - 0x0C000500
     - Egress port shaper. 11:0 RATE in 1/16 byte per slot (0x500 is line
       rate), 31:16 BURST in bytes.
   * - 0x1C
     - CLASS_QUANTUM
     - RW
     - 0x00181818
     - Egress DRR quanta of classes 1, 2, 3 in 64-byte units: 7:0, 15:8,
       23:16. Zero is rejected.
   * - 0x20
     - IN_WEIGHT_LO
     - RW
     - 0x11111111
     - Egress DRR weight of ingresses 0 to 7, 4 bits each. Zero is rejected.
   * - 0x24
     - IN_WEIGHT_HI
     - RW
     - 0x11111111
     - Ingresses 8 to 15. Reads zero and ignores writes when N = 8.
   * - 0x40 + 4i
     - QUOTA[i]
     - RW
     - N-dependent
     - Credit quota of ingress i for this egress. 10:0 PROT, 26:16 OTHER.
       Reset 28 and 36 (N = 16), 48 and 80 (N = 8). Rejected when PROT is
       below 25, OTHER below 24, either above ``SEQ_WINDOW`` (1024/N), or
       the new sum over the ingresses of this egress above 1024.

A zero written to AGING, LAG, GAP_AGE, PMON_WINDOW or PMON_THRESH is
rejected. A write to SB_COR or SB_UNC clears the count but keeps the
increments of that cycle. COUNT of INJ_CTRL drops by the number of cells
corrupted in a cycle, so with ALL set it can pass zero within that cycle.

9.2 Counters
------------

Counter j of port k is a 64-bit value at 0x8000 + 0x200k + 8j, low word
first, for j from 0 to 39. Reading the low word returns it and latches the
high word, which the next read of the high word returns. The value read
counts every event up to a cycle between the start and the end of the
low-word access. One high-word latch is shared by every
counter. Counters are read-only and wrap modulo 2^64. The counter indices are the ``ATQ_EV_*`` values of ``atq_defs.vh`` and
are listed in the microarchitecture document, section 3.9.

9.3 Interrupts
--------------

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - Bit
     - Set when
   * - 0, 1
     - Plane 0 or plane 1 reached its error threshold in a window.
   * - 2, 3
     - Plane 0 or plane 1 became empty while out of service.
   * - 4
     - An ingress RAM word was uncorrectable.
   * - 5
     - An egress RAM word was uncorrectable.
   * - 6
     - A release that carries a gap, timed or after a window move, was made
       at any egress (RSQ_GAP).
   * - 7
     - A readout CRC check failed at any egress.
   * - 8
     - An ingress or egress flush completed.
   * - 9
     - A cell with no identity failed its outlet check (UNID_STAT).
