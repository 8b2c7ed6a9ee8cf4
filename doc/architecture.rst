==============================
Antequera-SF Microarchitecture
==============================

1 Overview
==========

Antequera-SF is a dual-plane cell switch on one 80 MHz clock. Packets enter
on 128-bit AXI4-Stream ports, are cut into 80-byte cells (a 16-byte header
and 64 bytes of payload, five beats), reserved by a cyclic-reservation-interval
scheduler against egress credits, carried over two baseline planes of
buffered 2x2 elements, resequenced and reassembled at the egress, and
scheduled out. Every internal cell link moves at most one cell per slot of
five cycles, so two planes give each port 2 cells per slot of fabric access
against 1.25 cells per slot of line payload.

The block diagram below shows one port of each kind and the shared units.

.. code-block:: text

      s_axis[k]                                                   m_axis[k]
          |                                                           ^
     +----v-----+  voq status  +---------+  credits  +---------+  +---+-----+
     | atq_ing  |------------->| atq_rsv |<----------| atq_egs |  | atq_egs |
     | cell RAM |<-------------| N tables|           +----^----+  +---^-----+
     | VOQ lists|   grants     | ring    |                |           |
     +----+-----+              +----+----+           +----+----+      |
          | fetch                   | send schedule  | atq_rasm|------+
     +----v-----+<------------------+                +----^----+
     | atq_dc   |                                         | release, RAM reads
     | header,  |   plane 0   +-----------------+    +----+----+
     | CRC, seq |------------>| atq_plane 0     |--->| atq_rsq |
     |          |   plane 1   | log2 N stages of|    | egress  |
     |          |------------>| atq_se 2x2      |--->| RAM,    |
     +----------+             +-----------------+    | reseq   |
                              | atq_plane 1     |    +----^----+
                              +--------+--------+         | verdicts
                                       +------------->+---+------+
                                                      | atq_pmon |
                                                      +----------+
      APB4 ---> atq_csr (registers, 64-bit counters, interrupt) ---> irq

The key figures of the two shipped builds are listed in the following table.

.. list-table:: Build figures
   :header-rows: 1

   * - Item
     - 16-port build
     - 8-port build
   * - Ports N, stages P = log2 N
     - 16, 4
     - 8, 3
   * - Switch elements per plane
     - 32
     - 12
   * - Ingress and egress buffer per port
     - 1,024 cells each
     - 1,024 cells each
   * - Credit quota per (ingress, egress), default
     - 28 protected, 36 other
     - 48 protected, 80 other
   * - Resequencing window per flow (``SEQ_WINDOW``)
     - 64
     - 128
   * - Valid ring step tau
     - even, 2 to 14
     - even, 2 to 6

2 Global conventions
====================

2.1 Clock, reset and slot counter
---------------------------------

Every unit runs on ``clk`` and takes the internal synchronous reset ``rst``
(active high). ``atq_slot`` drives the slot counter shared by every unit.

``atq_rst_sync`` asserts ``rst`` asynchronously from ``rst_n`` and releases it
after a two-flop synchronizer and two further stages. Its last stage is one
register per unit instance of ``atq_top`` and one for the slot counter (5N + 8
copies), all loaded from the same stage, so every unit leaves reset on the
same edge and its ``rst`` port is driven by a register output. The path into
the copies is timed at the top level, and each unit's own layout buffers and
times its reset tree from its ``rst`` port.

.. list-table:: Slot counter signals
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``slot_phase``
     - 3
     - Cycle within the slot, 0 to 4. Phase 0 is the first cycle after reset.
   * - ``slot_start``
     - 1
     - High when ``slot_phase`` is 0.
   * - ``slot_count``
     - 16
     - Slot number, incremented at phase 0, wraps modulo 2^16. Zero in the
       first slot after reset.

The gap timers of ``atq_rsq`` measure their ages across wraps of
``slot_count``. The unit keeps a turn bit above the count, which toggles when
the top bit of the count falls and is formed from the count in the wrap cycle
itself. Every timer stores its start slot with that bit, so its age is 17 bits
wide and stays at or above any GAP_AGE for more than a turn of the count.

A unit that uses the phase in many places keeps registered copies of it,
each decoded a cycle ahead from ``slot_phase`` and ``slot_start``, or from
another copy turned one phase on, and reset with ``rst``. Every copy
therefore equals the slot counter in every cycle, and no slot timing net
drives more than about a hundred loads. The following table lists the
copies.

.. list-table:: Slot phase copies
   :header-rows: 1

   * - Unit
     - Copies
   * - ``atq_plane``
     - One per stage
   * - ``atq_se``
     - One for the element control, one per queue for its control and
       writes, and one per queue place for the beat select of its reads
   * - ``atq_twin``
     - One for the record timer and the outlet headers, one per plane for
       the outlet nibbles, one per ingress for its records, one per stage of
       each plane, and two per lookup lane
   * - ``atq_dc``
     - One for the unit, one for the link control and one per plane for the
       link beats
   * - ``atq_pmon``
     - One for the plane state, one per plane and one per outlet checker

2.2 Port vectors
----------------

Verilog-2005 has no port arrays, so a per-port signal of width W over N ports
is a flat vector of N*W bits, and port k occupies bits ``[k*W +: W]``. Both
planes of a per-plane signal are packed the same way, plane 0 in the low bits.
A VOQ index is ``{class[1:0], egress[3:0]}``, six bits, for every build.

2.3 Fabric cell link
--------------------

Every link between ``atq_dc``, the switch elements and the plane outlets
carries one cell per slot at most. The header is beat 0 at phase 0 and payload
beat k is sent at phase k.

.. list-table:: Fabric link
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``*_valid``
     - 1
     - down
     - High on the five cycles of a cell, phases 0 to 4.
   * - ``*_data``
     - 128
     - down
     - Header at phase 0, payload bytes 16(k-1) to 16k-1 at phase k.
   * - ``*_sb``
     - 22
     - down
     - SECDED sideband codeword, held for all five beats.
   * - ``*_credit``
     - 1
     - up
     - One-cycle pulse when the receiving queue frees a place. The sender
       holds a counter per link that starts at 4 (``ATQ_SE_QUEUE_DEPTH``)
       and sends only while it is above zero. Plane outlets have no credit.

2.4 SECDED code
---------------

``atq_secded_enc`` and ``atq_secded_dec`` implement an extended Hamming code
for a data width D. The codeword is ``{parity, check[C-1:0], data[D-1:0]}``.
Data bit d is given Hamming position ``pos(d)``, the (d+1)-th integer of 3, 5,
6, 7, 9, 10, ... that is not a power of two. Check bit j is the XOR of the
data bits whose position has bit j set. The overall parity bit is the XOR of
every other codeword bit. The decoder corrects one flipped bit anywhere in the
codeword and flags two as uncorrectable.

.. list-table:: SECDED widths in use
   :header-rows: 1

   * - Use
     - D
     - C
     - Codeword
   * - Fabric sideband
     - 16
     - 5
     - 22
   * - RAM word
     - 64
     - 7
     - 72

2.5 CRC-32
----------

The cell CRC is CRC-32/ISO-HDLC (the Ethernet and zlib CRC: reflected
polynomial 0xEDB88320, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) over
the 80 bytes of the cell in order, with the CRC field (header bytes 12 to 15)
taken as zero. Byte k of beat b is ``data[8k+7:8k]`` and is cell byte
16b + k. The CRC is stored in header bits 127:96 as the plain 32-bit value.
``atq_crc32_step`` advances the CRC over one 128-bit beat per cycle.

3 Unit boundaries
=================

3.1 atq_ing to atq_rsv (per ingress)
------------------------------------

.. list-table:: VOQ status and grants
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``voq_pending``
     - 64
     - ing to rsv
     - The VOQ holds at least one admitted cell that has not been granted,
       and neither an ingress flush nor the flush cut sequence holds it
       back. It leaves registers and carries no egress flush mask. The
       scheduler hides the VOQs of an egress under flush itself, from the
       cycle in which its ``flush_active`` input rises.
   * - ``voq_head_last``
     - 64
     - ing to rsv
     - The oldest ungranted cell of the VOQ is the last cell of its packet.
       Valid while the VOQ holds an ungranted cell, with no flush mask,
       because the scheduler reads it for a grant that a flush may hide in
       the cycle the grant arrives.
   * - ``grant_valid``
     - 1
     - rsv to ing
     - One cell of ``grant_voq`` is granted. At most one per cycle and at
       most two per slot, driven from a register in the cycle after the
       picks at phases 1 and 3.
   * - ``grant_voq``
     - 6
     - rsv to ing
     - The granted VOQ. It always has ``voq_pending`` set.

A class 0 grant carries ``grant_pair`` (1 bit), set for a pair grant. The
ingress keeps the flag with the cell and returns it on ``cell_pair``. Replica
picks are not signalled to the ingress.

A grant picked in cycle c reaches ``atq_ing`` in cycle c+1, and
``voq_pending`` and ``voq_head_last`` reflect it from cycle c+2 on, so the
second pick of a slot and the first pick of the next see the VOQ after the
previous grant. The scheduler reads ``voq_head_last`` of the granted VOQ in
cycle c+1, when every earlier grant of that VOQ is already applied. The
flush sequence of ``atq_ing`` takes the arriving grant into its start and
pending flags in that same cycle. An admission may set ``voq_pending`` at any
cycle.

3.2 atq_rsv to atq_dc (per ingress)
-----------------------------------

``atq_rsv`` keeps the send schedule, one entry per target slot, each holding
the VOQs of up to two granted cells in grant order. It offers the oldest
entry whose target slot has begun and that holds cells. ``atq_dc`` pops it.

.. list-table:: Send schedule
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``sched_valid``
     - 1
     - rsv to dc
     - A due entry is offered.
   * - ``sched_two``
     - 1
     - rsv to dc
     - The entry holds two cells. Otherwise it holds one.
   * - ``sched_voq_a``
     - 6
     - rsv to dc
     - VOQ of the first cell.
   * - ``sched_voq_b``
     - 6
     - rsv to dc
     - VOQ of the second cell, valid with ``sched_two``.
   * - ``sched_pop``
     - 1
     - dc to rsv
     - The offered entry is taken. The next entry may be offered from the
       following cycle.

``sched_pop`` may depend combinationally on ``sched_valid``, so
``sched_valid`` must not depend on ``sched_pop``. An entry whose target slot
is s becomes due at phase 0 of slot s. ``atq_dc``
sends its cells from phase 0 of slot s+2 on, which gives the pipeline delay
D = 3 slots between the grant slot t and the send slot t + CRI + D.

3.3 atq_dc to atq_ing (per port)
--------------------------------

.. list-table:: Cell fetch
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``fetch_valid``
     - 1
     - dc to ing
     - Fetch and free the oldest unsent cell of ``fetch_voq``. At most one
       fetch per two cycles, and at least two slots after the grant. The VOQ
       always holds a granted unsent cell.
   * - ``fetch_voq``
     - 6
     - dc to ing
     - VOQ to fetch from.
   * - ``fetch_mode``
     - 1
     - dc to ing
     - 0 (``ATQ_FETCH_NEW``): the oldest unsent cell. It is freed unless it
       carries the pair flag, in which case it is kept for its second copy.
       1 (``ATQ_FETCH_KEPT``): the oldest kept cell of the VOQ, which is
       then freed. Its answer may be ignored, for a cancelled second copy.
   * - ``cell_pair``
     - 1
     - ing to dc
     - The cell was granted by a pair grant.
   * - ``cell_valid``
     - 1
     - ing to dc
     - Fetch answer, in request order, four cycles after the fetch.
   * - ``cell_payload``
     - 512
     - ing to dc
     - Payload bytes 0 to 63, byte k in bits ``[8k+7:8k]``, corrected.
   * - ``cell_first``, ``cell_last``
     - 1, 1
     - ing to dc
     - Cell position flags.
   * - ``cell_index``
     - 5
     - ing to dc
     - Cell number within its packet, 0 to 23.
   * - ``cell_bytes``
     - 7
     - ing to dc
     - Payload bytes in this cell, 1 to 64.
   * - ``cell_pkt_len``
     - 11
     - ing to dc
     - Packet length in bytes, 1 to 1536.
   * - ``cell_error``
     - 1
     - ing to dc
     - An uncorrectable RAM error was seen in this cell.

``atq_ing`` reads the pair flag of a new fetch in the cycle after the fetch,
and then either keeps the cell or releases it to the free list. It holds up
to 24 kept cells, which covers the 16 twin records and the six cells of the
``atq_dc`` send buffer. The pair flags take one bit per cell place, 1,024
flip-flops per ingress behind the RAM wrapper.

3.4 atq_dc to the planes (per port and plane)
---------------------------------------------

Each ingress drives inlet k of both planes with a fabric link (2.3). The
credit counter of each inlet tells ``atq_dc`` the first-stage queue length.

3.5 Plane outlets to atq_pmon and atq_rsq
-----------------------------------------

Outlet k of each plane is a fabric link without credit. ``atq_pmon`` and
``atq_rsq`` of egress k both watch the two outlet links of k. ``atq_pmon``
answers every cell one cycle after its last beat, that is at phase 0 of the
next slot.

.. list-table:: Outlet verdict, per outlet link
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``chk_valid``
     - 1
     - pmon to rsq
     - Verdict for the cell that ended in the previous cycle.
   * - ``chk_crc_ok``
     - 1
     - pmon to rsq
     - The CRC-32 over the cell matches the header CRC field.
   * - ``chk_sb_ok``
     - 1
     - pmon to rsq
     - The sideband decodes with no uncorrectable error and its corrected
       fields agree with the header (destination, source, class, paired
       flag, pair index, protected flag).
   * - ``chk_sb_id``
     - 16
     - pmon to rsq
     - The corrected sideband data, for the identity of a failed cell.
   * - ``chk_sb_unc``
     - 1
     - pmon to rsq
     - The sideband was uncorrectable.

A cell is good when both ``chk_crc_ok`` and ``chk_sb_ok`` are set. A failed
cell takes its identity from the header when ``chk_crc_ok`` is set, from the
sideband when only the sideband decoded, and is unknown otherwise.

3.6 atq_rsq to atq_rasm (per egress)
------------------------------------

.. list-table:: Release stream
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``rel_valid``
     - 1
     - rsq to rasm
     - A cell is released in flow order. At most one per cycle, never
       back-pressured.
   * - ``rel_addr``
     - 10
     - rsq to rasm
     - Egress RAM address of the cell.
   * - ``rel_src``, ``rel_class``
     - 4, 2
     - rsq to rasm
     - Flow of the cell.
   * - ``rel_first``, ``rel_last``, ``rel_index``, ``rel_bytes``,
       ``rel_pkt_len``
     - 1, 1, 5, 7, 11
     - rsq to rasm
     - Header fields of the cell.
   * - ``gap_valid``
     - 1
     - rsq to rasm
     - A gap was declared in flow (``gap_src``, ``gap_class``). The open
       packet of that flow is discarded before any later release of the flow.
       It is asserted together with ``rel_valid`` of the same flow, or alone
       when the gap timer of the flow expires with no cell held, its
       known-loss count above zero, and the flow has released a cell since
       its last gap alone (interface 8.1).
   * - ``gap_src``, ``gap_class``
     - 4, 2
     - rsq to rasm
     - Flow of the gap.

3.7 Egress RAM access (per egress)
----------------------------------

``atq_rsq`` owns the egress cell RAM and its free list. ``atq_rasm`` reads
cells for transmission and returns addresses. Every cell that is held or
parked (interface specification, section 8.1) takes a place on arrival. The
address of a parked cell waits in a park table of ``SEQ_WINDOW`` entries
beside the held-address table until the release step that frees its window
position. It is copied into the held-address table in the next cycle, and
the cell is later released from there like any other held cell. A forced
release steps only at phases 2 to 4, so the copy falls at phase 3, 4 or 0,
when no arrival writes the held-address table, which has one write port.

.. list-table:: Egress RAM read and free
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``rd_req``
     - 1
     - rasm to rsq
     - Read the cell at ``rd_addr``. At most one per four cycles.
   * - ``rd_addr``
     - 10
     - rasm to rsq
     - Cell address.
   * - ``rd_valid``
     - 1
     - rsq to rasm
     - Read answer, in order, at most four cycles after the request.
   * - ``rd_cell``
     - 640
     - rsq to rasm
     - The whole cell after SECDED correction, header in bits 127:0.
   * - ``rd_unc``
     - 1
     - rsq to rasm
     - An uncorrectable RAM error was seen.
   * - ``free_valid``
     - 1
     - rasm to rsq
     - Return ``free_addr`` to the free list. At most one per cycle.
   * - ``free_addr``
     - 10
     - rasm to rsq
     - Address to free.

3.8 Credit return to atq_rsv (per egress)
-----------------------------------------

Each egress returns credits on one port. ``atq_egs`` merges the returns of
``atq_rsq`` (failed, late, eliminated and flushed cells), ``atq_rasm``
(discarded packets) and its own (cells sent).

.. list-table:: Credit return
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``credit_valid``
     - 1
     - egress to rsv
     - Return ``credit_count`` credits to ingress ``credit_src`` for this
       egress.
   * - ``credit_src``
     - 4
     - egress to rsv
     - Ingress that owns the credits.
   * - ``credit_prot``
     - 1
     - egress to rsv
     - The credits belong to the protected counter. Otherwise the other
       counter.
   * - ``credit_count``
     - 11
     - egress to rsv
     - Number of credits, 1 or more.

Inside an egress the units offer returns to ``atq_egs`` with the same four
signals plus a ready: ``atq_rsq`` on ``rsq_credit_*`` and ``atq_rasm`` on
``rasm_credit_*``. The returns of ``atq_egs`` for cells sent have priority,
and the other two sources alternate. Each source holds a small queue.

3.9 Events to atq_csr
---------------------

Every unit reports counter events to ``atq_csr`` as a pulse per event on a
per-port vector of 32 bits. Bit k adds one to counter k of that port in the
same cycle (see ``ATQ_EV_*`` in ``atq_defs.vh``). Each bit has exactly one
owner.

.. list-table:: Event owners
   :header-rows: 1

   * - Bits
     - Owner
     - Counter
   * - 0 to 3
     - atq_ing
     - Packets admitted, per class.
   * - 4 to 12
     - atq_ing
     - Packets dropped, per reason (``ATQ_DROP_*`` plus 4).
   * - 13, 14
     - atq_ing
     - Fetched cells with a corrected word, and with an uncorrectable word.
   * - 15
     - atq_dc
     - Sends that waited for a twin record.
   * - 16 to 19
     - atq_egs
     - Packets sent, per class.
   * - 20
     - atq_egs
     - Cells sent.
   * - 21 to 24
     - atq_rsq
     - Failed cells, late cells (with good cells dropped ahead of the
       window), gaps (every release that carries a gap, timed or after a
       window move), eliminated copies (with stale copies behind the
       expected number or already held).
   * - 25, 26
     - atq_rasm
     - Discards, readout CRC errors. RASM_DISC counts discard
       actions: the open part of a packet at a gap, and each run of cells
       discarded up to a last cell, a first cell or a gap, count once each.
   * - 27, 28
     - atq_rsq
     - Cells read from the egress RAM with a corrected word, and with an
       uncorrectable word. Bit 22 also counts cells dropped beyond the
       resequencing window.
   * - 29, 30
     - atq_pmon
     - Failed outlet checks of this egress on plane 0 and plane 1.
   * - 31
     - atq_ing
     - Packets received, whether admitted or dropped.
   * - 32
     - atq_twin
     - Copies dropped for lag, at the source ingress.
   * - 33
     - atq_dc
     - Second copies cancelled.
   * - 34
     - atq_ing
     - Cells discarded by an ingress or egress flush at this ingress.
   * - 35
     - atq_dc
     - Granted cells discarded at the send slot by an egress flush.
   * - 36
     - atq_rsq
     - Cells discarded by an egress flush at this egress, on arrival or held.
   * - 37
     - atq_rasm
     - Cells discarded by an egress flush in the reassembly contexts and
       packet queues of this egress.

3.10 Configuration from atq_csr
-------------------------------

``atq_csr`` drives every configuration field as a register output, named
``cfg_<field>``. Per-port fields are flat vectors (2.2). The quotas are packed
as ``cfg_quota[(e*N+i)*22 +: 22]`` = {OTHER, PROT} for egress e and ingress
i, and the egress weights as ``cfg_in_weight[(e*N+i)*4 +: 4]``. The counters
keep an 11-bit pre-counter per counter in ``atq_csr`` and flush one per cycle
into a two-port RAM of 64-bit words. Counter j of port k is word
``k*64 + j`` of that RAM, for j below ``ATQ_EV_W`` (40). Field widths and reset
values are those of the register map in the interface specification.

3.11 atq_rasm to atq_egs (per egress)
-------------------------------------

A reassembly context is indexed by class times N plus source. ``atq_rasm``
tells ``atq_egs`` which contexts hold a complete packet and the length of
each head packet, ``atq_egs`` selects one context, and ``atq_rasm`` streams
that packet's beats from the egress RAM into ``atq_egs``.

.. list-table:: Packet selection and beat stream
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``ctx_pkt``
     - 4N
     - rasm to egs
     - The context holds at least one complete packet.
   * - ``ctx_head_valid``
     - 4N
     - rasm to egs
     - The head length is valid. It is low for two cycles after a packet is
       taken while more are queued.
   * - ``ctx_head_len``
     - 44N
     - rasm to egs
     - Length of the head packet in bytes.
   * - ``sel_valid``, ``sel_ctx``
     - 1, log2(4N)
     - egs to rasm
     - The head packet of ``sel_ctx`` is taken.
   * - ``sel_ready``
     - 1
     - rasm to egs
     - Every read of the previous packet has been issued.
   * - ``beat_*``
     - 
     - rasm to egs
     - Beat stream with valid and ready: data, keep, last, cell end, error,
       source and class.

The event vectors of ``atq_rasm`` and ``atq_egs`` are ORed in ``atq_top``.

3.12 atq_dc and atq_twin (per ingress)
--------------------------------------

``atq_twin`` holds 16 records per ingress. ``atq_dc`` reserves a record when
it builds the header of a first copy, reports each copy as it enters a
plane, and asks for the state of the first copy before it sends the second.

.. list-table:: Record requests
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``tw_free_valid``, ``tw_free_pair``
     - 1, 4
     - twin to dc
     - A record is free, and the lowest free index.
   * - ``tw_take_valid``
     - 1
     - dc to twin
     - Reserve record ``tw_free_pair`` for a first copy. Only while
       ``tw_free_valid`` is set. The record is busy from the next cycle.
   * - ``tw_take_dest``, ``tw_take_seq``
     - 4, 16
     - dc to twin
     - Egress and sequence number of the cell, with ``tw_take_valid``.
   * - ``tw_sent_valid``
     - 2
     - dc to twin
     - Bit p is set when a copy of record ``tw_sent_pair`` p enters plane p,
       in the cycle of its header beat (phase 0). Its position becomes 0.
   * - ``tw_sent_pair``, ``tw_sent_second``
     - 2 x 4, 2
     - dc to twin
     - Record of the copy on each plane, and whether it is the second copy.
       Plane 0 is in the low bits.
   * - ``tw_cancel_valid``, ``tw_cancel_pair``
     - 1, 4
     - dc to twin
     - The second copy of the record is cancelled. ``atq_twin`` returns its
       credit. Raised at phases 2 to 4 only, because the offer lookups read
       the records at phases 1 and 2.
   * - ``tw_query_pair``
     - 4
     - dc to twin
     - Record whose first copy is asked about.
   * - ``tw_query_passed``, ``tw_query_failed``
     - 1, 1
     - twin to dc
     - The first copy of ``tw_query_pair`` has passed its outlet check, or
       has failed it. Combinational, from the record state of this cycle.

Each plane has its own report, so copies of two different records of one
ingress can enter the two planes in the same cycle. At most one of them is a
first copy, because an ingress reserves at most one record per slot, and the
first and second copy of one record are never reported in one cycle.

A take and the sent report of the same record may fall in one cycle, in
which case the sent report applies to the record just reserved. The free
index and the query answers change only at clock edges, so a take always
reserves the index that ``tw_free_pair`` shows in its own cycle.

3.13 Planes and atq_twin (per plane)
------------------------------------

Each switch element offers up to four cells (offer k is queue k/2 for output
k%2). For every paired offer ``atq_twin`` returns the role, the distance and
the lag-drop mark. Element E of a plane is element ``E mod N/2`` of stage
``E div N/2``, and the plane's vectors hold four offers and two outputs per
element in that order.

.. list-table:: Offer lookups, moves and drops
   :header-rows: 1

   * - Signal
     - Width per element
     - Direction
     - Meaning
   * - ``tw_offer_paired``
     - 4
     - plane to twin
     - Offer k is valid and paired. Stable from phase 1 to phase 4.
   * - ``tw_offer_id``
     - 4 x 8
     - plane to twin
     - Source ingress (7:4) and pair index (3:0) of offer k, from the
       corrected sideband.
   * - ``tw_offer_role``
     - 4 x 2
     - twin to plane
     - Role of offer k (``ATQ_ROLE_*``), valid at phase 4.
   * - ``tw_offer_dist``
     - 4 x 3
     - twin to plane
     - Distance of offer k to its twin in stages, valid at phase 4.
   * - ``tw_offer_lag``
     - 4
     - twin to plane
     - Offer k is to be dropped for lag, valid at phase 4.
   * - ``tw_move_valid``, ``tw_move_id``
     - 2, 2 x 8
     - plane to twin
     - A paired cell leaves through output o in this slot. Valid at phase 0
       of the slot in which it is sent. Its position becomes the element's
       stage plus one, except at the last stage, which reports no move.
   * - ``tw_drop_valid``, ``tw_drop_id``
     - 4, 4 x 8
     - plane to twin
     - Offer k was dropped for lag at the end of the last slot. Valid at
       phase 0.

An unpaired offer, or a paired offer whose record is not busy or whose copy
is not in this plane, gets role ``ATQ_ROLE_SINGLE``, distance 0 and no lag
mark. The lookups may be spread over phases 1 to 3 and registered, because
moves and outlet verdicts update the records at phase 0, and each element
reads only the records of the ingresses that can reach it.

``atq_twin`` takes the vectors of plane 0 with the prefix ``p0_`` and those
of plane 1 with ``p1_`` (for example ``p1_tw_move_id``). An element of stage
s is reached from the 2^(s+1) inlets of block e mod (N/2^(s+1)) of the
baseline wiring, so its lookups read 16 x 2^(s+1) records. Each record
offers one view per plane, made of the role of the copy held in that plane
and the position of its twin. A move names the new position directly as the
element's stage plus one. Move and drop reports are decoded per report into
a one-hot vector over the records of the ingresses that reach the element
and ORed per plane, so each record sees at most one move and one drop per
plane per cycle.

The lookups of an element run in two lanes, and lane l serves offers l and
l + 2, the two offers for output l. A lane narrows every reachable ingress to
the record of an offer's pair index, then picks the offer's ingress from the
narrowed views. The result is formed from the picked view: the role, the
distance (the absolute difference between the element's stage and the
twin's position) and the lag mark (twin at position P and P - s at least
LAG). The schedule of lane l is given in the following table. Every phase
ends in a register, and at phase 3 the pick of offer l + 2 feeds its result
in the same cycle. The view picked for offer l at phase 2 is held, so the
results of all four offers load together at the end of phase 3 and are
valid from phase 4 until the end of phase 3 of the next slot.

.. list-table:: Lookup schedule of lane l
   :header-rows: 1

   * - Phase
     - Narrowing
     - Pick
     - Result
   * - 1
     - Offer l
     - None
     - None
   * - 2
     - Offer l + 2
     - Offer l, held
     - None
   * - 3
     - None
     - Offer l + 2
     - Offers l and l + 2, from their views, ``offer_paired`` and LAG
   * - 4
     - None
     - None
     - Presented to the element

The narrowing of phase 2 must see the records of phase 1. Moves, drops,
sends, outlet verdicts and timer releases change the records at phase 0.
``atq_dc`` cancels a second copy only at phases 2 to 4, so the change is
seen from phase 3 on, and a cancel at phase 1 is not allowed. Takes and
credit returns change only records with no copy in a plane, which read as
singles at both phases.

The roles swap at the end of the cycle in which the replica's position
becomes greater than the original's, after every report of that cycle is
applied. Two copies that reach the same position keep their roles.

3.14 atq_twin to atq_rsq (per outlet)
-------------------------------------

``atq_twin`` takes the outlet verdicts of ``atq_pmon`` (3.5) at phase 0 and
answers each one at phase 1 on the outlet's own signals. ``atq_rsq`` acts on
a verdict together with this answer. It handles the cell of plane 0 at phase
1 and the cell of plane 1 at phase 2 with its answer registered, so plane 0
always goes first. A verdict without an answer is taken as that of an
unpaired cell.

The identity of a verdict comes from the header of the cell, which
``atq_twin`` keeps from the outlet links (``s_p0_valid``, ``s_p0_data``,
``s_p1_valid``, ``s_p1_data``, N and N x 128 bits each) at phase 0 of the
slot in which the cell leaves. It takes the source, pair index, paired flag
and sequence number from the header when ``chk_crc_ok`` is set, and the
source, pair index and paired flag from ``chk_sb_id`` when only the sideband
decoded. The sequence number of the cell on each outlet is compared with
that of the record of its egress over phases 1 to 4, a nibble per phase. A
verdict updates only a record whose egress is the outlet's and whose copy on
that plane is in flight. A good copy updates it to passed (position P) and a
failed copy to failed. A failed paired copy that names no such record is
answered as a sole copy.

.. list-table:: Outlet tags, per outlet link
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``tw_out_valid``
     - 1
     - twin to rsq
     - Answer to the verdict of the previous cycle on this outlet.
   * - ``tw_out_elim``
     - 1
     - twin to rsq
     - The good copy is to be eliminated (its twin passed first, passes on
       plane 0 in the same cycle, or the copy is stale).
   * - ``tw_out_sole``
     - 1
     - twin to rsq
     - A failed cell is a sole-copy discard and arms its gap timer. Always
       set for an unpaired cell and for a cell of unknown identity.

3.15 Credit returns of atq_twin (per ingress)
---------------------------------------------

``atq_twin`` returns one protected credit per cycle per ingress on
``tw_credit_valid`` and ``tw_credit_dest`` (4 bits), with ``tw_credit_lag``
set for a lag drop and clear for a cancelled second copy. ``atq_rsv`` adds
it to the protected counter of (ingress, ``tw_credit_dest``) in the next
cycle and has no ready. The lag-drop events of counter 32 are pulsed on the
ingress's event vector in the cycle of the drop.

The credits owed by the records of one ingress are returned lowest record
first, one per cycle, in the cycle after the drop report or the cancel at
the earliest. Several copies of one ingress can be dropped in the same
cycle, so event 32 of the ingress is pulsed with the credit return of each
lag drop (``tw_credit_valid`` and ``tw_credit_lag`` both set). Every drop is
therefore counted exactly once, at most 16 cycles after it.

A record is released at the clock edge that accounts for its last copy or,
with credits owed, at the edge that takes the last of them for return. The
record timer counts the ticks (``timer_tick``) of a slot counter, once both
copies have been sent or cancelled, and releases the record at its second
tick. The counter wraps at the period that a constant table gives for the
timer's own copy of AGING (interface specification, section 7.5). That copy
follows a raise of AGING at once and restarts the counter. A lowering
restarts the counter too, and the copy takes the lower value at the next
tick if AGING has not changed again by then.

The remaining ports of ``atq_twin`` are listed in the following table.

.. list-table:: Other ports of atq_twin
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``cfg_lag``
     - 3
     - in
     - The LAG register field.
   * - ``ev``
     - N x 40
     - out
     - Per-ingress event vector (3.9). Only bit 32 is driven.
   * - ``tw_busy``
     - N x 16
     - out
     - Record k of ingress i is busy, bit ``i*16+k``. It is read by the
       checker and may be left open.

3.16 Egress flush control
-------------------------

``atq_flush`` runs the egress flushes. It counts, per egress, the cells
granted and not yet out of the planes, and sequences each flush with the
signals in the following table.

.. list-table:: Flush signals
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``flush_req``
     - N
     - csr to flush
     - OUT_FLUSH bits written to one. A bit already running is ignored.
   * - ``flush_active``
     - N
     - flush to all
     - Egress e is being flushed, from the cycle after the request until
       the cycle of ``flush_restore``.
   * - ``flush_restore``
     - N
     - flush to dc
     - One-cycle pulse: clear the sequence numbers of flows to e.
   * - ``flush_restore_early``
     - N
     - flush to rsv, rsq
     - ``flush_restore`` one cycle early. The scheduler and the resequencer
       register it, the scheduler per egress block and the resequencer per
       pair of flows, so that the credit counters of e are set to their
       quotas and the flow state of e is cleared in the cycle of
       ``flush_restore``, with no net of several thousand loads.
   * - ``flush_done``
     - N
     - flush to csr
     - One cycle after ``flush_restore``. Clears the OUT_FLUSH bit and sets
       status bit 8.
   * - ``pick_valid``, ``pick_dest``
     - N, 4N
     - rsv to flush
     - Every table grant of an ingress in this cycle, replica picks
       included, and its egress.
   * - ``void_valid``, ``void_dest``
     - N, 4N
     - dc to flush
     - A send-schedule cell of an ingress was discarded by a flush at its
       send slot, and its egress. A cancelled second copy is not reported
       here, because its credit return from ``atq_twin`` counts it.
   * - ``replica_owed``
     - N
     - rsv to flush
     - Some ingress has a replica count above zero for egress e.
   * - ``ing_flush_busy``
     - N
     - ing to flush
     - The ingress still holds ungranted cells for an egress with
       ``flush_active`` set.
   * - ``egr_flush_idle``
     - N
     - egress to flush
     - Egress e holds no cell in its resequencer, buffer, contexts or
       packet queues, has no credit return pending, and is not sending.
   * - ``rsq_force_idle``
     - N
     - rsq to flush
     - The park store of egress e is free, so no forced release is in
       progress. Registered from the state of the cycle before.

The count of egress e rises with every pick for e and falls with every cell
that leaves outlet e of either plane (``chk_valid``), every credit return
of ``atq_twin`` for e (lag drops and cancelled copies) and every void for e.
The flush of e restores when the count is zero, no replica is owed for e, no
ingress is busy and the egress is idle with its park store free, all in one
cycle at least one whole slot after ``flush_active`` rose.

The count takes up to N picks, N voids, N credit returns and two outlet
cells of one egress in a cycle. It is updated two cycles after its events,
so a restore also requires that no event for e was seen in its own cycle or
the cycle before. A flush therefore restores up to two cycles after its last
event, and several egresses can flush at the same time.

Inside the egress, ``atq_rsq`` drives ``rsq_idle`` and ``atq_rasm`` drives
``rasm_idle`` to ``atq_egs``, which drives ``egr_flush_idle`` as their AND
with its own idle state. Each is registered from the state of the cycle
before, and that state includes the outlet verdicts, so a cell that leaves an
outlet of e holds ``egr_flush_idle`` low from the next cycle until it has
been discarded.


4 Latency budget
================

4.1 Steps of a protected cell
-----------------------------

A protected cell is timed from its first beat at the ingress to its first
beat at the egress. The requirement is 320 cycles at the 99.9th percentile
at 80 percent uniform load in the 16-port build. Every cell of a packet
leaves after the packet's last cell has been released, because reassembly
stores the whole packet and checks it, so the slowest cell is normally the
first cell of a packet.

The following table gives the steps, what sets each of them, and its floor
in the 16-port build for a packet of eight cells.

.. list-table::
   :header-rows: 1

   * - Step
     - Set by
     - Floor (cycles)
   * - First beat to admission
     - Packet stored whole before admission (32 beats)
     - 35
   * - Admission to original grant
     - Pick conditions of the Interface Specification (6.2)
     - 5
   * - Grant to first send
     - Reservation interval, CRI + 3 slots
     - 15 to 90
   * - First send to first arrival
     - log2 N stages of one slot each
     - 20
   * - Arrival to release
     - Resequencer, first copy of a pair released
     - 10
   * - Release to last cell released
     - One pair grant per slot, with the CRI rising by tau each slot
     - 25 to 105
   * - Last cell released to first beat out
     - Egress pipeline and a 512-byte packet already on the wire
     - 10 to 45

An ingress makes two picks per slot and a pair grant uses both, one as the
original and one as the replica in the next slot, so a packet of eight
protected cells takes at least eight slots to grant. The send slot of each
cell is its grant slot plus its CRI plus 3, and the CRI rises by tau every
slot modulo N, so with tau = 2 the last cell of a packet granted in eight
consecutive slots is sent 19 to 25 slots after the first grant (95 to 125
cycles). These steps follow from the reservation scheme and store-and-forward
reassembly, which stand. Along the first cell of a packet their worst cases
sum to about 240 cycles (35 + 5 + 125 + 20 + 10 + 45), which leaves about 80
cycles at the 99.9th percentile for the wait between admission and the first
grant and for queueing in the planes.

4.2 Measured steps
------------------

The figures below were taken by the latency probe of ``m_latency`` with
``make test-top TOP_PORTS=8 TOP_TESTS=m_latency`` (seed 1, 8 ports, 3,912
cells) on a trial scheduler in which class 0 was unmetered by the allowance
and picked ahead of the class round robin. That trial was withdrawn (4.4),
so the figures describe the steps, not the shipped pick rule. The following
table gives the mean of each step over all cells and over the slowest 0.1
percent.

.. list-table::
   :header-rows: 1

   * - Step
     - Mean of all cells (cycles)
     - Mean of slowest 0.1 percent (cycles)
   * - First beat to admission
     - 18.0
     - 10.0
   * - Admission to original grant
     - 40.1
     - 316.0
   * - Grant to first send
     - 48.2
     - 67.5
   * - First send to first arrival
     - 31.7
     - 37.5
   * - Arrival to release
     - 10.4
     - 10.0
   * - Release to last cell released
     - 46.5
     - 60.0
   * - Last cell released to first beat out
     - 42.3
     - 68.0
   * - Total
     - 237.2
     - 569.0

The 99.9th percentile of that run is 569 cycles and the median 223. Every
step except the wait for the original grant is within its floor and
ordinary queueing. The tail is set by that wait, so the target cannot be
met while a protected VOQ can wait hundreds of cycles for a grant.

4.3 What holds a protected grant back
-------------------------------------

For every pick at which a class 0 VOQ with an ungranted cell is not granted,
the probe records the first pick condition that the VOQ fails, and charges
each slot with the condition of its last pick. The following table gives the
share of those slots in the run of 4.2.

.. list-table::
   :header-rows: 1

   * - Condition
     - Share of waiting slots
   * - Granted in the slot
     - 49.2 percent
   * - Table count for the egress at the cap
     - 33.8 percent
   * - Send-schedule entry of the target slot still full, or the oldest
       entry too old
     - 8.7 percent
   * - Pair-send limit reached
     - 4.3 percent
   * - Another class 0 VOQ granted first
     - 4.0 percent
   * - Class choice, search window, credit, pick count
     - 0 percent

With class 0 ahead of the class round robin, neither the class choice nor
the search window holds a protected VOQ. The table count at the cap is the
remaining throttle. With tau even the first reserver of every table has the
parity of N-1, so an ingress of the other parity never sees a cleared table,
and an egress whose entries the earlier reservers take stays closed to it
for as long as they have demand.

4.4 Pick rules tried and withdrawn
----------------------------------

Two changes of the pick rule were measured and withdrawn, and the shipped
rule is that of the Interface Specification (6.2, 6.3). The results are
given in the following table, each from ``make measure`` (m_latency, 16
ports, seed 1).

.. list-table::
   :header-rows: 1

   * - Trial
     - 99.9th percentile, median (cycles)
     - Reason for withdrawal
   * - Class 0 not metered by the allowance
     - 976, 291
     - With protected traffic from every ingress to one egress, the
       ingresses of the first reserver's parity fill every table, and an
       ingress of the other parity gets no grant for 512 slots (atq_rsv
       unit testbench).
   * - As above, with class 0 picked ahead of the class round robin and
       its VOQ pointer held to a packet
     - 960, 288
     - The same starvation. Also, class 0 spread over two egresses can take
       every pick of an ingress, which no register bounds, and an ingress
       whose class 1 VOQ is never picked keeps the allowance of that egress
       from reloading, which stops classes 1 to 3 of every other ingress
       there (design review DR-25).

An allowance of its own for class 0 was rejected before it was built
(design review LR-1). A third rule was then written and built outside this
release. Class 0 was charged to the shared allowance and could overdraw it
to a floor, a protected packet held class 0 of its ingress until its last
cell was granted, and classes 1 to 3 left the last unit of an egress to
class 0 in the first reservers of a table. The scheduler probe (4.5), run
on a copy of the reference model with that rule, still put its 99.9th
percentile well above the target, also with a packet admitted at its first
cell. An independent review then found that the overdraw, the precedence
and the hold each starve a class or an egress (design review R1-1 to R1-3),
so the rule was withdrawn. A second trial with the fixes of that review also
misses the target (4.7), and the shipped rule is still that of the Interface
Specification (6.2, 6.3).

4.5 Scheduler probe
-------------------

``make sched-probe`` runs the scheduler of the reference model, which is
bit-exact with ``atq_rsv``, at model speed under the traffic of
``m_latency``. The packets are 512 bytes long, each ingress offers 80
percent load with the idle gaps of the top-level testbench, 20 percent of
the packets are protected and the destinations are uniform. Every other step
is a timing model, so the figures estimate the switch and do not measure it.
The models are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Step
     - Model
   * - Ingress
     - One beat per cycle, ``tready`` always high and no admission drops. A
       packet is admitted in the cycle after its last beat, or each cell
       after its own last beat with ``-admit-first``, and the scheduler sees
       it one cycle later.
   * - Send
     - The send-schedule entry is taken two slots ahead and sent in slot
       t + CRI + D, with D set by ``-delay`` (3 by default). The first copy
       takes the plane with the shorter first stage, and 13 cycles are added.
   * - Planes
     - A butterfly of log2 N stages with an unbounded queue per element
       output and one slot per stage. Cells that meet are ordered single,
       original, replica.
   * - Resequencing
     - A cell is released 10 cycles after its first copy arrives, in flow
       order.
   * - Egress
     - A packet starts 17 cycles after its last cell is released. Class 0
       has strict priority under the reset PROT_BUCKET, and classes 1 to 3
       share by class DRR and ingress DRR.
   * - Credits
     - A credit returns 2 cycles after the second copy of a pair arrives,
       and another 2 cycles after the cell's last beat leaves.

The probe leaves out lag drops, aging, twin records, plane backpressure,
admission drops, flushes and failover. The 13 and 17 cycles were set from
the mean steps from grant to first send and from last release to first beat
out of the 8-port latency probe of the top-level testbench. With ``-case`` the
uniform load is replaced by one of the hot-egress cases of 4.7 and 4.8, and
the probe prints for every VOQ with demand its grants, its share of the
egress and its worst wait, the longest time in the window in which it held
a visible ungranted cell and received no grant.

The probe was compared with the switch on the shipped rule. The following
table gives both, with the run length of ``m_latency`` (20,000 cycles) and
with runs of 400,000 cycles.

.. list-table::
   :header-rows: 1

   * - Source
     - Protected cells
     - Median (cycles)
     - 99.9th percentile (cycles)
   * - Switch, 16 ports, ``make measure``, seed 1
     - 8,128
     - 310
     - 1,175
   * - Probe, 16 ports, 20,000 cycles, seeds 1 to 10
     - 7,243 to 7,961
     - 275 to 280
     - 658 to 1,051
   * - Probe, 16 ports, 400,000 cycles, seeds 1 to 3
     - 153,319 to 153,903
     - 275 to 276
     - 748 to 769
   * - Switch, 8 ports, ``make test-top8 TOP_TESTS=m_latency``, seed 1
     - 3,920
     - 230
     - 702
   * - Probe, 8 ports, 20,000 cycles, seeds 1 to 10
     - 3,768 to 4,102
     - 219 to 231
     - 497 to 694
   * - Probe, 8 ports, 400,000 cycles, seed 1
     - 76,922
     - 224
     - 546

The mean steps of the 8-port runs of seed 1 are compared in the following
table. The latency probe of the switch does not print the mean of the step
from release to last cell released.

.. list-table::
   :header-rows: 1

   * - Step
     - Switch (cycles)
     - Probe (cycles)
   * - First beat to admission
     - 18.0
     - 18.0
   * - Admission to original grant
     - 54.0
     - 41.7
   * - Grant to first send
     - 44.6
     - 48.4
   * - First send to first arrival
     - 29.7
     - 34.7
   * - Arrival to release
     - 10.5
     - 10.0
   * - Last cell released to first beat out
     - 42.3
     - 42.6
   * - Total
     - 251.4
     - 237.3

The probe reads low. Its median is 30 to 35 cycles below that of the switch
at 16 ports and 8 cycles below at 8 ports on seed 1, and the switch's 99.9th
percentile lies above the highest seed of the probe at both sizes. The
printed mean steps agree within 5 cycles except the wait for the original
grant, which is 12 cycles longer in the switch, so part of that wait comes
from an input that the probe does not model. A rule that misses the target in the probe is
therefore expected to miss it in the switch by more. At the length of
``m_latency`` the 99.9th percentile rests on the slowest packet, so the
figures below come from runs of 400,000 cycles.

4.6 Budget of the shipped rule
------------------------------

The following table gives each step of the shipped rule from ``make
sched-probe`` (16 ports, seed 1, 400,000 cycles). The means of the slowest
0.1 percent of cells add up to the total of that column, while the medians
and the percentiles of single steps do not.

.. list-table::
   :header-rows: 1

   * - Step
     - Median (cycles)
     - 99.9th percentile (cycles)
     - Mean of slowest 0.1 percent (cycles)
   * - First beat to admission
     - 20
     - 32
     - 17.9
   * - Admission to original grant
     - 34
     - 437
     - 393.6
   * - Grant to first send
     - 70
     - 125
     - 80.0
   * - First send to first arrival
     - 40
     - 165
     - 60.3
   * - Arrival to release
     - 10
     - 10
     - 10.0
   * - Release to last cell released
     - 50
     - 360
     - 195.4
   * - Last cell released to first beat out
     - 42
     - 97
     - 54.5
   * - Total
     - 276
     - 748
     - 811.7

Seeds 2 and 3 give 275 and 756, and 275 and 769. The tail is the wait for
the original grant and the spread of a packet's later cells behind it. Of
the picks at which a first cell that waited more than 150 cycles was not
granted, 93 percent found the allowance of its egress at zero, so the wait
is that for the reload of 6.3. The table count at the cap held 3 percent of
them. With a packet admitted at its first cell the shipped rule gives 247
to 248 cycles at the median and 703 to 726 at the 99.9th percentile (seeds
1 to 3).

The allowance is 8 * IN_WEIGHT, one 512-byte packet at the reset weight, so
a protected packet that follows another packet of its ingress to the same
egress within one reload round waits for the next reload. Raising IN_WEIGHT for every ingress
(``-weight``) keeps the shares and raises every allowance. The results are
given in the following table (seeds 1 to 3).

.. list-table::
   :header-rows: 1

   * - IN_WEIGHT of every ingress
     - Median (cycles)
     - 99.9th percentile (cycles)
     - Worst wait with every ingress protected to egress 0 (slots)
   * - 1 (reset)
     - 275 to 276
     - 748 to 769
     - 79
   * - 2
     - 274 to 276
     - 677 to 736
     - not run
   * - 4
     - 274 to 275
     - 632 to 648
     - 271
   * - 8
     - 274 to 275
     - 624 to 645
     - not run
   * - 15
     - 274 to 275
     - 624 to 645
     - 975
   * - 15, admission at the first cell
     - 246 to 247
     - 599 to 624
     - not run

From IN_WEIGHT 8 on no allowance runs out in this traffic, and the table
count at the cap then holds 72 percent of the waiting picks (IN_WEIGHT 15,
seed 1). Each egress takes at most two units per table, and at 80 percent
load the cells and replicas fill 60 percent of them, so the 99.9th
percentile stays near 600 cycles even when the allowance never holds a
protected VOQ back. A larger allowance also lengthens the waits at a hot
egress roughly in proportion (the last column, ``-case all``, seed 1), so the
reset IN_WEIGHT is kept.

4.7 Second trial of a protected-class rule
------------------------------------------

The rule of 4.4 was run again in the probe with the fixes of design review
R1-1 to R1-3, R1-5, R1-6 and R1-10, on a copy of the reference model that
is not part of this release. Class 0 is charged to the shared allowance and
may overdraw it to minus PROT_FLOOR only while classes 1 to 3 of the same
ingress and egress have no demand, and a reload adds the weight allowance,
capped at it. A protected packet holds the class 0 VOQ pointer of its
ingress until its last cell is granted and is charged once in the class
round robin, and the hold gives way while its VOQ lacks credit or allowance
or is a candidate whose table count is at the cap. Classes 1 to 3 leave the
last unit of a two-plane table to class 0 in the first PROT_RESERVERS
reservers, at most N/2, unless the class 0 VOQ of their own ingress for that
egress is a candidate. The class pointer follows the reading stated with the
reference model, and a hold written by a grant in the cycle of a flush
restore is kept. The probe has no flush, so that last rule is not exercised.

The candidates are compared in the following table (``make sched-probe
PROBE_ARGS="-span 400000 -seed S ..."`` on that copy, 16 ports, seeds 1 to
3). Unless stated, PROT_FLOOR is 24, PROT_RESERVERS 8, TAU 2 and D 3, and a
packet is admitted at its first cell (``-admit-first``).

.. list-table::
   :header-rows: 1

   * - Candidate
     - Median (cycles)
     - 99.9th percentile (cycles)
   * - Shipped rule, admission at the last beat
     - 275 to 276
     - 748 to 769
   * - Shipped rule
     - 247 to 248
     - 703 to 726
   * - Rule of 4.4 without the fixes, admission at the last beat
     - 266 to 267
     - 522 to 543
   * - Rule of 4.4 without the fixes
     - 238 to 240
     - 484 to 512
   * - R1-1 fix alone
     - 239 to 241
     - 660 to 698
   * - R1-2 fix, R1-3 fix or both, without the R1-1 fix
     - 236 to 240
     - 472 to 516
   * - Trial, admission at the last beat
     - 265 to 266
     - 692 to 718
   * - Trial, reset values
     - 237 to 238
     - 636 to 659
   * - PROT_FLOOR 0, 8, 48 or 96
     - 237 to 241
     - 636 to 717
   * - PROT_RESERVERS 0, 2 or 6
     - 238 to 242
     - 618 to 654
   * - PROT_RESERVERS 4
     - 239 to 241
     - 603 to 652
   * - PROT_RESERVERS 12, above the limit
     - 236 to 237
     - 787 to 803
   * - TAU 4, 6, 8, 10, 12 or 14
     - 236 to 243
     - 630 to 732
   * - PROT_RESERVERS 4, TAU 4, 6, 8 or 10
     - 239 to 242
     - 608 to 685
   * - PROT_RESERVERS 0 or 4, D 2
     - 234 to 237
     - 616 to 641
   * - PROT_RESERVERS 4, D 2 and a 10-cycle egress pipeline
     - 227 to 229
     - 606 to 636

The R1-1 fix costs 150 to 180 cycles at the 99.9th percentile, while the
R1-2 and R1-3 fixes cost nothing measurable. A PROT_FLOOR above 24 changes
nothing in this traffic, and one below it lengthens the tail.
PROT_RESERVERS, TAU and D move the tail by less than the spread between
seeds, except PROT_RESERVERS 12. The steps of the best candidate,
PROT_RESERVERS 4 with the other reset values, are given in the following
table (seed 1).

.. list-table::
   :header-rows: 1

   * - Step
     - Median (cycles)
     - 99.9th percentile (cycles)
     - Mean of slowest 0.1 percent (cycles)
   * - First beat to admission
     - 4
     - 4
     - 4.0
   * - Admission to original grant
     - 15
     - 356
     - 279.9
   * - Grant to first send
     - 70
     - 125
     - 75.6
   * - First send to first arrival
     - 40
     - 160
     - 56.6
   * - Arrival to release
     - 10
     - 10
     - 10.0
   * - Release to last cell released
     - 45
     - 360
     - 248.7
   * - Last cell released to first beat out
     - 42
     - 96
     - 53.9
   * - Total
     - 241
     - 645
     - 728.7

No candidate reaches the target. The best gives 603 to 652 cycles at the
99.9th percentile against 320, a miss of 283 to 332 cycles in the probe,
and the switch is expected to read higher (4.5). At 80 percent uniform load
classes 1 to 3 of the same ingress and egress mostly have demand, so the
R1-1 fix leaves class 0 little overdraw. Of the waiting picks of first cells
held over 150 cycles, 53 percent found the allowance at zero with classes 1
to 3 in demand or at the floor, and 30 percent found the hold on another
egress. Even without the fixes the rule misses the target by 164 to 192
cycles, so no variant of this rule reaches it in the probe.

The review's failing cases were run through the trial (``-case debt``,
``-case precedence`` and ``-case hold``, 200,000 cycles, seeds 1 to 3).
The debt case has 8 ports, and ingress 1 sends classes 0 and 1 to egress 2
in packets of 80 and 20 percent while ingress 0 sends class 1 there, each at
line rate. In the precedence case the odd ingresses send one-cell protected
packets to egress 5 at 25 percent load each, and ingress 1 also sends
512-byte class 1 packets there. In the hold case ingress 0 sends protected
packets to egresses 1 and 2 at 40 percent, and every other ingress sends
protected packets to egress 1 at 30 percent. The worst waits, the largest
over the three seeds, are given in the following table. PROT_RESERVERS 4
gives waits within 8 slots of those of the reset values.

.. list-table::
   :header-rows: 1

   * - Case
     - VOQ (ingress, egress, class)
     - Rule of 4.4 without the fixes (slots)
     - Trial, reset values (slots)
     - Shipped rule (slots)
   * - Debt
     - 0, 2, 1
     - 4
     - 4
     - 27
   * - Debt
     - 1, 2, 0
     - 6
     - 9
     - 11
   * - Debt
     - 1, 2, 1
     - no grant in 36,000 slots
     - 109
     - 23
   * - Precedence
     - Odd ingresses 3 to 15, 5, 0
     - 8
     - 28
     - 31
   * - Precedence
     - 1, 5, 0
     - 8
     - 64
     - 46
   * - Precedence
     - 1, 5, 1
     - no grant in 36,000 slots
     - 120
     - 88
   * - Hold
     - 0, 2, 0 (idle egress)
     - 179
     - 9
     - 7
   * - Hold
     - 0, 1, 0
     - 95
     - 96
     - 88
   * - Hold
     - Ingresses 1 to 15, 1, 0
     - 96
     - 104
     - 103

The probe reproduces the three faults on the rule without the fixes, and
with the fixes every VOQ with demand is granted throughout. The waits are
bounded, but in the debt case class 1 of ingress 1 receives 3.6 percent of
egress 2, against 19.8 percent with the shipped rule, because a protected
packet is charged once in the class round robin for its eight cells.

4.8 Protected grants at a hot egress
------------------------------------

The grant wait that the shipped rule gives at one egress was measured with
``make sched-probe PROBE_ARGS="-case all -planes P -span 200000 -seed S"``
and ``-case parity`` (TAU 2). In the first case every ingress sends only
class 0 to egress 0 at 1/N of line rate. In the second the odd ingresses
send only class 0 there, at 12.5 percent each with 16 ports and 25 percent
with 8 ports (``-hot-load 0.25``), while ingress 2 sends class 1 there at 70
percent. Together they offer at least the full egress, above the protected
capacity of one cell per slot. The worst waits over seeds 1 to 3 are given
in the following table, with the 16-port runs at line rate per sender
(``-hot-load 1``) included.

.. list-table::
   :header-rows: 1

   * - Case
     - Ports
     - Planes
     - Worst wait of each ingress, class 0 (slots)
     - Worst wait of ingress 2, class 1 (slots)
     - Share of egress 0 per sender
   * - Every ingress
     - 16
     - 2
     - 71 to 87
     - none sent
     - 0.0622 to 0.0627
   * - Every ingress
     - 16
     - 1
     - 72 to 88
     - none sent
     - 0.0622 to 0.0627
   * - Odd ingresses and ingress 2
     - 16
     - 2
     - 40 to 48
     - 78 to 97
     - 0.107 to 0.108 for class 0, 0.134 to 0.145 for ingress 2
   * - Odd ingresses and ingress 2
     - 16
     - 1
     - 16 to 31
     - 57 to 63
     - 0.1111
   * - Every ingress
     - 8
     - 2
     - 35 to 39
     - none sent
     - 0.125
   * - Every ingress
     - 8
     - 1
     - 36
     - none sent
     - 0.125
   * - Odd ingresses and ingress 2
     - 8
     - 2
     - 10 to 32
     - 27 to 35
     - 0.200
   * - Odd ingresses and ingress 2
     - 8
     - 1
     - 12 to 16
     - 29
     - 0.200

Every sender is granted throughout on either plane count. These are the
largest waits seen in these runs, not a proved bound.

5 Sharing of a congested egress
===============================

The shares of a congested egress follow IN_WEIGHT only while every sending
ingress keeps a complete packet of each class queued at that egress, because
the class and ingress DRR of ``atq_egs`` can give a weight only to a queue
that holds a packet. Every sender to such an egress is short of credit most
of the time, so the class of its next packet there is decided by the first
pick that lands on the egress once the in-progress lock is free. Before the
turn class of the Interface Specification (6.2), that pick followed the
ingress class WRR, which grants the class of highest weight most often.

A probe of the top-level testbench (``+share_probe``) counts, for egress 0
and the four senders of ``share_weights``, the grants per class and the
cycles in which an egress class queue of each sender holds no packet. Its
results on the 8-port build (seed 1, 28,800-cycle window) are given in the
following table for the weight-1 and weight-4 ingresses.

.. list-table::
   :header-rows: 1

   * - Rule
     - Grants of classes 1, 2, 3 (weight 1, weight 4)
     - Class 2 queue empty (weight 1, weight 4)
     - Shares (weight 1, weight 4)
   * - Class WRR alone
     - 320, 328, 312 and 1,075, 704, 867
     - 71 and 55 percent of cycles
     - 0.1322 and 0.3678
   * - With the turn class
     - 248, 245, 241 and 960, 960, 960
     - 0 and 5 percent of cycles
     - 0.1000 and 0.4000

With the turn class, new packets to one egress rotate over the classes that
hold cells, so each sender offers the egress the class mix that its class
DRR serves, and ``share_weights`` gives every share equal to its weight to
four decimal places on the 8-port build. The lock itself is kept, because a packet in
progress per class would let partial packets hold up to 3(M - 1) credits,
more than the OTHER quota.
