Interface specification
=======================

unalaska-tm is an egress traffic manager for one Ethernet port. Packets arrive
on an AXI4-Stream slave, are admitted into a shared buffer of 2,048 cells of
128 bytes against per-class pools, wait in one of 64 queues, and leave on an
AXI4-Stream master in the order chosen by a two-level scheduler. Each queue
belongs to one of eight classes through a run-time map. Software sets every
pool, threshold, weight and rate through APB4 registers.

This document is the reference for everything seen at the ports and the
registers. The testbench's reference model is written from it, and where the
RTL and this text disagree, this text decides which is fixed.

Sizes
-----

All widths follow from three sizes. The formal size is built from the same RTL
with the macro ``UTM_SMALL`` defined, and the layout size, which is placed and
routed, with ``UTM_LAYOUT``.

==========================  ==========  ===========  ===========
Parameter                   Full size   Formal size  Layout size
==========================  ==========  ===========  ===========
Cells (``NumCells``)        2,048       16           128
Queues (``NumQueues``)      64          4            16
Classes (``NumClasses``)    8           2            8
Longest packet (bytes)      9,216       512          2,048
Shortest packet (bytes)     64          64           64
==========================  ==========  ===========  ===========

A cell holds 128 bytes, which are eight beats of 16 bytes. A packet of ``L``
bytes occupies ``cells(L) = (L + 127) >> 7`` cells and ``beats(L) = (L + 15) >> 4``
beats. Cell counts and thresholds are 12-bit values at full size.

Ports
-----

==================  ====  =====  ===============================================
Port                Dir   Width  Meaning
==================  ====  =====  ===============================================
clk                 in    1      The only clock, about 450 MHz
rst_n               in    1      Synchronous reset, active low
s_axis_tvalid       in    1      Ingress beat valid
s_axis_tready       out   1      Ingress beat accepted when both are high
s_axis_tdata        in    128    Ingress data, byte 0 in bits 7:0
s_axis_tkeep        in    16     Ingress byte enables, checked on the last beat
s_axis_tlast        in    1      Last beat of a packet
s_axis_tuser        in    23     Queue, class and declared length, first beat
m_axis_tvalid       out   1      Egress beat valid
m_axis_tready       in    1      Egress beat accepted when both are high
m_axis_tdata        out   128    Egress data
m_axis_tkeep        out   16     Egress byte enables
m_axis_tlast        out   1      Last beat of a packet
m_axis_tuser        out   9      Queue and class of the packet
pause_tx            out   8      XOFF per class, to the sources
pause_rx            in    8      Pause per class from the link partner
psel                in    1      APB4 select
penable             in    1      APB4 enable
pwrite              in    1      APB4 write
paddr               in    12     APB4 byte address
pwdata              in    32     APB4 write data
pstrb               in    4      APB4 write byte strobes
pprot               in    3      APB4 protection, ignored
prdata              out   32     APB4 read data
pready              out   1      APB4 ready
pslverr             out   1      APB4 error
irq                 out   1      OR of the enabled sticky error bits
==================  ====  =====  ===============================================

.. table:: TUSER fields

   ============  ========  ==============  =============================================
   Signal        Bits      Field           Meaning
   ============  ========  ==============  =============================================
   s_axis_tuser  5:0       queue           Destination queue
   s_axis_tuser  8:6       class           Class the source believes the queue has
   s_axis_tuser  22:9      length          Declared packet length in bytes
   m_axis_tuser  5:0       queue           Queue the packet left from
   m_axis_tuser  8:6       class           Class the packet was charged to
   ============  ========  ==============  =============================================

At the formal size only the low bits of the queue and class fields are used.
The rest are ignored on ``s_axis_tuser`` and zero on ``m_axis_tuser``. Unused
pause bits are zero on ``pause_tx`` and ignored on ``pause_rx``.

Clock and reset
---------------

The block has one clock domain, and ``rst_n`` resets all of it, so there is no
partial reset. In every cycle in which ``rst_n`` is low, ``s_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``pslverr`` are low, so no port accepts or
offers a transfer, not even in the first cycle of a reset. ``pause_tx`` and
``irq`` are registered and are low from the cycle after the first clock edge
with ``rst_n`` low. One clock edge with ``rst_n`` low is enough to clear every
queue, counter, register and pending operation and to return every register
field to the reset value in the register table.
Packets in the buffer are lost without being counted. A packet that was
partly received when reset was asserted is forgotten, and the source must
start its next packet with a first beat.

The block is ready in the first cycle after ``rst_n`` rises. In that cycle
``s_axis_tready`` may be high and an APB access may start. ``pause_rx`` is
sampled from that cycle on.

Port delays
-----------

The layout is timed at a period of 2,222 ps with the following delays outside
the block.

.. table:: Port delays

   ============================  ==========================  ===============
   Ports                         Delay outside the block     Minimum delay
   ============================  ==========================  ===============
   Inputs but clk, ideal driver  444 ps (20% of the period)  111 ps (5%)
   Outputs, no load              444 ps                      111 ps
   ============================  ==========================  ===============

``rst_n`` reaches ``s_axis_tready``, ``m_axis_tvalid`` and ``pready`` (and
through it ``pslverr``) through logic in the cycle it falls, so it needs the
same input budget as data.

Ingress
-------

A beat is accepted in a cycle in which ``s_axis_tvalid`` and ``s_axis_tready``
are both high. The first beat after reset, and the first beat after each beat
with ``s_axis_tlast`` high, starts a packet, and its TUSER is sampled. TUSER on
other beats is ignored. ``s_axis_tready`` can be low in any cycle (while the
beat FIFO of 16 beats is full or a link waits), and the source must hold the
beat until it is accepted. TDATA carries bytes in ascending order from bit 0.

A packet of declared length ``L`` must carry exactly ``beats(L)`` beats, the last
with TLAST, and the TKEEP of its last beat must have the low ``L mod 16`` bits
set (all 16 when ``L`` is a multiple of 16) and the rest clear. TKEEP of the
other beats is ignored, and all 16 bytes are stored.

Each packet then goes through admission, described below, in the order the
packets arrived. The outcome is one of the following.

.. table:: Outcome of one ingress packet

   =================================================  ================================================
   Case                                               Outcome
   =================================================  ================================================
   Declared length under 64 or over the longest       Dropped before admission. Counted as a drop of
   packet                                             its queue and a length error. Beats swallowed.
   Refused by admission                               Counted as a drop of its queue. Beats swallowed.
   Admitted, beats as declared                        Written to the buffer and linked to its queue.
                                                      Counted as an enqueue.
   Admitted, TLAST before beat ``beats(L)``, or       Discarded. Cells already written return to the
   missing on beat ``beats(L)``, or a wrong last-     free list and the charge returns to the class.
   beat TKEEP                                         Counted as a drop and a length error.
   =================================================  ================================================

Beats past the declared length are never written. A packet missing its TLAST
is swallowed up to and including the next beat with TLAST, and the beat after
that starts a new packet.

The class of an admitted packet is the class that the active map gives its
queue, never the TUSER class. When the two differ the packet is handled under
the mapped class and the class-mismatch counter counts one. Every packet that
reaches admission is compared, whether it is admitted or refused, and a packet
dropped for its declared length never reaches admission. A packet refused by
admission is swallowed without any length check, so it never counts as a
length error.

Egress
------

A beat leaves in a cycle in which ``m_axis_tvalid`` and ``m_axis_tready`` are both
high. Once ``m_axis_tvalid`` is high it stays high, with the same beat, until that
beat is accepted. Once the first beat of a packet is presented, ``m_axis_tvalid``
is high in every cycle until the beat with ``m_axis_tlast`` is accepted, whatever
``m_axis_tready`` does, so the MAC never sees a gap inside a packet. Between
packets ``m_axis_tvalid`` may be low for any number of cycles.

A packet leaves with the bytes, the length and the queue it arrived with.
TKEEP is all ones on every beat but the last, whose TKEEP follows the length as
at the ingress. Bytes with TKEEP low carry undefined values. ``m_axis_tuser``
holds the packet's queue and the class it was charged to, which is the class
its queue had when the packet left the queue.

Packets of one queue leave in the order they were linked. No packet leaves
twice, and no admitted packet is lost unless it is evicted by pushout.

Pause
-----

``pause_tx[k]`` is the XOFF state of class ``k`` and is driven only for lossless
classes. It is raised in the cycle after the occupancy of the class reaches or
passes its XOFF threshold, and lowered in the cycle after the occupancy falls to
its XON threshold or below. While the occupancy stays between the two, the bit
keeps its state. For a class that is not lossless the bit is low. When XON is
not below XOFF, raising wins. The bit follows the thresholds in use, so a
COMMIT that moves XOFF or XON past an unchanged occupancy changes it in the
cycle after the new values are applied.

``pause_rx[k]`` high masks class ``k`` out of new scheduling decisions. A packet
that was already chosen leaves in full. The input is sampled every cycle and
needs no minimum pulse width.

Classes and pools
-----------------

Each class has mode bits and pool settings from the registers. A strict class
is served ahead of every other class. A lossless class takes cells from its
reserve and headroom, drives its pause bit, and is never a victim of pushout.
A pushout class may evict packets of strictly lower classes that are not
lossless. Priority is the class number, so class 0 is the lowest. The reset
values give the port profile of the product: class 7 audio (strict, lossless),
class 6 network control (strict), class 5 video (pushout), classes 4 to 0 data.

For each class ``k`` the block keeps the occupancy ``O_k``, the cells charged to
the class and not yet returned, and the in-flight cells ``I_k``, the cells of
packets charged to ``k`` that are in no queue (being written, or being read). So,
at every cycle,

``O_k = (cells of the packets linked in queues mapped to k) + I_k``.

The total occupancy is ``T = sum of O_k``. The shared free space is the signed
value

``F = NumCells - sum over lossless k of max(O_k, R_k + H_k) - sum over other k of max(O_k, R_k)``

where ``R_k`` is the reserve and ``H_k`` the headroom. ``F`` is negative when
software raises a reserve over cells already in use, and it is not clamped in
any test below except the dynamic threshold.

The room left beside the lossless pools is

``G = NumCells - sum over lossless k of max(O_k, R_k + H_k) - sum over other k of O_k``,

which is never below ``F``. Admission and the COMMIT check of Configuration
keep ``G`` at zero or more, so every lossless class can always take its whole
``R + H``.

Admission
---------

An arrival of class ``c`` (the mapped class) and ``n = cells(L)`` cells takes
``r = min(n, max(0, R_c - O_c))`` cells from its reserve and ``s = n - r`` from
the shared space. The decision follows the class mode.

.. table:: Admission decision

   ==============  =========================================================  ==============================
   Mode            Admitted when                                              Otherwise
   ==============  =========================================================  ==============================
   lossless        ``O_c + n <= R_c + H_c``                                    Drop, sticky lossless-drop
   pushout         ``s <= F``                                                 Pushout when ``s <= F + E(c)``,
                                                                              otherwise drop with no eviction
   other (lossy)   ``s = 0`` and ``n <= G``, or ``s <= F`` and                Drop
                   ``O_c + n - R_c <= A_c``
   ==============  =========================================================  ==============================

Lossless has priority over pushout when both mode bits are set. ``G`` is read
when ``F`` is, and a pushout arrival never compares it. Every admission also
requires ``T + n <= NumCells``, and an arrival that fails it is dropped. This
backstop never fails for a lossless arrival within ``R + H``, because ``G`` is
zero or more, so every drop of a lossless arrival is a drop over ``R + H`` and
sets ERROR.LOSSLESS_DROP.

A lossy arrival inside its reserve (``s = 0``) is dropped while ``n > G``, and
counted as a drop with no error bit. This happens only while ``F < 0``, as
after a COMMIT that raised a reserve over cells that other classes hold, and
lasts until those cells drain.

The dynamic threshold ``A_c`` is ``alpha_c x max(F, 0)`` with ``alpha_c = 2^(a - 6)``
for the 4-bit register code ``a`` from 0 to 9 (1/64 to 8). Codes above 9 act as
9. The product is formed by shifting, so for ``a < 6`` it is
``max(F, 0) >> (6 - a)``, rounded down.

The evictable space for an arrival of class ``c`` is

``E(c) = sum over classes k < c that are not lossless of max(0, O_k - R_k) - max(0, I_k - R_k)``,

which is the shared space that evicting every linked packet of those classes
would return. An admitted packet is charged at once: ``O_c`` and ``I_c`` rise by
``n``. When its link completes, ``I_c`` falls by ``n``.

Example: class 0 (lossy, ``R = 32``, alpha code 6) holds 100 cells, all linked,
and ``F = 40``. A 9,216-byte arrival (72 cells) for class 0 has ``r = 0`` and
``s = 72 > F``, so it is dropped. A 1,500-byte arrival (12 cells) has
``s = 12 <= 40`` and ``100 + 12 - 32 = 80 > A = 40``, so it is dropped too.

Pushout
-------

A pushout run starts when a pushout-class arrival needs more than ``F``. It
evicts victims one at a time until ``s <= F``, then the arrival is admitted. Each
victim is chosen as follows:

1. the lowest class ``k < c`` that is not lossless and whose term of ``E(c)`` is
   positive;
2. within class ``k``, the next non-empty queue mapped to ``k`` in round-robin order,
   starting after the queue of the last victim taken from class ``k`` (queue 0
   first after reset);
3. the tail packet of that queue, the one linked last.

The victim's cells return to the free list and ``O_k`` falls by its cells, which
raises ``F`` by ``min(cells, max(0, O_k - R_k))``. The victim is counted as a
pushout of its queue. Every victim returns at least one cell of shared space,
so a run always ends with the arrival fitting. A run evicts nothing when the
arrival cannot fit, and it never evicts the packet being written or a packet
being read, because neither is in a queue.

Three rules keep ``F`` and ``E`` defined while a run is under way.

* Links into queues of classes below ``c`` that are not lossless wait until the
  run ends, so no tail moves under the run. The wait starts when admission
  takes the request of a pushout-class arrival, the cycle before the decision,
  and ends with the decision when no run is needed.
* Releases and discards during a run return their cells to the free list at
  once, but their credits to ``O_k`` and ``I_k`` are applied in the cycle the run
  ends, before the next admission decision.
* From the cycle in which the decision samples ``E(c)`` until the run ends, a pop
  of a queue of a class below ``c`` is accepted only when its head packet's cells
  fit in the slack, which starts at ``F + E(c) - s`` and falls by the cells of
  every such pop accepted. Between taking the request and the decision the
  slack is zero. A pop that does not fit is
  refused and the scheduler decides again. Pops accepted in the cycles just
  before the decision are taken out of ``E(c)`` before it is compared.

A run is fast enough for a storm of 64-byte video arrivals. When admission
takes a request in cycle ``A``, it decides in ``A+1``, and a run that needs one
victim answers in ``A+3``. The next request can then be taken in ``A+4``, so a
64-byte arrival that evicts one 64-byte packet is taken every four cycles,
within the four cycles of its own beats. Each further victim adds at most two
cycles, unless a pop takes the chosen packet first. To reach this, pushout may
start to unlink its candidate in the decision cycle, before the decision is
known. That unlink takes effect only if the run is needed, and otherwise it
has no effect at the ports or on any counter.

Scheduling
----------

Dequeue asks for the next packet whenever the beats of the packets already
chosen that have not left at the egress are no more than ``LOOKAHEAD`` (a port
register) and every chosen packet but the last has released its cells. The
scheduler then chooses among the eligible classes and issues a pop. A class is
eligible when one of its queues holds a packet, its ``pause_rx`` bit is low,
its own shaper allows it, and the port shaper allows it.

1. Strict classes come first, the highest class number first.
2. Otherwise the classes that are not strict share by deficit weighted round
   robin with the per-class quantum.
3. Within the chosen class, its non-empty queues share by deficit round robin
   with the per-queue quantum.

Both levels use the same rule. Each member (a class, or a queue within its
class) has a signed deficit. A member whose deficit is positive may send, and
the chosen packet's length in bytes is subtracted from it afterwards, so a
deficit may go negative. Members are visited in round-robin order starting at
the member served last, which keeps the turn while its deficit stays positive.
So once credit has made its deficit positive again, the member served last may
be chosen again. After reset both levels start at member 0 (class 0, and the
lowest-numbered queue of each class), as pushout does.

When no eligible member has a positive deficit, every eligible member gains one
quantum per cycle until one of them does. This background credit runs in every
cycle in which its condition holds, whether or not dequeue is asking. Classes
are credited only while they are eligible. The queues of a class are credited
while they hold a packet, also while ``pause_rx`` or a shaper holds the class.
Deficits are kept across idle periods and configuration changes, and a refused
pop leaves them as they were. A queue whose pop is refused takes no part in the
decisions until a pop is accepted, or until no class is eligible without the
refused queues. It is neither picked nor credited meanwhile, and its class
counts as backlogged only through its other non-empty queues that were not
refused. Over many packets each backlogged member's share of bytes is within
one longest packet plus one quantum of its quantum's share, as long as no pop
of it is refused. Each refused pop can move up to one round of the other
members' quanta away from it.

A shaper is a token bucket of bytes with 16 fractional bits. Each cycle it
gains its rate and is capped at its burst. When a packet is chosen the class
bucket and the port bucket both lose the packet's length plus ``OVERHEAD`` bytes.
A class shaper allows its class while its bucket is zero or more. The port
shaper allows a class that is not strict while its bucket is zero or more, and a
strict class while its bucket is zero or more, or ``-OVERHEAD`` or more if the
class has its ``PORT_EARLY`` bit set. A shaper that is disabled allows every
class and holds its bucket at its burst.

Example: 10 Gb/s at 450 MHz is 2.778 bytes per cycle, a rate of 182,044. The
port rate is 100 Mb/s for 1,820.

Audio latency follows from these rules. After the decision of a packet of
length ``L`` not in an early class, the port bucket is at most ``B - L - OVERHEAD``
for a burst ``B``, so an early class is allowed again within ``L - B`` byte times,
before that packet has left. With a port burst of zero an audio packet that
reaches an empty audio queue leaves within the serialization of one longest
packet at the port rate plus 100 cycles. The latency runs from the cycle its
last beat is accepted at the ingress to the cycle its first beat is presented
at the egress.

Timing at the ports
-------------------

The reference model needs the following relations. Where none is given, the
cycle is free within the stated window.

.. table:: Timing relations

   ===================================================  =======================================================
   Event                                                When
   ===================================================  =======================================================
   Admission decisions                                  In arrival order. A decision sees every earlier
                                                        arrival's charge and every earlier run's victims.
   Link of an admitted packet                           Some cycle after its last beat is accepted. When no
                                                        pushout run is under way from its first beat to its
                                                        link and the egress idles (no pop asked for or under
                                                        way, as while every backlogged class is paused), it is
                                                        in the queue no later than ``24 + 5 e`` cycles after
                                                        that beat. Here ``e`` counts the packets among the 16
                                                        that reached admission just before it that carried
                                                        fewer than four beats or were discarded for a length
                                                        error. When its decision waits for a COMMIT, the limit
                                                        under the same conditions is ``NumQueues + 20 + 5 e``
                                                        cycles (84 at full size with ``e = 0``), and each
                                                        further COMMIT that holds the decision adds
                                                        ``NumQueues + 11``.
   Release of a packet that left                        Its cells return no earlier than the cycle after it
                                                        is chosen, nor earlier than 2 cycles after the
                                                        acceptance of the beat that left 8 beats before its
                                                        last beat, and no later than 2 cycles after its last
                                                        beat is accepted at the egress. The 8 beats are
                                                        counted across packets, since the last reset. Its
                                                        credit reaches ``O_k`` and ``I_k`` one cycle after the
                                                        cells return, or when a run ends (see Pushout). A
                                                        packet is chosen no earlier than the cycle in which
                                                        the unsent beats of the packets before it fall to
                                                        ``LOOKAHEAD``.
   Scheduling decision                                  Within 8 cycles of the request, plus 5 cycles for every
                                                        refused pop, one cycle for every credit cycle (see
                                                        below), and one cycle for every cycle of a COMMIT's
                                                        egress apply (the apply and a hold of three cycles) or
                                                        of the map walk's pop wait (see Configuration) from the
                                                        request to the decision. A cycle of two of these kinds
                                                        adds one cycle, and cycles in which no class is
                                                        eligible are not counted. The request is the first
                                                        cycle in which dequeue asks for a packet (see
                                                        Scheduling) and a class is eligible. The first beat is
                                                        presented within 8 more cycles, counted from the
                                                        decision or from the acceptance of the last beat of the
                                                        packet before, whichever is later.
   Discard credit                                       Applied before the next admission decision.
   Pushout run                                          Answered in ``A+3`` for a request taken in ``A`` that
                                                        needs one victim. Each further victim adds at most
                                                        2 cycles unless a pop takes the chosen packet first.
   Request after an answer                              May be taken in the cycle after the answer.
   XOFF and XON                                         One cycle after the occupancy change.
   ===================================================  =======================================================

A packet that reaches admission with fewer than four beats (an early TLAST)
holds admission for three cycles, or five when it is discarded and its credit
is applied, while it takes as little as one beat at the ingress. A train of
such packets therefore builds a queue of requests, which the beat FIFO limits
to 16 packets, and ``e`` in the Link row counts each of them at five cycles.
For example, a 64-byte packet behind 15 one-beat packets that are admitted and
discarded links within ``24 + 75 = 99`` cycles of its last beat. A 64-byte
packet with a wrong last-beat TKEEP counts too, because its four beats do not
cover its five cycles.

Dequeue reads a packet at most 8 beats ahead of the port (the output FIFO and
the reads in flight through the data buffer), and it releases the packet in
the cycle after its last read at the earliest. This gives the lower edge of
the Release row. For example, a 9,216-byte packet leaves in 576 beats, so its
cells return between 2 cycles after beat 568 is accepted and 2 cycles after
beat 576, a window of about 46 cycles at 10 Gb/s. A one-beat packet right
behind it returns its cell no earlier than 2 cycles after beat 569 of the long
packet is accepted. A stalled egress (TREADY low) holds the reads back with
the beats, so the window keeps its 8 beats whatever TREADY does.

A credit cycle of the Scheduling row is a cycle in which the decision waits
for background credit (see Scheduling). That is a cycle in which no strict
class is eligible and the eligible classes are credited because none of them
has a positive deficit, or in which the queues of the class that would be
chosen (the highest eligible strict class, else the first class in round-robin
order with a positive deficit) are credited because none of its non-empty
queues has a positive deficit. Both levels gain one quantum per cycle and are
credited in the same cycles, so a cycle in which both are credited counts
once. A member left at a deficit ``D`` of zero or less turns positive after
``floor(-D / Q) + 1`` credits of its quantum ``Q``, and because a debit leaves
a deficit above ``-L``, this is at most ``ceil(L / Q)``. While the eligible
classes and the chosen class stay the same, the credit cycles are therefore
the larger of the two levels' counts, not their sum. A refused pop can start
credit anew among the members it leaves, and those cycles count too.

For example, class 1 has a quantum of 64 bytes and its one queue a quantum of
2,048 bytes, and both deficits are at their quanta when a 9,216-byte packet of
that queue is chosen. The class is left at -9,152 and the queue at -7,168. If
class 1 is then the only eligible class when dequeue asks again, the class
needs 144 credits and its queue 4, which run in the same cycles. The decision
comes within 8 + 144 = 152 cycles of the request, and the first beat within
160. Credit given before the request, for example while the long packet was
leaving and no other class had a positive deficit, shortens this.

Requests that meet
------------------

.. table:: Outcome of requests that meet on one resource

   ===========================================  ===============================================================
   Requests                                     Outcome
   ===========================================  ===============================================================
   Pop and eviction of the same packet           The one executed first takes it and the other is refused. The
                                                 packet either leaves or is counted as a pushout, never both.
                                                 Which one wins is free.
   Pop and a run that evicts from its queue      The pop is executed between two of the run's victims and
                                                 waits at most three cycles for them. It takes the head packet
                                                 unless the row above or the pop slack (see Pushout) refuses it.
   Link and pop on one queue                     Executed one after the other. A pop after the link sees the
                                                 new packet. The order is free.
   Link into a victim class and a run            The link waits until the run ends.
   Release and admission                         The credit is seen by a decision whose request is taken at
                                                 least 2 cycles after the release, except during a run (see
                                                 Pushout). The order is otherwise free.
   Pop and the map walk on one queue             The pop waits while the walk reads that queue or the queue
                                                 before it, and is then accepted. The packet leaves charged
                                                 to the class its queue had when the pop was accepted.
   Link or eviction and the map walk             They cannot meet. The walk starts only when no admitted
                                                 packet is still being written or waits to link and no
                                                 decision or run is open, and no request is taken until it
                                                 ends.
   COMMIT and traffic                            Checked and applied at the boundaries in Configuration, so
                                                 the cells in use at the admission boundary decide whether
                                                 admission refuses it. No packet is charged to one class and
                                                 credited to another.
   Counter or occupancy change and a read of     A read includes every change of the cycles before its access
   that register                                 phase and none of the cycles after the one with PREADY high. A
                                                 change in a cycle of the access phase may or may not be included.
                                                 The events that change each register are listed under
                                                 Registers.
   New error and a clear of its bit              The bit stays set.
   Occupancy change and HWM_CLEAR                The mark takes the occupancy after the change.
   ===========================================  ===============================================================

Configuration
-------------

Software writes the shadow copy of every configuration field and then writes
COMMIT. STATUS.PENDING reads as one until the new values are in use on both
sides or the COMMIT is refused. Fields read back their shadow value. Software
must not write shadow fields while PENDING is set. A pending COMMIT applies
the shadow as it stands in the cycle each side applies it, even values for
which a COMMIT written meanwhile was refused, so the checks below would no
longer hold. A COMMIT while one is pending is merged with it, and a COMMIT
written in the cycle that ends a pending one starts a new one.

A COMMIT is checked twice. When it is written, it is refused if the sum over
classes of ``R_k``, plus ``H_k`` for lossless classes, exceeds ``NumCells``. A
COMMIT that passes is checked again by admission against the cells in use, as
described below. A COMMIT refused by either check sets ERROR.COMMIT_REFUSED,
leaves STATUS.PENDING clear and applies no field on either side.

The ingress fields (the map, the lossless and pushout bits, alpha, reserves,
headrooms, XOFF and XON) are applied at the next admission boundary, when no
decision or run is in progress. Admission then holds new arrivals
(``s_axis_tready`` falls once the beat FIFO fills), waits until no admitted
packet is still being written or waits to link, and then takes two cycles to
check that

``T + sum over classes k lossless in the shadow of max(0, R'_k + H'_k - B_k) <= NumCells``

with the shadow reserves ``R'`` and headrooms ``H'``, the shadow map and the
counters of that cycle. ``B_k`` is ``O_k``, or ``I_k`` for a class from which
the shadow map moves a queue that holds at least one linked cell. If the check
fails, the COMMIT is refused, and admission takes the held arrivals again and
decides the first one with the old values. Otherwise it applies the pool
fields and walks the queues in order, one per cycle. The walk reads a queue in
one cycle and, at the end of the next, moves the cells of the packets linked
in that queue from the old class's occupancy to the new one's and switches the
queue's active class together, so links, pops and the scheduler never see a
class that disagrees with the counters. From the cycle before the walk reads
queue 0 until it has read the last queue, a pop of the queue being read or of
the queue after it waits, at most three cycles in a row. A packet being read
keeps the class it was charged to until it is released. A moved queue keeps
its deficit. The first arrival after the walk is decided with the new values.

The egress fields (class strict, shaped and early bits, quanta, rates, bursts,
port control) wait until admission has checked the COMMIT and walked the map.
Once the walk has ended, they are applied before the next scheduling decision,
at once if none is in progress. STATUS.INGRESS_PENDING is set from the COMMIT
until the walk ends or the check fails, and STATUS.EGRESS_PENDING from the end
of the walk until the egress fields are applied.

During the walk a queue that has moved is scheduled with the old egress fields
of its new class. So a COMMIT that moves queues between classes should leave
the egress fields of those classes alone. Software changes the egress fields
of a class that gains queues in an earlier COMMIT, and those of a class that
loses queues in a later one. For example, to move an audio queue into class 4
and make class 4 strict, software first commits the strict bit and then the
map. In one COMMIT the audio queue would be scheduled as a class that is not
strict for up to about 70 cycles.

The admission check keeps ``G`` at zero or more (see Classes and pools), and
because it counts the cells in use it can refuse a COMMIT whose reserves and
headrooms fit in the buffer. For example, at the full size, while lossy classes
hold 2,047 cells and class 7 is lossless with a reserve of 1, no headroom and
no cells, ``G`` is zero, and a COMMIT that raises that reserve to 7 is refused
until 6 cells have drained. Under a load that keeps refilling the shared space
it is refused again when retried, so software should first lower the pools of
the other classes or wait for the buffer to drain. A class that the map moves a
non-empty queue out of is counted at ``I_k``, and the cells that the map moves
into a lossless class are not counted for it, because they can leave by a pop
before the walk reaches their queue. Such a COMMIT may therefore be refused
although the walk would have fitted.

Registers
---------

Registers are 32 bits wide at word addresses. Every access ends with PREADY
within three cycles of its setup phase. Fields marked reserved read as zero
and ignore writes. PSTRB selects the bytes of a write. PPROT is ignored. An
access to an address not in the table (including any address whose two low
bits are not zero), or a write to a read-only register, ends with PSLVERR and
has no effect. A read of a write-only register returns
zero without error.

.. table:: Global registers

   =======  ===============  ======  ==========================================  ==============
   Address  Name             Access  Fields                                      Reset
   =======  ===============  ======  ==========================================  ==============
   0x000    ID               RO      31:0 identifier                              0x55544D01
   0x004    STATUS           RO      0 PENDING, 1 INGRESS_PENDING,               0
                                     2 EGRESS_PENDING
   0x008    COMMIT           WO      0 write one to commit                        0
   0x00C    ERROR            W1C     0 LOSSLESS_DROP, 1 COMMIT_REFUSED,          0
                                     2 LENGTH_ERROR
   0x010    IRQ_ENABLE       RW      2:0 enables for the ERROR bits              0
   0x014    HWM_CLEAR        WO      0 write one to restart every mark            0
   0x018    PORT_CTRL        RW      0 SHAPED, 15:8 OVERHEAD bytes,              0x0004_1400
                                     20:16 LOOKAHEAD beats
   0x01C    PORT_RATE        RW      20:0 bytes per cycle, 16 fraction bits      0x100000
   0x020    PORT_BURST       RW      19:0 bytes                                  0
   0x024    PAUSE            RO      7:0 pause_tx, 15:8 pause_rx                 0
   0x028    TOTAL_OCCUPANCY  RO      11:0 T, 27:16 high-water mark of T          0
   0x02C    LENGTH_ERRORS    RO      31:0 packets with a length error            0
   0x030    CLASS_MISMATCH   RO      31:0 arrivals whose TUSER class differed    0
   =======  ===============  ======  ==========================================  ==============

IRQ_ENABLE has no shadow copy and takes effect when written.

Each class ``k`` has eight registers at ``0x100 + 0x20 k``.

.. table:: Class registers

   ======  ================  ======  ===================================================
   Offset  Name              Access  Fields
   ======  ================  ======  ===================================================
   0x00    CLASS_MODE        RW      0 STRICT, 1 SHAPED, 2 PORT_EARLY (egress);
                                     4 LOSSLESS, 5 PUSHOUT, 11:8 ALPHA (ingress)
   0x04    CLASS_RESERVE     RW      11:0 reserve ``R`` in cells
   0x08    CLASS_HEADROOM    RW      11:0 headroom ``H`` in cells
   0x0C    CLASS_XOFF        RW      11:0 XOFF threshold, 27:16 XON threshold, in cells
   0x10    CLASS_QUANTUM     RW      15:0 DWRR quantum in bytes
   0x14    CLASS_RATE        RW      20:0 bytes per cycle, 16 fraction bits
   0x18    CLASS_BURST       RW      19:0 bytes
   0x1C    CLASS_OCCUPANCY   RO      11:0 ``O_k``, 27:16 high-water mark of ``O_k``
   ======  ================  ======  ===================================================

.. table:: Class reset values

   =====  ========================  =========  ========  ===============  =======  ======  =====
   Class  Mode                      Alpha      Reserve   Headroom         XOFF     XON     Quantum
   =====  ========================  =========  ========  ===============  =======  ======  =====
   7      strict, lossless, early   6          512       320              512      448     2,048
   6      strict                    6          32        0                0        0       2,048
   5      pushout                   6          32        0                0        0       2,048
   4-0    (lossy)                   6          32        0                0        0       2,048
   =====  ========================  =========  ========  ===============  =======  ======  =====

Every class rate resets to 0x100000 (16 bytes per cycle) and every burst to
16,384 bytes, with the shapers disabled. At the formal size class 1 resets as
audio with a reserve of 4, a headroom of 4, XOFF 4 and XON 3, and class 0 with
a reserve of 1. At the layout size class 7 resets with a reserve of 32, a
headroom of 20, XOFF 32 and XON 28, and every other class with a reserve of 2.

Each queue ``q`` has a configuration register at ``0x200 + 4 q``: bits 2:0 are its
class in the map (ingress side) and bits 31:16 its DRR quantum in bytes (egress
side). At reset queue ``q`` is mapped to class ``q >> 3`` (``q >> 1`` at the formal
and layout sizes) with a quantum of 2,048.

Each queue ``q`` has six counter words at ``0x400 + 0x20 q``.

.. table:: Queue counters

   ======  ==========  ======  =====================================================
   Offset  Name        Access  Meaning
   ======  ==========  ======  =====================================================
   0x00    ENQ_LO      RO      31:0 of the packets linked into the queue
   0x04    ENQ_HI      RO      7:0 latched high bits (see below)
   0x08    DROP_LO     RO      31:0 of the packets dropped or discarded
   0x0C    DROP_HI     RO      7:0 latched high bits
   0x10    PUSH_LO     RO      31:0 of the packets evicted by pushout
   0x14    PUSH_HI     RO      7:0 latched high bits
   ======  ==========  ======  =====================================================

The counters are 40 bits and wrap. A read of any ``_LO`` word returns bits 31:0
and latches bits 39:32 of the same value in one shared holding register, and a
read of any ``_HI`` word returns that register. Software reads ``_LO`` and then
``_HI`` of one counter and gets the counter as it was at the ``_LO`` read. Every
event is counted, also when an enqueue, a drop and a pushout of one queue fall
in the same cycle. LENGTH_ERRORS and CLASS_MISMATCH wrap at 32 bits.

Each counter and occupancy changes in the cycle of the event that the table
below names. Admission, Pushout and the timing relations say when these events
happen.

.. table:: Events behind the counters and occupancies

   ====================  ==========================================================================
   Register              Changes when
   ====================  ==========================================================================
   ENQ                   the packet is linked into its queue
   DROP                  admission refuses the packet, the packet is dropped for its declared
                         length, or the discard of a packet with a length error returns its charge
   PUSH                  the victim is evicted
   ``O_k``               a packet of class ``k`` is charged (at its decision, or when its run
                         ends), a victim of class ``k`` is evicted, the credit of a release or a
                         discard is applied (at the end of a run under way), and the walk moves a
                         queue's cells into or out of class ``k``
   ``T``                 as the sum of every ``O_k``, so a move of the walk leaves it unchanged
   ====================  ==========================================================================

The occupancy fields show ``O_k`` and ``T`` as admission uses them, so a credit
that waits for the end of a run is not yet in them. Both fields of one
occupancy register are read in the same cycle, and the mark is never below the
occupancy beside it. A mark holds the largest value that its occupancy had at
the end of any cycle since reset or the last HWM_CLEAR. HWM_CLEAR sets every
mark to the occupancy of the cycle in which the write takes effect, a cycle of
its access phase. For example, a class that held 300 cells, rose to 340 and fell
to 200 before a read shows 200 with a mark of 340, and after HWM_CLEAR it shows
200 with a mark of 200.

A read of PAUSE returns ``pause_tx`` and ``pause_rx`` as they were in the cycle
before its access phase or in a cycle of the access phase. The ``pause_rx`` bits
of classes that the build lacks read as zero.

Errors
------

.. table:: Error handling

   ====================================================  ====================================================
   Case                                                  Action
   ====================================================  ====================================================
   Declared length under 64 or over the longest packet   Drop before admission, drop and length-error counts,
                                                         ERROR.LENGTH_ERROR
   Wrong TLAST position or last-beat TKEEP               Discard, drop and length-error counts,
                                                         ERROR.LENGTH_ERROR
   TUSER class differs from the active map               Admitted under the mapped class, CLASS_MISMATCH
   Lossless class over ``R + H``, the only drop of a     Drop, drop count, ERROR.LOSSLESS_DROP
   lossless arrival
   No room and nothing evictable, or a lossy arrival     Drop, drop count, nothing evicted
   inside its reserve while ``n > G``
   APB access to an unmapped address, or a write to a    PSLVERR, no effect
   read-only register
   COMMIT whose reserves and headrooms exceed the        Refused when written, ERROR.COMMIT_REFUSED, no
   buffer                                                field applied on either side
   COMMIT whose lossless pools do not fit beside the     Refused at the admission boundary,
   cells in use (Configuration)                          ERROR.COMMIT_REFUSED, no field applied on either
                                                         side, held arrivals taken again
   ====================================================  ====================================================

``irq`` is high while any ERROR bit is set whose IRQ_ENABLE bit is set. Writing
one to an ERROR bit clears it.

Progress bound
--------------

Here a decision is a pop that the queue manager accepts. A refused pop is no
decision, but a wait is counted through it. Take a class ``c`` that stays
backlogged, unpaused and allowed by its own shaper and by the port shaper,
with every quantum at least one byte. The bounds below hold from the first
decision at which every deficit is within its quantum, after the quanta or the
map last changed. Deficits are kept across a COMMIT, so after one lowers a
quantum a deficit can exceed it, and the member then keeps the turn past the
bound.

A strict class ``c`` is chosen at the first decision at which no higher strict
class is eligible, plus one decision for every refused pop of ``c``. A class
``c`` that is not strict is chosen within

``N(c) = (ceil(L / Q_c) + 1) x S(c) + 1``

of the decisions at which no strict class is eligible, plus ``S(c)`` more for
every pop of class ``c`` that is refused in that time. ``L`` is the longest
packet, ``Q`` are the class quanta and ``S(c)`` is the sum of ``ceil(Q_j / 64)``
over the other classes ``j`` that are not strict. The reason is that from then
on a deficit never exceeds its quantum, so between two cycles of background
credit every other member sends at most ``ceil(Q_j / 64)`` packets, and ``c``
is positive after at most ``ceil(L / Q_c)`` such cycles. A refused pop keeps
``c`` out of the decisions until one is made (see Scheduling), and the other
members may be credited once while it is out, which costs ``c`` at most one
more round of theirs. The port is kept busy meanwhile, so a class whose pops
keep being refused, for example one whose head packets fit in no slack of a
long pushout storm, has no bound while the refusals last.

The same bound, with the queue quanta, holds for a non-empty queue ``q`` among
the decisions of its class: ``N(q) = (ceil(L / Q_q) + 1) x S(q) + 1`` plus
``S(q)`` for every refused pop of ``q``, where ``S(q)`` is the sum of
``ceil(Q_j / 64)`` over the other queues ``j`` mapped to its class.

A strict class ``s`` that is shaped with rate ``r_s`` bytes per cycle and burst
``B_s`` is chosen at most ``(B_s + r_s t) / (64 + OVERHEAD) + 1`` times in any
``t`` cycles. So with audio and every other strict class shaped, the decisions
that pass over ``c`` in ``t`` cycles are at most ``N(c)``, with its refusals,
plus that sum over the strict classes.

At the formal size class 0 is the only class that is not strict, so it is
chosen at every decision at which audio is not eligible, and a queue of class
0 is chosen within ``(ceil(512 / Q_q) + 1) x ceil(Q_o / 64) + 1`` decisions of
class 0, plus ``ceil(Q_o / 64)`` for each of its refused pops, where ``Q_q`` is
its own quantum and ``Q_o`` that of the other queue. With both queue quanta at
64 bytes this is 10 decisions and one more for each refusal, and with the reset
quanta of 2,048 bytes it is 65 and 32 more for each refusal.
