Top-level verification
======================

The top-level testbench drives utm_top through its ports only. Bus-functional
models stand for the switch ingress, the MAC with its pause vector and an APB
host. One transaction-level reference model, written from the Interface
specification, decides every admission, eviction, queue order and counter, and
a scoreboard compares what leaves the block and what the registers read with it.
Every test runs on fixed seeds, on the simulator and on Verilator, and ends with
``TEST PASSED`` or ``TEST FAILED``. A cycle watchdog ends a test that hangs.

Testbench
---------

The files sit in ``dv/tb``. ``tb_top`` instantiates the block, the clock and the
reset, and picks the test named by ``+UTM_TEST=name``. It checks that
``s_axis_tready``, ``m_axis_tvalid``, PREADY and PSLVERR are low in every cycle
of a reset, ``pause_tx`` and ``irq`` from its second cycle on, and that every
control output is known outside it. A reset holds ``rst_n`` low for as many
rising edges as the test asks for. A reset of one edge lifts ``rst_n`` at the
falling edge after it, because the checkers' ``disable iff`` reads ``rst_n`` as
it stands after the edge, and a release in the time step of the edge would
have them judge the reset cycle from the state before it.

.. table:: Bus-functional models

   ==============  =============================================================
   Model           Behaviour
   ==============  =============================================================
   Ingress         AXI4-Stream master. TUSER on the first beat and random TUSER
                   and TKEEP where they must be ignored. Random valid gaps, a
                   delay before chosen packets, each kind of length error on
                   request. It can hold the first beat of a packet through reset
                   so that it is taken in the first cycle after.
   XOFF source     Part of the ingress model. It stops starting packets of a
                   class a fixed delay after ``pause_tx`` of that class rises
                   (900 cycles, 2 us at 450 MHz) and resumes the same delay
                   after it falls. Other classes go on.
   MAC             AXI4-Stream slave. It paces TREADY at the port rate through a
                   wire model with a 32-byte buffer and 20 bytes of gap per
                   frame, takes a frame's first beat as soon as the previous
                   frame's data has gone, and adds random TREADY. It checks that
                   a beat is held until accepted and that TVALID never falls
                   inside a packet.
   Pause           Drives ``pause_rx`` to fixed values or random toggles and
                   records both pause vectors for the scheduler checks.
   APB host        Transfers with random idle cycles, a check that PREADY comes
                   within three cycles, and PSLVERR checked on every access.
   ==============  =============================================================

Every packet carries its identity and queue in its first eight bytes, so the
scoreboard names each packet that leaves and then checks all its bytes, its
length, its TKEEP, its queue and class, and its place in its queue.

Reference model
---------------

The model keeps, per class, the occupancy and the in-flight cells, and per
queue the list of admitted packets, exactly as the specification defines them.
Admission is decided in arrival order with the pool rules, the dynamic
threshold and pushout with its victim order. A length error gives back the
charge before the next decision, and a COMMIT moves the cells of remapped
queues at the walk.

The specification fixes some events only within a window. A link comes after
the last beat, a release comes between two cycles after the beat that left
eight beats before the packet's last (counted across packets) and two cycles
after the last beat, and a decision starts after the first beat, before the
17th later beat. Until that earlier beat is accepted, the release lies past
every decision the model can take, so its window opens at that beat. An
arrival held by a COMMIT is decided within four cycles of the read that finds
PENDING low, plus three cycles for each arrival held ahead of it, up
to the four that the beat FIFO can hold. For each decision the model enumerates which of these uncertain events
came before it, together with the pops that may land inside a pushout run
under the pop slack rule, and gets the outcome of each scenario. When all
scenarios agree, the outcome is checked exactly. When they differ, the model
keeps one branch per outcome and asks for a read of the DROP or PUSH counter of
the queues concerned. Every later packet that leaves, every read and the final
drain remove the branches that disagree. An event that every scenario of an
outcome placed before the decision is placed before every later decision of
that branch. A test fails when no branch is left, or when more than 64 are open
at once, because the model can no longer check the design. Each test reports
how many decisions had several possible outcomes.

Links and pops change only in-flight cells and which packets can be victims,
so the model enumerates them only for a pushout arrival and only in its victim
classes. Releases are enumerated for every decision.

Pops that may land inside a pushout run are taken in the order the packets
left, each one between two victim steps or after the run. A long run with
several pops of its victim class has a great many such orders, but most of
them reach the same state, because a pop takes the head of its queue and a
victim the tail. Within one scenario the victims taken so far, in order, and
the number of the run's pops taken fix the slack, the in-flight cells, the
popped and evicted packets and the round-robin pointers, so the model expands
each such pair once. The work then grows with the victims times the pops. A
scenario that still needs more than 4,096 states fails the test, because the
model can no longer follow the design, and each test reports the most states
that one scenario needed.

A COMMIT that passes the register-side check can still be refused by
admission, which checks its lossless pools against the cells in use. Each
branch keeps the COMMITs it has reached and those it refused, and decides with
the settings of the last one applied. When a branch reaches a COMMIT, the
model runs the check on the branch's counters twice: without the pops and
releases whose windows reach the COMMIT's, and with all of them. These events
only lower the need, so the COMMIT passes for sure when the first passes and
is refused for sure when the second fails, and otherwise the branch forks. A
COMMIT whose lossless classes were all lossless before, promise no more and
keep their queues passes whatever the counters, because the room beside the
promises is never negative. After any other COMMIT the environment reads
ERROR once PENDING is low, and where COMMIT_REFUSED was clear in every branch
before, that read settles the verdict and drops the branches that took the
other one. The egress settings of such a COMMIT count as open, and the
scheduler checks skip its window, until the verdict is known.

In a video storm against a running egress nearly every decision forks, because
a release may come before or after it. The branches soon meet again: whether a
release comes before arrival ``i`` or before arrival ``i+1``, the victim order is
the same, so both histories end with the same victims, queues, occupancies and
counters, and only the arrival that took each victim differs. After each
decision the model merges branches that agree in the status, stage and class of
every packet, the queue lists, the round-robin pointers, the occupancies and
in-flight cells, and every counter, since they decide every later packet alike.
The merged branch keeps every run of both, and for each victim the earliest and
the latest arrival that took it, so the windows of later reads cover both
histories. Each test reports how many branches were merged.

Decisions wait until the egress shows which packets may have been chosen before
them, because a short packet may be released in the cycle after its choice. With the egress quiet
(``pause_rx`` high or nothing to send) every decision is exact. Releases cross
decisions in the random-traffic tests, the no-drop tests and storm_egress.

A storm that outlasts the evictable space cannot be followed by merging.
Each arrival is then admitted only on space that a release has returned, and
a release that falls inside the decision windows of several arrivals leaves
one history for each arrival that may have taken its space. These histories
differ in which packets were admitted, which only the egress shows, often
thousands of cycles later, so they never merge and pass the limit of 64.
``storm_exhaust`` therefore starts each storm arrival only while no release
and no pop can fall inside its decision window. The previous packet must be
released, and the packet on the wire must have at least 22 beats to go before
the beat that opens its release window and before the next packet can be
chosen. At 10 Gb/s the MAC takes a beat at most every five cycles after its
first two, so 22 beats outlast the 64 cycles of an open decision window and
the cycles of a run behind it. Every decision of that storm is exact, and the
model takes no input from inside the design. A copy of the test without this
hold, run once on the simulator, went past 64 branches after about 2,400
arrivals.

Registers read while traffic runs are settled the same way. The model waits
until every decision, egress packet and release that could come before the
read is known, and then gives each event behind the register a window of
cycles from what the ports showed.

.. table:: Windows of the events behind the counters and occupancies

   ====================  ===========================================================================
   Event                 Window
   ====================  ===========================================================================
   Link (ENQ)            From the cycle after the last beat to the cycle before the packet is
                         presented. While it has not been presented, up to 40 cycles after the
                         last beat, plus 5 for each short or discarded packet of the Link row
                         ahead of it, or the end of a run that holds it. A decision that may
                         have waited for COMMITs moves the 40 cycles to NumQueues + 36, and each
                         further COMMIT adds NumQueues + 11.
   Drop, charge          From the start of the decision window of the packet to 16 cycles after
                         its end, plus two cycles for each victim of its run.
   Eviction (PUSH)       The same window, of the arrival that evicts.
   Discard credit        From the decision to 16 cycles after the later of the decision and the
                         last beat, or the end of a run under way.
   Release               From the first cycle in which the packet can have been chosen to three
                         cycles after its last beat at the egress, which leaves a cycle for the
                         credit to follow the cells, or the end of a run under way.
   Walk                  From the write of COMMIT to the read that finds PENDING low.
   ====================  ===========================================================================

A counter read must lie between the events whose window ended before its
access phase and those whose window began by the cycle with PREADY high. An
occupancy read is bounded the same way, with each event counted on the side that
gives the smallest and the largest value. A mark must be at least the largest
smallest-possible occupancy at the end of a cycle since the marks restarted,
at most the largest largest-possible one, and never below the occupancy read
beside it. Every branch outside a window is dropped, and a read that fits no
branch fails the test.

Checks
------

.. table:: What the scoreboard checks

   ============================  ================================================
   Check                         How
   ============================  ================================================
   Data path                     Every byte, beat count, TKEEP, TUSER queue and
                                 class of every packet that leaves.
   Order, loss, duplication      Per-queue order, no packet twice, no packet
                                 after a reset that lost it, every admitted
                                 packet out after a drain.
   Admission and pushout         Every drop, admission and victim list against
                                 the model, through the counters.
   Counters and occupancies      ENQ, DROP, PUSH (40 bits, low then high word),
                                 CLASS_OCCUPANCY, TOTAL_OCCUPANCY, LENGTH_ERRORS
                                 and CLASS_MISMATCH exactly at quiet points and
                                 at the end. Every ENQ, DROP and PUSH counter and
                                 every occupancy with its mark also against its
                                 window at random points during traffic, in
                                 random_backpressure, map_rewrite, reset_traffic,
                                 random_init and full_buffer. Marks against their
                                 window at every read.
   Errors and interrupt          ERROR bits and ``irq`` against IRQ_ENABLE,
                                 write one to clear.
   XOFF                          At quiet points ``pause_tx`` is high at or above
                                 XOFF, low at or below XON, and low for classes
                                 that are not lossless.
   Scheduler                     No packet chosen while its ``pause_rx`` bit was
                                 high over its whole choice window. No class
                                 chosen while a higher strict class held a
                                 packet past its link limit (held by a COMMIT
                                 or not) and was not paused (skipped while any
                                 shaper is on). DWRR shares and shaper rates are
                                 measured in their own tests.
   Protocol                      TVALID held with stable beat, no gap inside a
                                 packet, PREADY within three cycles, outputs low
                                 in reset.
   First cycle after a reset     A first beat offered from that cycle and taken
                                 within 16 cycles. An APB access whose setup
                                 phase is that cycle (a read of ID, a read of
                                 PAUSE, or a write of IRQ_ENABLE that reads back),
                                 in turn. ``pause_rx`` driven to a new pattern
                                 from that cycle for 64 cycles, seen in PAUSE and
                                 by the scheduler check. ``m_axis_tvalid`` low
                                 until a packet that arrived after the reset has
                                 its last beat in.
   ============================  ================================================

Cover points
------------

The model and the bus models sample covergroups, declared in the model's
package, at the events below. ``make test`` builds its Verilator models with
line, branch and cover point coverage of the RTL, and every run keeps its data.
``make coverage`` merges those runs when they were made from the same sources
and test list, and otherwise runs the list itself under Verilator. It fails,
and says why in its last line, when the RTL's lines or branches fall under
90 %, when a bin is never hit, or when a covergroup of the table below left no
data. Pairs that cannot occur, such as a lossless class that evicts, have no
bin of their own, because Verilator does not support excluding bins from a
cross. The string counters that each test prints at its end are kept for the
tests' own checks.

.. table:: Covergroups

   ==================  ===================================================  ====================================
   Covergroup          Bins                                                 Sampled at
   ==================  ===================================================  ====================================
   admission_cg        admit and drop of a lossless class, admit, evict     every decision, its first outcome
                       and no-room drop of a pushout class, admit and
                       drop of a lossy class, drop of a lossy arrival
                       inside its reserve with no room beside the
                       lossless pools, drop for the declared length,
                       decision with a negative F
   victim_cg           victim of class 0 to 4, runs of one, two to eight    every victim
                       and nine or more victims
   pushout_egress_cg   run with a release open, run with a pop open         every run
   queue_race_cg       pop refused, pop and eviction requesting one queue   every refused pop or eviction, from
                       in the same cycle with one of them refused           the queue monitor
   pause_tx_cg         XOFF, XON                                            every edge of a ``pause_tx`` bit
   pause_rx_cg         audio masked, another class masked                   every choice that passes a masked
                                                                            class holding a linked packet
   length_error_cg     short, long, TLAST early, TLAST late, wrong TKEEP    every packet with a length error
   map_walk_cg         cells moved, under traffic, during XOFF              every COMMIT that changes the map
   commit_cg           applied, refused when written, refused by            every COMMIT, at its verdict
                       admission's check
   size_cg             64 and 9,216 bytes                                   every packet that leaves
   backpressure_cg     first, inner and last beat held by TREADY            every beat held
   reset_cg            reset inside an ingress packet, inside an egress     every reset
                       packet
   ==================  ===================================================  ====================================

Refused pops and unlinks are not seen at the ports. ``pushout_egress_cg`` shows
runs that may have met a pop or a release of the running egress, and
``queue_race_cg`` counts the refusals themselves from a monitor bound to the
queue manager's pop and unlink interfaces. The monitor feeds these two bins
and the notes of ``storm_egress``, which fails unless both events happen in
its storms. No check or decision of the model uses it. The walk monitor
(``utm_tb_walk_cover``) also logs refused pops and the cycles of each
admission request and its answer for ``pushout_empties_pick``. That test allows
5 cycles for a refusable pop only as far as the queue manager refused pops in
the window, and it times each run from the request, which the ports do not
show. The model still gives every outcome and the most refusals there can be.

Tests
-----

``make test`` runs every test of ``dv/tests.list``. The top-level tests stand
there as ``top_<name>``, and the unit testbenches of the second table below
under their own names.

.. table:: Tests and what they cover

   ===========================  ==========================================================  ===============================
   Test                         Feature or corner case                                      Cover points or pass figure
   ===========================  ==========================================================  ===============================
   smoke                        Twelve packets on one queue                                 every packet out and checked
   random_backpressure          1,500 random packets on all queues, random TREADY and       decisions with several outcomes,
                                valid gaps, buffer overloaded, TUSER class mismatches,      mid-traffic reads and an
                                HWM_CLEAR in traffic                                        HWM_CLEAR in traffic
   length_errors                Declared length under 64 and over 9,216, TLAST early and    LENGTH_ERRORS, ERROR bit, irq
                                late, wrong last TKEEP, among good packets of one queue
   full_buffer                  Fill past every pool with the egress paused, drain, fill    threshold, no-room and lossless
                                again to at least every reserve                             drops, pushout
   one_queue_full               Class 0 reserve 2,048, every other reserve and headroom 0,  all 2,048 admitted and out in
                                2,048 packets of 64 to 128 bytes into queue 0 with          order, occupancy and counters
                                ``pause_rx`` at FF, then the egress released                against the model
   one_packet_queues            Every queue with one packet, and a link meeting the pop     link and pop pending at a
                                of the only packet of a queue (150 times)                   decision
   packet_sizes                 64 to 96, 120 to 136 and 9,184 to 9,216 bytes, 1,500 and    every last-beat fill
                                1,518
   reset_traffic                Reset in mid-traffic three times, then an access on every   every first-cycle check,
                                port in the first cycle after it, with reads in traffic     mid-traffic reads
                                across the resets
   random_init                  Random start state of every flop and RAM, short reset       reset values, traffic after
   reset_one_edge               Random start state and a reset of one edge, then four       every first-cycle check, reads
                                resets of one edge in mid-traffic, each after a COMMIT of   in traffic across the resets,
                                pools with no shared space or video reserve, with an        STATUS and counters after the
                                access on every port in the first cycle after it            first
   map_rewrite                  Two map COMMITs under traffic, one with packets waiting     occupancy per class after the
                                                                                            walk
   pushout                      Video evicting lower classes                                several victims, no-room drop
   pushout_tail_arriving        A lower packet still being linked when a video arrival      decision with a link pending
                                needs room, swept over 24 gaps
   pushout_too_large            Arrivals larger than all evictable packets together         no-room drop with nothing
                                                                                            evicted
   pop_at_pushout               A one-packet lower queue popped around the pushout          decision with a pop pending
                                decision that needs it, swept over 25 cycles
   overclaim                    Headroom lowered under the audio occupancy, a full queue    lossless drop, counters exact
                                remapped into the lossless class
   audio_pause_full             Link-partner pause on audio while its pool fills, source    XOFF seen, no audio drop
                                honouring XOFF
   audio_no_drop_<rate>         Audio bursts at 100 Mb/s, 2.5 Gb/s and 10 Gb/s with video   no audio drop, XOFF seen
                                filling the rest of the buffer and evicting classes 0 to 4
                                while they are sent, XOFF delay 900 cycles
   audio_latency_<rate>         Audio into an empty queue behind jumbo packets, port        latency under serialization of
                                shaper at the port rate, burst 0                            9,216 bytes plus 100 cycles
   audio_latency_10g_unshaped   The same at 10 Gb/s with the port shaper off and the MAC    latency under serialization of
                                taking 10 Gb/s, the port settings of utilization_10g        9,216 bytes plus 100 cycles
   audio_latency_sweep_10g      Audio into an empty queue behind jumbo packets at 10 Gb/s,  latency under serialization of
                                its last beat stepped over one jumbo period, every cycle    9,216 bytes plus 100 cycles at
                                within 64 of the last beat of the jumbo ahead and every 32  every step, every phase within
                                cycles elsewhere, once with the port settings of            64 cycles reached
                                audio_latency_10g and once with those of
                                audio_latency_10g_unshaped
   video_storm                  300 64-byte video packets back to back, each evicting one   four cycles per arrival, the
                                64-byte packet, then storms of 150 and 75 arrivals that     other two storms reported
                                evict two and four packets each
   utilization_10g              Mixed sizes at 10 Gb/s, quantum 1,500 under the longest     0.99 of the wire
                                packet
   dwrr_shares                  Four classes with quanta 1:2:3:4 over 10,000 packets,       class shares within 2 %, queue
                                two queues of quanta 1:3 in one class                       within one packet and quantum
   shaper_jumbo                 100 Mb/s class shaper against jumbo packets, quantum        bytes within the rate plus
                                1,500                                                       burst and two packets
   registers                    Reset values, PSLVERR cases, byte strobes, reserved bits,   COMMIT_REFUSED
                                a refused COMMIT
   video_storm_share            300 64-byte video packets back to back, each evicting one   at least 10 class-1 packets,
                                class-0 packet, while classes 1 and 2 wait inside their     DWRR share of classes 1 and 2
                                reserves and the egress runs
   xoff_map_commit              Map COMMIT 300 cycles after audio XOFF, while the source    no audio drop, XOFF rise and
                                still sends audio and the other classes                     fall, walk during XOFF
   pushout_release_discard      Eight jumbo video arrivals that each start a run, each      victims against the model, a
                                right behind a class-1 packet with a wrong TLAST or         release open in a run
                                TKEEP, while class 2 leaves at 10 Gb/s over its reserve
   pool_overclaim               A COMMIT refused for a lossless headroom and traffic under  COMMIT_REFUSED, no ingress
                                the kept values, a headroom under the audio occupancy,      stall over 208 cycles
                                a full queue remapped into audio
   negative_free_space          The reserve of class 6 raised by 300 over cells in use, so  drop with nothing evicted, a
                                F is -300, then a 72-cell and a one-cell video arrival      run from negative F, no hang
   audio_behind_control_100m    100 Mb/s, port burst 0, audio arrival bisected to the       latency under serialization of
                                cycle from which a 9,216-byte class 6 packet goes first     9,216 bytes plus 100 cycles
   audio_behind_jumbo_100m      The same with the jumbo in class 0, a DWRR class            as above
   audio_behind_pushout         Audio into an empty queue right ahead of a 9,216-byte       latency under serialization of
                                video arrival that evicts 72 one-cell packets from the      9,216 bytes plus 100 cycles
                                tail of queue 0, whose head is a 9,216-byte packet, with
                                video filling the rest of the buffer. Class 0 and audio
                                are released from 6 cycles before the audio's last beat
                                to 3 after at 10 Gb/s, and 1 before and at it at 2.5
                                Gb/s, each from reset, with the port shaper at the port
                                rate and burst 0
   queue_bound                  Two queues alone in class 0 with quanta of 9,216 and 64     the wide queue waits two
                                bytes, filled while paused, so the wide queue's bound is    decisions and never three,
                                three decisions                                             ``reach_queue_bound``
   map_walk_offsets             A map COMMIT whose walk reads the remapped queue from       every allowed offset seen,
                                two cycles before to three after a pop, a link and an       counters, occupancies and
                                eviction of it                                              egress against the model
   map_commit_in_run            A map COMMIT requested while a pushout run waits for a      counters and egress against
                                victim, with a packet of a remapped queue still being       the model (finding 11)
                                written
   commit_settle_pop            A map COMMIT that moves queue 63 from class 6 into class 1  every packet, the counters of
                                below video, with a 64-byte video arrival held by it that   the queues in play, every
                                needs the one class 0 packet and queue 63's, and the only   occupancy and the held link
                                packet of queue 63 popped in one round from each of 80      against the model, a pop in
                                offsets after the COMMIT, from the start of the walk to     the walk's last cycle
                                after its run. Then 16 offsets across the walk's end with
                                the queue moved from class 1 into class 2 beside 16
                                victims
   lossless_classes             Classes 2 and 3 lossless below video, class 3 with its      no victim in classes 2 and 3,
                                pushout bit as well, filled to R + H one packet at a time,  pause_tx and its edges at every
                                a video storm, single releases, XON over XOFF               step, LOSSLESS_DROP and irq
   class_bound                  Six DWRR classes, class 0 at a third of the longest packet  every class and queue within
                                and the others at 64 bytes, two fills with random quanta,   its progress bound, shaped
                                shaped audio beside class 0, the port shaper alone          audio and the port within rate
                                                                                            and burst
   port_timing                  Single packets and bursts with the egress paused and ENQ    link within 24 cycles, first
                                read 25 cycles after the last beat, pause_rx lowered over   beat within 16 cycles of
                                a linked packet, an idle block, a backlogged egress at      eligibility or request
                                LOOKAHEAD 0, 4 and 16
   link_error_burst             Fifteen one-beat packets with TLAST on their first beat     link of every 64-byte packet
                                and a length error, then a 64-byte packet, with the egress  within 24 + 5 x 15 = 99 cycles,
                                paused and no COMMIT, 48 times on random queues. ENQ is     its cycle bracketed by the
                                read one cycle past the link limit and once more at         second read
                                another offset
   link_error_train             Six trains of 60 packets with the egress paused, about      every link within 24 + 5 e
                                half of them short length errors of every kind, the rest    cycles, none counted before
                                good packets of random sizes on every queue. Some trains    its last beat, no run
                                open with fifteen one-beat errors, some have valid gaps.
                                ENQ of every good packet is read one cycle past its link
                                limit
   commit_status                COMMIT of an alpha and a quantum while a jumbo stalls       STATUS bits (EGRESS_PENDING
                                mid-packet, shadow read-back, a second COMMIT with another  low while the check waits),
                                alpha                                                       class 0 threshold under the
                                                                                            second alpha
   register_map                 Reserved bits and byte strobes of every writable register,  PSLVERR with no effect, reset
                                unmapped, misaligned and read-only addresses, each          values, irq and pause_tx low in
                                IRQ_ENABLE and ERROR bit, PAUSE in traffic, reset with      reset
                                every field changed
   admission_rules              Alpha codes 0 to 15 with F at 200, the example of the       threshold to the cell,
                                Admission section, arrivals with F = -20, refused arrivals  CLASS_MISMATCH and
                                with a TUSER mismatch or a length error                     LENGTH_ERRORS exact
   random_mix                   1,200 random packets on the queues of every class but       every packet and counter
                                video, video storms that start as the link partner          against the model, ten pushout
                                releases classes 0 to 6, random TREADY, random pause_rx on  runs or more
                                audio, classes 2 and 6 shaped, random quanta, a map and a
                                pool COMMIT and reads in traffic
   error_clear_race             An error event and a W1C of its bit in the same cycle and   the bit and irq at every
                                up to three cycles apart either way, for LENGTH_ERROR and   offset, irq steady where the
                                LOSSLESS_DROP, and W1C of COMMIT_REFUSED right behind a     two meet
                                refused COMMIT
   map_commit_deficit           A queue that sent a 9,216-byte packet on a 64-byte          the moved queue waits out its
                                quantum, moved by a map COMMIT into a class with one        negative deficit and stays
                                backlogged queue                                            within its bound
   lookahead_window             LOOKAHEAD 0 and 31, a linked class 6 packet unpaused from   class 6 next when unpaused
                                four cycles before the request for the next class 0 packet  before the request, class 0
                                to twelve after it                                          after the decision window
   refused_pop_decision         Three 56-arrival video storms, each evicting one class 0    first beat of every packet
                                packet, while class 1 takes turns with video and holds a    within 16 cycles of its
                                narrow queue and a wide one that no slack fits, LOOKAHEAD   request, plus 5 for each
                                0, 4 and 0                                                  refusable queue while a slack
                                                                                            may be open and 1 for each
                                                                                            credit cycle of the model's
                                                                                            deficits, pops refused
   pushout_own_queue            Class 0 at reserve 0 and the largest alpha holds 950        first beat of every class 0
                                64-byte packets in queue 0, video fills the free space,     packet within 16 cycles of its
                                then class 0 alone is let out as runs evict from the tail   request, plus 5 for each
                                of that queue: one 9,216-byte video arrival, four           arrival whose decision may fall
                                2,560-byte arrivals 40 cycles apart, and three 9,216-byte   in that time and 1 for each
                                arrivals back to back, LOOKAHEAD 0, port shaper off         credit cycle of the model's
                                                                                            deficits, victims of each run
   pushout_empties_pick         Classes 0 and 1 at reserve 0 and the largest alpha, each    first beat of every class 0
                                class 0 queue of the reset map holding one, two or three    packet within 16 cycles of its
                                64-byte packets, class 1 six packets of 1,024 bytes, and    request, plus 5 for each pop
                                video up to the last free cell. A video arrival then        that the model says may be
                                evicts 6 or 12 class 0 packets from the tails in turn       refused, up to the number the
                                while class 0 alone is let out from 4 cycles before its     queue manager refused, and 1
                                first beat to 8 after, so that a pick meets the eviction    for each credit cycle; every
                                of its queue's last packet. 24 rounds from reset,           class 0 packet out or pushed
                                LOOKAHEAD 0, port shaper off, the three-packet rounds at    out, never both, and no drop;
                                10 Gb/s                                                     each run answered within 3
                                                                                            cycles plus 2 for each further
                                                                                            victim and each pop in the run;
                                                                                            a pop refused on an emptied
                                                                                            queue
   pause_tx_timing              Audio one cell above and below XOFF 10 and XON 9,           every edge one cycle after the
                                CLASS_OCCUPANCY read from six cycles before each pause_tx   first cycle of the new
                                edge to two after it and PAUSE from four before to two      occupancy
                                after
   commit_held_link             Twelve streams of six packets with a map COMMIT written as  every admitted packet linked
                                they arrive, egress paused, ENQ read one cycle past the     within the limit of one or two
                                held limit after each last beat. Every third stream is of   COMMITs
                                64-byte packets and gets a second COMMIT as soon as
                                PENDING falls
   storm_refused_pops           56 video arrivals each evicting one class 0 packet while    wide queue held past its bound,
                                class 1 holds a queue of 9,216-byte packets that no slack   then served within one round
                                fits beside a queue of 64-byte packets
   storm_egress                 Three 64-byte video storms at 10 Gb/s, each starting with   every packet, counter and
                                the egress against classes 0 to 4 backlogged with mostly    occupancy against the model,
                                short packets of mixed sizes and random TREADY, each        refused pops and pops that met
                                ending short of the evictable space, reads in traffic       an eviction, cycles per arrival
   storm_exhaust                One 64-byte video storm at 10 Gb/s with random TREADY,      every packet, counter and
                                run past the evictable space of classes 0 to 4, which are   occupancy against the model,
                                backlogged with long packets over reserves of 100 cells     300 drops and 10 arrivals
                                and sent meanwhile, and a 9,216-byte video arrival that     admitted on released space
                                finds F + E short of it with E above zero, reads in         after the first drop, the
                                traffic                                                     jumbo dropped, no victim
   map_commit_backlog           Queue 0 with a quantum of 9,216 moved between classes 0     every packet and counter
                                and 1 by eight map COMMITs at random points of its turn,    against the model, the queue
                                beside backlogged queues of classes 0 to 2 with quanta of   that queue 0 joins waits 8
                                64 and 9,216, every other queue in class 4, TREADY at 70 %  decisions or more behind it
   quanta_lower_backlog         Four rounds with the quanta of classes 0 and 1 and of two   every packet and counter
                                backlogged queues in each raised to 16,384 bytes, then      against the model, every
                                lowered while the deficits are large, one queue of each     deficit shown within its
                                class to 1 to 200 bytes and the other to 2,048 to 4,096,    quantum from the egress order,
                                one class to 64 to 200 and the other to 201 to 2,000,       then waits of 8 decisions or
                                TREADY at 50 %                                              more of the lowered queues
   lossless_promise             Audio lossless with a reserve of one, the lossy classes     every verdict, decision,
                                filled with one-cell packets until refused, the audio       counter, ERROR bit and packet
                                reserve raised to 7 and a two-cell audio packet, the same   against the model, class 0 out
                                COMMIT again once 6 cells have drained, and audio filled    at the port's pace after the
                                to its reserve with the other classes full. Then a lossy    refusal, promised audio packets
                                arrival inside its reserve with no room beside the audio    out intact, a lossy drop for
                                pool, a COMMIT refused with an alpha and a class shaper in  the room rule
                                it, a map that moves a queue with linked cells out of
                                audio, and a lossy class with cells made lossless one cell
                                over and exactly at the free cells. lossless_promise_small
                                runs the same at the formal size (reserve 8, a three-cell
                                packet) without the case of the room rule
   ===========================  ==========================================================  ===============================

Port rates are the real rates in bytes per cycle at 450 MHz (1,820, 45,511 and
182,044 with 16 fraction bits). Only the number of packets is scaled.

Each unit testbench drives one or two units from its own models and ends with
``TEST PASSED`` or ``TEST FAILED`` like the top-level tests. The ``_small``
runs build the same testbench at the formal size.

.. table:: Unit testbenches

   ====================  ==========================================================  ==================================
   Test                  Cases                                                       Checks
   ====================  ==========================================================  ==================================
   regs_unit             The registers alone behind an APB host: an access in the    every field against the register
                         first cycle after reset, reset values, the software         tables, counters and marks
                         header, RW fields, reserved bits and byte lanes, read-only  against the events presented,
                         and unmapped addresses, the COMMIT check and apply, the     ERROR bits and ``irq``, the
                         egress side waiting for admission's taken strobe, a         pending flags against the
                         refusal by admission's check, a COMMIT in the cycle of a    verdict strobes
                         refusal or of a walk's end, counters with the carry, the
                         40-bit wrap and the low word's wrap past 2^32, a W1C
                         meeting its error event, marks, back-to-back accesses, a
                         second reset
   regs_unit_small       The same at the formal size                                 as above
   admit_unit            Admission and pushout with behavioural queues, writer and   every decision and victim against
                         dequeue: the reset configuration, a video storm, runs of    the admission model, every counter
                         several victims, the second victim of one class, F below    zero after each drain, every
                         zero, a pop swept around a pushout decision, pops taking    verdict of the COMMIT check
                         the victims while the unlink waits, reserves moved under    against the cells it needs over
                         a full buffer, the COMMIT check one cell over and exactly   the cycles of the check
                         at the free cells, a map that moves a queue with linked
                         cells out of the lossless class and one that moves an
                         empty queue, a lossy arrival with no room beside the
                         audio pool, audio pause, map walk steps around a pop,
                         random legal configurations with COMMITs
   admit_unit_small      The same at the formal size                                 as above
   sched_unit            The scheduler against a behavioural queue manager and       every pop and deficit against the
                         dequeue: strict classes, DWRR and DRR shares, 64-byte       scheduling model, or the pause and
                         queue quanta with the decision time, random refusals        bucket rules where shapers or pause
                         (``refuse``), one queue mostly refused                      make it inexact, every bucket
                         (``refuse_round``), every queue of class 0 refused          against its model, waits of the
                         (``refuse_all``), COMMITs under traffic, random pause,      refused queue against the queue
                         random shapers, the port shaper with an early class, a      bound with its refusals
                         100 Mb/s class shaper
   sched_unit_small      The same at the formal size                                 as above
   qmgr_unit             The buffer and queue managers: a link beside a pop, unlink  every outcome in issue order
                         races, reads of descriptors still in the write buffer,      against the model, every cell free
                         evictions behind a link, unconfirmed unlinks, an unlink     or in one queued packet after each
                         behind a pop, a pop behind an unlink of one to three        phase, the wait of every offered
                         packets (confirmed, unconfirmed, with a stale victim,       pop, at least one pop right behind
                         under a slack that fits and one a cell short) and between   an eviction in each mix meant to
                         two unlinks, a pop offered at each cycle of a run of        make them
                         unlinks every second cycle with links competing, the walk
                         guard, a queue's class moved between a pop's grant and its
                         check, limited pops of two queues back to back with a
                         slack of exactly both and one cell less, a negative slack,
                         the free list refilled by splices, every splice queue
                         filled, six mixes of random traffic, most with pops right
                         behind an eviction from their queue and one with unlinks
                         no closer than pushout makes them, a reset in traffic
   qmgr_unit_small       The same at the formal size                                 as above
   qmgr_unit_evictions   The evictions behind a link alone, each also with a pop of  as above, and at least one pop
                         the head right behind the second eviction                   right behind an eviction
   reset_defaults        ``utm_top`` leaving reset with idle inputs                  active and shadow configuration
                                                                                     agree, no COMMIT pending
   reset_defaults_small  The same at the formal size                                 as above
   ====================  ==========================================================  ==================================

.. table:: Design review findings and the tests that cover them

   =======  ==============================================================================
   Finding  Test
   =======  ==============================================================================
   1        pop_at_pushout
   2        pushout_tail_arriving, one_packet_queues
   3        map_rewrite, xoff_map_commit (links and pops run during the walks)
   4        audio_latency_100m, audio_latency_2g5, audio_latency_10g,
            audio_latency_10g_unshaped, audio_latency_sweep_10g (every phase at 10 Gb/s)
   5        video_storm_share
   6        pool_overclaim (all three cases), registers, overclaim
   7        pushout_release_discard (the discard ends just before the run's arrival)
   8        utilization_10g, shaper_jumbo
   9        audio_behind_jumbo_100m
   10       not a simulation matter, the timing of ``make synth``
   11       map_commit_in_run
   12       xoff_map_commit
   S1       negative_free_space
   S2       pop_at_pushout, swept from 12 cycles before the decision
   S3       map_rewrite, xoff_map_commit (arrivals held by the commit)
   S4       audio_behind_control_100m
   P1       admit_unit (second victim of one class), video_storm (runs of two and four
            victims), and the admission checker (a run answers only once its shortfall
            is gone)
   P2       pushout, pushout_tail_arriving, and the admission checker (the decision sees
            the view of the accept cycle)
   P3       qmgr_unit, qmgr_unit_small (an unlink right behind a pop of one to three
            packets)
   W1       map_walk_offsets, admit_unit (walk steps around a pop). The proof
            ``fit_counts`` would cover it but does not finish.
   R1       sched_unit, sched_unit_small (``refuse_all``, ``refuse_round``)
   R2       refused_pop_decision, against a count of refusals bounded from the ports (see Limits)
   R3       sched_unit (``refuse``, with a strict class among the refusals)
   R4       sched_unit (``refuse_round``)
   R5       sched_unit (buckets and shapers), utilization_10g (the fix was not taken)
   R6       ``progress_queue_64``, ``progress_queue_2048``, ``progress_bound_queue``,
            ``progress_bound_class``, ``progress_reach_class``
   Q1       qmgr_unit, qmgr_unit_small (limited pops back to back, a negative slack),
            pop_at_pushout, storm_egress, and the pop slack checker (a limited pop in a
            run is taken exactly when it fits)
   F1       qmgr_unit, qmgr_unit_small (a class moved between a pop's grant and its
            check), commit_settle_pop
   =======  ==============================================================================

Results
-------

The figures below come from the test reports of one run of ``make test`` on
the final tree, on both simulators. Verilator counts one cycle more on some
figures because its clock starts at the other edge, and the table gives the
larger figure.

.. table:: Measured figures

   ==========================  ==================================  ==============================
   Test                        Figure                              Target
   ==========================  ==================================  ==============================
   audio_latency_100m          worst 268,059 cycles                331,957 cycles
   audio_latency_2g5           worst 9,429 cycles                  13,371 cycles
   audio_latency_10g           worst 2,877 cycles                  3,417 cycles
   audio_latency_10g_unshaped  worst 2,761 cycles                  3,417 cycles
   audio_latency_sweep_10g     worst 3,338 cycles with the port    3,417 cycles
                               shaper and 3,357 without it
   audio_behind_control_100m   worst 331,879 cycles                331,957 cycles
   audio_behind_jumbo_100m     worst 331,879 cycles                331,957 cycles
   audio_behind_pushout        worst 3,339 cycles at 10 Gb/s and   3,417 and 13,371 cycles
                               13,289 at 2.5 Gb/s
   audio_no_drop_100m          no drop, peak 639 of 832 cells      no drop
   audio_no_drop_2g5           no drop, peak 635 of 832 cells      no drop
   audio_no_drop_10g           no drop, peak 621 of 832 cells      no drop
   xoff_map_commit             no drop, peak 570 of 832 cells      no drop
   video_storm                 4.00 cycles per arrival, answer     4 cycles
                               3 cycles after the request
   video_storm_share           17 class-1 packets in 1,199 cycles  10 packets, the test's minimum
   pushout_own_queue           467 first beats, worst 11 cycles    22 cycles, the test's limit
                               from the request
   pushout_empties_pick        102 first beats, worst 28 cycles    32 cycles, the test's limit
                               from the request, 40 pops refused
                               on an emptied queue
   pool_overclaim              longest ingress stall 0 cycles      208 cycles, the test's limit
   utilization_10g             1.000                               0.99
   dwrr_shares                 largest class error 0.3 %           2 %
   storm_egress                4.00 cycles per arrival in each of  reported, no target
                               the three storms
   link_error_burst            link 69 cycles after the last beat  99 cycles (24 + 5 x 15)
   link_error_train            every link within its limit, 27     24 + 5 e cycles
                               of 146 reads up to 5 cycles late
   refused_pop_decision        510 first beats, worst 11 cycles    16 cycles, plus 5 for each of
                               over the refusal and credit         the two refusable queues and
                               allowances, 34 from the request     1 for each credit cycle
                               without a slack open and 22 with
                               one, 33 pops refused
   ==========================  ==================================  ==============================

In that run ``storm_egress`` had 144 to 184 victims in each storm, 46 or 28
refused pops and seven or three pops that met the eviction of their packet
(simulator and Verilator), and the model had at most 13 branches open under
the simulator and 10 under Verilator, against its limit of 64. The rows of the two link tests and of
``refused_pop_decision`` come from a later ``make test`` of those tests, on
both simulators, with the larger figure where they differ. The row of
``audio_latency_10g_unshaped`` comes from
``make test TESTS="top_audio_latency_10g_unshaped top_audio_latency_10g"`` on
both simulators, which gave ``audio_latency_10g`` its figure above again. The row of
``audio_latency_sweep_10g`` comes from ``make test TESTS="top_audio_latency_sweep_10g
top_audio_latency_10g top_audio_latency_10g_unshaped top_audio_latency_2g5 top_smoke
top_map_walk_offsets"`` on both simulators, which gave the other three ``audio_latency``
rows at 10 Gb/s and 2.5 Gb/s their figures above again. Its worst waits came 8 cycles
after the last beat of the jumbo ahead with the port shaper and 31 cycles before it
without. The rows of ``audio_behind_pushout``, ``pushout_own_queue`` and
``pushout_empties_pick`` come from one ``make test`` of the whole list, with
the same figures on both simulators. An earlier state of the design failed ``video_storm_share``, where
classes 1 and 2 sent two packets in the storm although their pops fit the pop
slack, and the test now guards that case.

After the Release row was narrowed to the eight beats before a packet's last,
``make test TESTS="top_storm_exhaust top_storm_egress"`` was run on both
simulators, and these two tests only. ``storm_egress`` then had at most 13
branches open under the simulator and 10 under Verilator. ``storm_exhaust``
sent 2,160 storm arrivals under the simulator and 2,162 under Verilator in
10,890 cycles, with the hold closed for about 1,700 of them. 701 were
admitted, 19 of them with one victim each, and from arrival 684 on every
arrival was dropped except 17 that were admitted on space that releases had
returned. The 9,216-byte arrival met F = 13 and E = 35 and was dropped, and
two storm arrivals found victims after it. Every decision of that storm had
one outcome.

``commit_settle_pop`` moves queue 63 from class 6 into class 1 and puts a pop of
the queue in the cycle after the walk reads it. The pop must be refused,
because the COMMIT held a video arrival whose pop slack is zero, and in
the run above the ports agreed with the model in every round.

In ``audio_behind_control_100m`` and ``audio_behind_jumbo_100m`` the audio
overtakes the jumbo when its last beat comes 17 cycles or more before the
jumbo's expected first beat, and waits for it from 16 cycles on, on both
simulators. These offsets grew by three
cycles with the read latency of the data buffer. The worst latency is that of
the first waiting sample.

``make coverage`` merged the 77 Verilator runs of ``make test`` in the
six-core run of ``.ci/run`` and measured 99.8 % of the RTL's lines (1,983 of
1,986) and 99.7 % of its branches (732 of 734), with no exclusion. It hit all
52 cover points: the 44 bins of the covergroups and the eight cover properties
of the bound proof checkers, of which ``reach_queue_bound`` is reached only by
``queue_bound``. The three lines missed are default arms of case statements,
in the state machines of admission and of the APB access and in the decode of
the class registers. The two branches missed are one arm of the
discard splice handshake in the ingress and one arm of the sign test in
admission's ``positive_drop``.

Limits
------

* A release that falls inside the decision window of an arrival of a storm
  past the evictable space is not followed, because the arrivals that may
  have taken its space leave histories that only the egress tells apart.
  ``storm_exhaust`` holds each arrival until no release or pop can fall inside
  its window, so releases and arrivals alternate there but never meet within
  a window, and ``storm_egress`` still ends each storm 64 cells short of the
  evictable space.
* The model runs admission's check of a COMMIT on the counters of a branch
  when the branch reaches the COMMIT. Pops and releases that are still open
  count both ways, but one that the branch already holds as definite is not
  taken back. Under traffic a check that the design made before such an
  event is therefore judged on a lower need than the design saw, so a COMMIT
  that the design should have refused there may pass unnoticed. The tests
  that raise a lossless promise do so with the egress paused, where the check
  is exact.
* With two classes a lossy arrival inside its reserve always finds room
  beside the audio pool, because a reserve with no room left beside that
  pool would make the reserves and the audio headroom sum past NumCells,
  which the register-side check refuses. ``lossless_promise_small`` and
  ``admit_unit_small`` therefore skip the case of the room rule.
* The top-level testbench builds at the formal size from
  ``dv/tb/tb_small.f``, and only ``lossless_promise`` runs there. The other
  tests keep the queue and class numbers of the full size.
* The scheduler checks are bounded, not exact. The choice of the next queue is
  not predicted, only the rules above and the measured shares.
* High-water marks, and occupancies read in traffic, are checked against
  windows, not exact values.
* The ``audio_latency_<rate>`` tests and ``audio_latency_10g_unshaped`` send
  their audio packets (two, eight or 16) at random points of the jumbo stream,
  so each figure is the worst of those arrivals and not of every phase of a
  jumbo. ``audio_latency_sweep_10g`` steps the arrival over a whole jumbo
  period at 10 Gb/s, one cycle at a time only within 64 cycles of the last
  beat of the jumbo ahead, and the two ``audio_behind`` tests search for the
  worst phase at 100 Mb/s. No test steps the phase at 2.5 Gb/s.
* The Clock and reset section of the specification lets ``s_axis_tready`` be
  low in the first cycle after a reset. The design raises it in the second
  cycle, so the first beat is taken one cycle later than the port allows. The
  test takes the beat when it comes, within 16 cycles.
* A length-error discard cannot be made to end inside the run of a later
  arrival from the ports, because that arrival's first beat follows the
  discarded packet's last. ``pushout_release_discard`` puts the discard in the
  cycles just before the arrival, from no gap to three idle cycles.

* The ports show neither the cycle of an error event nor the cycle in which
  a W1C takes effect. ``error_clear_race`` measures both from ``irq``, which is
  registered from the ERROR bits, so its rise after the event and its fall
  after the clear lag by the same number of cycles. The test then places the
  clear from three cycles before the event to three after it. In this design a
  refused COMMIT sets its bit three cycles after its access phase, and the
  earliest clear that the APB allows behind it takes effect later, so the same
  cycle cannot be reached for COMMIT_REFUSED at the ports, and only later
  clears are checked. The register unit testbench covers the same cycle for
  the other two bits at its own ports, with ``irq`` held high.
* The occupancy change behind a ``pause_tx`` edge is not seen at the ports
  either, and the Registers section lets a read include or exclude a change in
  a cycle of its access phase. ``pause_tx_timing`` reads CLASS_OCCUPANCY and
  PAUSE at every offset from the edge and finds the first offset at which each
  shows the new level. The register unit takes both from the same cycle of the
  access phase (a probe of the unit testbench showed this, and the
  specification leaves that cycle free), so the two offsets give the edge to
  the cycle. We read "one cycle after the occupancy change" for a registered
  ``pause_tx`` as the cycle after the first one that holds the new occupancy,
  which is two cycles after the cycle of the event that changes it, and the
  test checks that reading.
* Refused pops are not seen at the ports, so the refusal term of the Progress
  bound cannot be counted. ``storm_refused_pops`` checks that the wide queue
  waits past its bound without refusals, which shows that the storm refused
  it, and that after the last slack of the storm it waits no more than one
  round of the narrow queue, because a refused pop keeps its positive deficit.
* The ports do not show the deficits, so ``quanta_lower_backlog`` finds from
  the egress order when every deficit is within its new quantum. A member that
  loses the turn while a packet of it is linked has a deficit of zero or less.
  A member that sends more than 16,384 bytes in one run while the other
  members of its level stay linked shows that they were all credited from zero
  or less, because no quantum of the test, and so no deficit, is larger. From
  either point on a deficit stays within its quantum. The progress checkers
  read the deficits themselves and apply the bounds from an earlier decision.
* The link limit is checked by a read of ENQ whose access phase is the cycle
  after the limit, so the link must fall in the cycles before it. Each good
  packet of ``link_error_burst`` and ``link_error_train`` gets its own read at
  that cycle, and the read must also count every earlier packet of the queue
  whose limit has passed and none whose last beat came after the read. The
  limit is ``24 + 5 e`` cycles, with ``e`` counted over the packets of the
  epoch in arrival order, so a train also counts the tail of the one before.
  In a train two limits can fall closer than one read, and the later read
  then comes up to five cycles past its cycle. That link is still bounded,
  only less tightly, and the test reports how many reads were late. The
  trains include video arrivals, and the test fails if the model gives any
  of them a run, because the limit holds only while no run is under way.
* The decision window across refused pops is checked without the number of
  refusals, which the ports do not show. ``refused_pop_decision`` bounds it
  from the Scheduling rules instead. A pop can be refused only while a slack
  may be open, which we take from one cycle before the first beat of a video
  arrival to 16 cycles after its decision window plus two cycles for each
  victim. A refused queue sits out until a pop is accepted, and a video queue
  is never refused, so while a video packet linked before the request is
  waiting, each queue below video is refused at most once before the
  decision. The test therefore allows 5 cycles for every queue of an unpaused
  class below video that still holds a packet, and none outside the slack
  windows. The decision itself is not seen either, so the test checks the
  sum of the two limits of the row, 16 cycles from the request to the first
  beat, with the request taken at the latest cycle that the egress allows. A
  packet presented right behind the last beat of the one before it is not
  checked, nor one with no class certainly eligible at its request, or with
  no video packet certainly linked there while a slack may be open. The test
  reports how many it skipped. Every decision, checked or not, moves the
  model's DWRR deficits of the classes and queues. At each one the model
  credits the members linked and unpaused from the request to the first beat
  until the chosen class and queue turn positive, and the window gains the
  larger of the two levels' credits, as the row's credit cycles. Credit given
  before the request, a member linked later than we can be sure of, and a
  deficit above zero after reset (which the specification leaves open) all
  make the true count smaller, so the model's count is an upper bound. Credit
  that a refused pop starts anew among the members it leaves is not counted. It reads the queue manager's refusals from the queue
  monitor only to fail when a storm refused none.
* In ``commit_held_link`` the ports do not show which decisions a COMMIT
  held. Every packet is read at the limit of a held decision, and the streams
  with a second COMMIT at the limit of two, which the model's windows show
  that some of their packets may have needed.
* The register unit testbench starts a counter a few counts below 2^32 by
  forcing the two halves of its register, as it does for the carry and the
  40-bit wrap. The ports need 2^32 events, about 1.4 billion cycles with the
  three drop sources together, which is far longer than a CI run allows.

Checkers under Verilator
------------------------

Verilator 5.052 evaluates ``$past``, ``$stable``, ``$rose`` and ``$fell`` of a
signal declared inside a generate loop on that signal's copy in the first
iteration, whichever iteration the assertion sits in. We compared each form
with an explicit flop in a small module on both simulators. The simulator got
every form right. Verilator got the other forms right, which are these
functions of a signal declared outside the loop and indexed by the genvar (also
part-selects and nested loops), of a signal declared in a generate ``if``, and
in a checker bound into module instances that sit in a generate loop. Plain
reads of loop signals are right too. Verilator refuses to build these
functions of an element of an unpacked array, inside a loop or not.

So a checker never applies a sampled-value function to a signal declared in a
generate loop. It keeps a flop of the previous value instead, reset with the
design's reset, and compares against it. Every checker in ``dv/sva`` and the
concurrent twins of the proof properties, with the views and ghost models they
include, were read for these functions. Only the splice source hold check of
``utm_bufmgr_sva`` (a source keeps a waiting request unchanged) has the
affected form, and it has kept flops (``span_q``, ``waiting_q``) since it was
written. All other uses take signals declared outside any loop, so no
assertion needed rewriting.

The hold check sees a waiting request only while the buffer manager's splice
queue of that source is full. A probe that counted the cycles in which a splice
request was valid and not ready found none in 35 of the top-level tests, run on
the simulator, and the others were not probed. The release queue cannot
fill at the top level at all, because dequeue reads one beat a cycle and a
packet has at least four beats, so releases come at least four cycles apart,
while the buffer manager takes a waiting release within four cycles (two other
sources ahead of it and one chain write, which the ingress makes at most once
in eight cycles).

The splice case of the queue manager's unit testbench (``qmgr_unit`` and
``qmgr_unit_small``) fills every splice queue on purpose. Each source offers
its chains back to back, first alone and then all three together, while the
testbench's writer makes a chain write in every cycle for 20 cycles, which
keeps the free list from taking any splice. Two more bursts of all three run
with no chain writes and with chain writes in half the cycles. The test fails
unless each source waited at its full queue for at least four cycles in a row
and all three waited together for at least four cycles, and the model checks
that every chain returns to the free list exactly once. At the unit level the
testbench drives the three sources itself, so the hold check there watches the
testbench. The hold checks in the ingress, dequeue and pushout checkers are
still shown to work only on a fault that floods a splice queue.

The runs are listed below, together with the splice pick bound (the pick and
the last grant name one of the three sources), which came with the buffer
manager's fix for the elaboration warnings, and the bound of the splice queues.
The faults are deliberate test bugs, each applied to a copy of ``rtl/`` and run
with ``tools/run_tests.py --rtl``. Verilator stops at the first failing
assertion, so where another one failed first its model was run again with
``+verilator+error+limit+100000``.

.. table:: Deliberate faults against the buffer manager's checks

   ==================  =====================================  ===========================  =====================  =====================
   Check               Fault                                  Test                         Simulator              Verilator
   ==================  =====================================  ===========================  =====================  =====================
   Splice source hold  ``utm_pushout.sv``, a splice pushed    top_smoke                    fires on source 2 at   fires on source 2 at
                       every cycle (``splice_push = 1'b1``)                                each dropped request,  each dropped request,
                                                                                           after other checks     after other checks
   Splice pick bound   ``utm_bufmgr.sv``, ``last_grant <=     top_pushout_release_discard  fires, the first       fires, the first
                       grant + 1'b1``                                                      check to fail          check to fail
   Splice queue bound  ``utm_bufmgr.sv``, a full queue still  qmgr_unit, qmgr_unit_small   fires on sources 0, 1  fires on source 0,
                       ready (``source_ready[s] = rst_n``)                                 and 2 in the splice    the first check to
                                                                                           case                   fail
   ==================  =====================================  ===========================  =====================  =====================

In the pushout run the simulator also fires in earlier cycles, because the
flooded entries of the pushout's splice queue hold unknown values there.
Faults that flood the release source (a release offered on every beat read)
and the discard source (a discard on every beat written) were tried as well.
Only the simulator fired on them, and only on those unknown values, never on a
changed request, so they are not in the table.

Before the splice case, ``qmgr_unit_small`` passed with the splice queue fault,
and ``qmgr_unit`` caught it only on the pushout queue, which its random traffic
fills now and then. A copy of the unit testbench whose pushout source drops its
waiting request in the splice case fires the hold check on source 2 as the
first failure on both simulators.

Formal proofs
-------------

``make formal`` runs SymbiYosys at the formal size (``UTM_SMALL``: 16 cells,
four queues, two classes, packets of 64 to 512 bytes). The harness
``dv/formal/utm_formal_top.sv`` wires the units as ``utm_top`` does, without
the registers and the data buffer, and takes a free configuration that COMMIT
would accept and that stays fixed for the run. Each property group swaps the
units outside its proof for free stand-ins that keep only their interface
rules. Ghost models follow the interface events: the owner of every cell, the
packet list of every queue, the packets on their way to the port, the pending
arrival and its pushout run, and the decisions that every class and every
queue has waited through. The properties compare the design with them. The
same properties, on the same ghost models, are concurrent assertions in
``dv/sva/utm_formal_props_sva.sv``, which the top-level testbench binds into
``utm_top`` in every test. One of them, that every taken cell is in a live
packet, is an immediate assertion there that walks the cell map once at each
clock edge, on the values from before the edge, because a walk of 2,048 cells
at every change of the map took a large share of each simulation. For the same
reason the ghost models update only the cell or packet an event names, the
per-queue rules of the queue manager and scheduler checkers are each one
assertion over a vector of every queue, and each statistics counter has one
assertion on registers of the last cycle.

Every task of a property file is a make target of its own
(``formal-<group>-<task>``). ``make formal`` runs them side by side on
``FORMAL_JOBS`` cores, the longest first, and prints one line per task: its
result, its depth, its wall seconds and the processor seconds of sby and its
engines, which is about the wall time of the task on a quiet core. A task that
fails, times out or is left undecided fails the target unless
``dv/formal/known_issues.list`` names it with that outcome (see Tests,
coverage, proofs and mutants in the README). A call of sby that outlives its
task's own timeout by a minute is killed and fails the target in any case. The
timeout is 1,800 seconds for every task but ``fit_counts`` (840), well above
the longest task on a core of its own, so that it stays a backstop on two cores.
Each group has
reach tasks that assert that the events its proofs are about never happen.
They must fail within their depth, which shows that the depth reaches those
events.

Queue manager stand-in
~~~~~~~~~~~~~~~~~~~~~~

The fit tasks ``fit_unfit`` and ``fit_counts`` are about admission and pushout,
so we take the queue manager, its descriptor RAM and its write buffer out of
their cone. ``dv/formal/utm_env_lists.sv`` stands in for ``utm_qmgr``. It keeps
each queue as its packet count, its cell count and its head and tail packets
(first cell and length). The packets between the two ends are not kept. When a
removal leaves two or more packets, the new end packet is free, within what the
counts allow, since every packet holds one to four cells. The stand-in follows
the rules below, with the grant among the requests left free where the queue
manager has a choice.

.. table:: Rules of the queue manager stand-in

   ==================  ======================================================================
   Event               Rule
   ==================  ======================================================================
   Grant               At most one link, pop or unlink a cycle. A link waits while its
                       class is held or its queue is in a descriptor cycle that will
                       shrink it. A pop waits for the walk guard and for a pop of its
                       queue in its descriptor cycle. An unlink is taken at once unless
                       an unlink of its queue is in its descriptor cycle.
   Descriptor cycle    The cycle after a pop or unlink is taken. A pop is accepted when
                       its queue holds a packet and, under the pop slack of a run, its
                       head's cells fit the slack less the cells of a limited pop
                       accepted in the cycle before (class as in the descriptor cycle).
                       An unlink is accepted when its queue holds a packet, the named
                       victim is the tail and confirm is high.
   Queue registers     A link adds one packet and its cells at once and becomes the tail,
                       and the head of an empty queue. An accepted pop or unlink removes
                       the head or the tail and its cells at the end of its descriptor
                       cycle. A queue left with one packet has it at both ends, and an
                       emptied queue keeps its end registers until the next link.
   Outcomes            The strobes of a pop or unlink come in the cycle after its
                       descriptor cycle, and a link's in the cycle after its grant, with
                       the queue, cells, first cell, length and class as they stood then.
   ==================  ======================================================================

The rules are written once, in ``dv/formal/utm_qmgr_rules.sv``. From the
published queue registers and the requests of a cycle it gives the grants
allowed, the descriptor cycle, the queue registers of the next cycle with the
end packets that it leaves unknown, the shape of every queue and the outcomes
of the next cycle. The shape asks for legal end packets and one to four cells
for every packet between them. Admission publishes a slack that does not yet
hold the limited pop accepted in the cycle before, so the block keeps its own
copy of that pop, as the queue manager does. The slack is sign-extended before
the compare because ``order_rules`` leaves it free, and a negative slack must
refuse every limited pop. The stand-in ``dv/formal/utm_env_lists.sv``
takes its registers and outcomes from this block and picks a free end packet
where it is unknown, assuming the shape of that queue in the next cycle. The
checker ``dv/formal/utm_ghost_lists.sv`` instantiates the same block on
``utm_qmgr``, compares the next cycle's registers and outcomes with its
prediction and asserts the shape. What the fit tasks assume is therefore
exactly what ``order_rules`` proves. Because the checker looks one cycle ahead
from whatever state the queue manager is in, any run of the queue manager that
it accepts is also a run of the stand-in, except for the last cell of a
handed-off packet and the packets being written and read, which no unit of
the fit tasks reads. The same check is the concurrent
assertion ``order_list_rules`` in the bound twins,
so every simulated test checks the rules on the whole design. ``order_rules``
is bounded at 16 steps, so the fit tasks hold for the real queue manager only
to that depth and as far as the simulated tests go.

``order_rules`` does not reach the two pop slack terms of the rules. Its
harness holds the queue-to-class map steady and pops one packet at a time, so
no class moves between a grant and its check and no limited pop is checked
right behind another. With the class taken at the grant and without the
own-pop term, the block still passed the task to 16 steps on the queue
manager. Both terms are checked by directed steps of ``qmgr_unit``. The rule
twin of the top-level tests sees the class term only on a pop of the last
queue granted in the map walk's last cycle, and never the own-pop term.

An unbounded proof of the rules needs the packet lists that the descriptor
RAM and its write queue hold, because a pop takes the new head and its length
from there. We tried k-induction of ``order_list_rules`` on the queue manager
alone, in the harness of ``order_count`` below with two more rules of the
writer (a link never names the first cell of a queued packet, and its cells
must be free), with the rule check itself as an immediate lemma and lemmas
taken one at a time from the induction counterexamples:

* the harness's requests in flight are the queue manager's descriptor cycle
  and outcome strobes,
* the checker's descriptor cycle is the queue manager's, and the descriptor it
  reads is the RAM under the queued writes at its first cell,
* the write queue holds at most four entries behind its read pointer,
* the queued packets and their cells add up to what the harness counts from
  the links and strobes,
* every queued packet has a rank in its queue, the head rank 0 and the tail
  the last, its next and prev descriptors name its neighbours with their
  lengths, and its queue's cells are the sum of its packets' cells.

The first counterexamples were states that no run reaches, a pop still in
flight with no pop waiting and a queue holding 31 cells. With the last lemma
the base case passes, but the induction step at depth 1 gave no answer within
20 minutes with either yices or bitwuzla, and abc pdr was stopped after eight
minutes at its third frame. The rules therefore stay bounded, and the harness
keeps only what ``order_count`` needs. The lemmas are in the history of the
harness for a later attempt.

Packet count
~~~~~~~~~~~~

``order_count`` proves the packet count and the non-empty flag of every queue
without a bound, on the queue manager alone. The harness
``dv/formal/utm_formal_qmgr.sv`` drives ``utm_qmgr`` with free links, pops,
unlinks, map, link holds, pop slack and walk guard, and keeps only the rules
of the units around it:

* one pop and one unlink in flight at a time, as the scheduler and pushout
  issue them,
* links of legal length only,
* no link while 16 packets are held.

A held packet is one in a queue or in its handoff or eviction strobe, and the
harness counts them from the link and outcome strobes. Every held packet keeps
a first cell of its own, so the real units never link a 17th. The packet count
is five bits wide, and a queue that passed 31 packets would wrap it to zero
with the flag still set. The induction therefore needs the lemma
``lemma_held``: the queue counts plus the two strobes equal the harness's
count of held packets, which never exceeds 16. With it, smtbmc k-induction
closes at depth 4 in about 5 processor seconds. It fails at depth 3, and
without the lemma the induction step (at depth 6) links a 32nd packet into a
queue, whose count wraps to zero with the flag set. On a copy of the queue
manager whose flag stays set after the last pop, the induction step fails and
bmc3 on the same harness finds the fault at step 6. ``order_reach_count``
fills one queue with 16 packets, which the harness reaches at step 30, so its
limit on held packets still lets one queue hold a packet in every cell. Like
the lemma, it sits in the harness only. It has no cover in the bound twins,
because ``make coverage`` fails on a cover point that no test hits, and no
test was written to fill one queue with a packet in every cell.

The lemma counts packets, not cells. We did not run the lemma in cells (no
queue holds more packets than cells, and the cells of all queues with the free
cells stay within 16) on its own, because it cannot be inductive on the queue
manager alone. A pop subtracts the head's cells, and the next head's length
comes from the descriptor RAM, which the induction step may start with any
contents. The cell form needs the lists in the RAM as well, as the lemmas of
the rules induction above state, and with them the induction did not close.

Fit tasks
~~~~~~~~~

The requirement that an arrival which cannot fit evicts nothing is split into
three proofs, each with a small cone, and a bounded check of the whole. The
decision proof shows that admission refuses a pushout arrival exactly when its
own counters say that the free space F and the evictable space E(c) together
are less than the arrival's need s. The run proof shows that pushout confirms
an unlink only while a run stands, so a refused arrival evicts nothing. The
counts proof is to show that the counters the decision reads are the ghost
sums they stand for.

``fit_decide`` proves admission alone, in ``dv/formal/utm_fit_admit_top.sv``.
Every unit it talks to is a free stand-in: requests of one to four cells held
until taken, links, pops and queue cell counts of any size, release and
discard credits of any class, and pushout victims of the classes admission
gave it, only while a run stands, with done only on a victim. In the cycle
after a pushout arrival's decision, the task checks that the run starts or the
arrival is answered, never both, and that the arrival is admitted or its run
started exactly when F + E(c) - s is not negative, computed with the ghost
package's formulas from admission's pools, occupancies and in-flight counts
in the decision cycle. A refused arrival has started no run. The speculative
unlink of the decision cycle is confirmed only by a start, so it is refused
too. The victim classes in the decision and the run are the lossy classes
below the arrival. For example, with two cells free, a lossy class below
holding three cells over its reserve, none of them in flight, and a four-cell
arrival with no reserve left, F + E(c) is five and s is four, so the run
starts. With one cell over the reserve in place of three, F + E(c) is three
and the arrival is refused at once.

The stand-ins keep the counters within the buffer and their redundant copies in
agreement: O - R, O - R - H, I - R, the late copy of I, the claims and what
each class keeps, and T as the sum of O. Those are assumptions here, because a
free walk step or credit could otherwise wrap one copy and not another. The
same relations are lemmas of ``fit_counts``.

The induction of ``fit_decide`` needs lemmas on admission's registers. Proved
together in one induction of depth three they gave no answer in four minutes.
We therefore prove them in a chain of tasks. Each task assumes only what the
tasks before it prove, so the chain is sound.

.. table:: Chain of the decision proof

   ==================  =======================================================
   Task                Proves, assuming what the tasks above it prove
   ==================  =======================================================
   fit_decide_state    The pools are ones that COMMIT accepts, the one-hot and
                       pushout copies of the map agree with it, the request
                       under decision has the map's class and a legal size,
                       the control state agrees with the stand-ins, and the
                       counter enables agree with the state
   fit_decide_sums     In the decision cycle: F, s, the total check, and the
                       three parts of the reach, which are F + E(c) with the
                       late copy of I of the accept cycle, the links and pops
                       that the late copy had not yet seen, and the strobes of
                       the accept cycle
   fit_decide_margin   The reach and its four folds add up to F + E(c) with I
                       of the decision cycle
   fit_decide          The properties above
   ==================  =======================================================

``fit_run`` proves pushout alone, in ``dv/formal/utm_fit_pushout_top.sv``.
Admission's stand-in takes a request in an idle cycle, decides it in the next,
and in the cycle after that either starts a run with any positive shortfall or
answers. It gives pushout any victim classes and class figures O - R, which
change only between requests. The one exception is a credited victim, which
leaves its class at once. The queue manager's stand-in takes an unlink at any
time, reads confirm in the descriptor cycle and accepts a confirmed unlink at
its choice, and its queue registers are free. The task proves that pushout
offers an unlink only in a decision cycle or a run, confirms one only while a
run stands, confirms and credits only victims of the classes it was given, and
ends a run only with a credited victim. The run ends with the victim that
meets the shortfall counted from the start, where every victim counts
min(cells, max(O - R, 0)) of its class, and with no victim before it.
Four lemmas on pushout's registers against the stand-ins (its control state,
the victim in flight, the candidate and the shortfall) close the induction at
depth three.

On a copy of pushout whose confirm was always high, ``fit_run`` was no longer
proved: its induction step failed on ``fit_run_confirm_in_run``. On a copy of
admission that started a run whenever an arrival did not fit the free space,
``fit_decide`` failed the same way on ``fit_decide_exact``. These copies were
deliberate test bugs for this check and are not in the mutant table.

``fit_decide_reach`` and ``fit_run_reach`` show that the stand-ins allow the
events the proofs are about. The first reaches a refusal for want of room and
a run start, the second a run that ends on its second victim and a speculative
unlink that goes unconfirmed.

The three compose as follows. An arrival whose F + E(c) is less than s is
refused by ``fit_decide`` and starts no run. By ``fit_run`` pushout confirms
no unlink without a run, the speculative one included, and the queue manager
takes no unconfirmed unlink, a rule of its stand-in that ``order_rules``
proves on the queue manager to 16 steps. So nothing is evicted for it. ``fit_decide`` assumes pushout's side of the interface, which
``fit_run`` proves, and the counter relations, which ``fit_counts`` is to
prove. ``fit_run`` assumes that admission holds its class figures and map
still from the accept cycle to the answer, except for victims. No task proves
that rule on admission. The simulated tests check the decision cycle's part
of it (``a_decide_view_still``).

``fit_counts`` runs admission and pushout against the packet source, the
queue manager stand-in and the free scheduler and dequeue stand-ins. It asserts
that the counters stay within the buffer, that every class's occupancy and
in-flight count equal the ghost sums of the cells its packets hold, and that
the redundant copies agree, as a k-induction of depth one with lemmas on the
run and the stand-ins. The lemmas are harness-only immediate assertions named
``lemma_*`` that read unit registers, so they have no concurrent twin. We took
new lemmas from the counterexamples of its induction step one at a time:

* the candidate's O - R equals admission's, less a credited victim of the same
  class, and a victim that the queue manager will take or has taken has its
  O - R after the victim and its gain from admission's figure while a decision
  or run stands (a refused victim may come from an empty queue, so its figures
  are free),
* the victim select is one-hot,
* the charge and credit enables of the counters are split by the state in
  which admission sets them,
* a pop in its descriptor cycle was granted past the two queues that the map
  walk guarded in the cycle before, and the walk moves a queue only in a step
  after the first or in the settle cycle.

The lemmas on admission's state cover the two states in which it checks a
COMMIT (Check and Verdict). There, as during the map walk, no admitted packet
is left to link or discard and no arrival waits.

Before the last of these the step found a state that no run reaches, a pop
outcome whose class differed from the map after the walk moved its queue in
the pop's descriptor cycle, and the task ended undecided after about 15
seconds. With it the step gave no answer within the limit of 840 seconds. At
depth two, before the enable lemmas, the step gave no answer in ten minutes.
In a diagnostic run of depth two (not a proof, because it assumes the counter
relations in the cycle it checks), the lemmas other than the counter relations
were inductive given those relations. The bound of the counts depends on the whole fit rule, because a run admits its
arrival only once the shortfall is met. Other engines were tried on the same
task with the same lemmas, and none gave an answer within the 840 seconds:
``abc pdr``, and the same induction on bitwuzla or on boolector in place of
yices.
The task is a known issue.

``fit_unfit`` checks the whole rule on the whole harness against the queue
manager stand-in, bounded at 22 steps. A deeper bound was not tried.
``fit_reach`` reaches its refusal and admission only at step 27, so
``fit_unfit`` does not reach a refusal after a run. ``fit_keeps`` and
``fit_start`` check the same rule from the side of the run on the real queue
manager.

Progress
~~~~~~~~

The queue bound of the Progress bound section in the Interface specification is
checked as written, refusal term included. For every backlogged queue the
progress ghost counts the decisions of its class that went to other queues,
and ``progress_queue`` fails when the count reaches N(q) plus S(q) for each
refused pop of that queue in the wait, computed each cycle from the map and
the quanta. A refused pop is no decision and does not add to the count, but
the count goes on through it and the ghost counts the refusal beside it. With
the two queues of class 0 at a quantum of 64 bytes N is 10, and at 2,048 bytes
it is 65, with one and 32 more for each refusal. A pop of a backlogged queue is
refused when its head does not fit the pop slack of a pushout run, and the
scheduler then keeps that queue out of the decisions until a pop is accepted,
so the other queues may be credited once while it is out. That round is what
the refusal term pays for.

The bounds hold from the first decision at which every deficit is within its
quantum, after the quanta or the map last changed. Until then a deficit kept
across the change may exceed its new quantum, and its member keeps the turn
while the deficit stays positive. So the ghost clears every wait when the map
or a class or queue quantum changes, and counts again only from the first
decision at which every class and queue deficit is at most its quantum. In the
cycle of the change the waits still hold counts made under the old map or
quanta, so no bound is checked in that cycle. The class waits also restart when
any other class setting changes, because the class bounds hold only for one
shaping of audio over the whole wait. The first cycle after a reset is not
taken for a change. A member left idle above a lowered quantum keeps the bounds
off until it has sent again. The ghost reads the deficits from the scheduler's
registers. ``utm_sched_sva`` checks every deficit against the Scheduling rules
in every cycle of every top-level test, and in the induction proofs
``lemma_deficit_range`` shows every queue deficit within its quantum, so a
fault that left a deficit above its quantum would fail there rather than turn
the bounds off. ``map_commit_backlog`` and ``quanta_lower_backlog`` change the
map and lower the quanta while queues are backlogged and the egress runs, and
run on until the bounds apply again.

The ghost's refusal count is five bits wide. At the 31st refusal of a wait it
saturates and the bound is lifted for the rest of that wait. The count is
cleared by the reset in the first cycle and grows by at most one a cycle, so a
bounded task of 32 steps or fewer sees at most 30 refusals, and every wait
within its depth is checked against its full bound. The induction of
``progress_queue_64`` and ``progress_queue_2048`` covers waits of any length,
and there a wait through 31 or more refusals is not checked, which is a limit
of those two proofs. We also tried a sum of S(q) at each refusal as wide as the
bound, which is lifted only after 170 refusals or more. On the ghost of that
time it made ``progress_queue_64`` take 92 processor seconds instead of 35 and
``progress_queue_2048`` 244 instead of 81, with ``progress_bound_queue`` about
the same (679), so the count was kept.

``progress_queue_64`` and ``progress_queue_2048`` prove the bound without a
depth limit by k-induction, with every queue quantum at that value and the
scheduler running against a free stand-in of the queue manager, which may
refuse any pop that an open pop slack limits. The induction needs seven lemmas:

* every deficit stays between 1 - 512 and its quantum,
* a pop in flight belongs to a positive queue of the chosen class with a legal
  length, and the stand-in answers for the queue the scheduler chose,
* a refused queue keeps a positive deficit while it sits out, and its count
  leaves room for one more round of the other queues,
* the registered picks are positive queues of their class once the settle
  time after a pop outcome has run down,
* the stand-in's head packets have legal lengths,
* a queue's count plus what it may still have to wait stays within its bound,
* the scheduler's own copies (the signs of the deficits, the one-hot selects
  and the debited deficit formed before the outcome) agree with the values
  they stand for.

The lemmas read the scheduler's registers and the stand-in, so they live in
the harness only and have no concurrent twin. Before refused pops were
counted, the same induction with the quanta left free gave no answer in 25
minutes, and it failed, as it must, on a copy of the scheduler with one
queue's debit removed. Neither run was repeated with the present ghost.
``progress_reach_queue`` reaches a count equal to the bound, so the check is
not looser than the formula.

``progress_bound_queue`` checks the same queue bound with the real queue
manager and its pop slack. It is bounded at 31 steps, because bmc3 on
CaDiCaL did not finish the 32nd step within the limit of 840 seconds that
tasks had then. At 31 steps it took 394 processor seconds in the run of the
table below.

``progress_bound_class`` checks, with audio shaped, that class 0 waits at most
three decisions and audio at most one, to 32 steps, each plus the refusal term
of its class. A class wait goes on through an open pop slack and the pops it
refuses, and ends only when the class is chosen or stops being eligible. At
each refused pop of the class the ghost adds one decision to its refusal term
if the class is strict and S(c) if it is not, where S(c) is the sum of
``ceil(Q_j / 64)`` over the other classes that are not strict. At the formal
size audio is the only other class and it is strict, so S(0) is zero and class
0 gains one decision per refusal only when it is strict itself. Because the
bound of class 0 counts audio as the only other class, the checker asks it only
at the formal size, and the concurrent twin in the full-size top-level tests
checks the audio bound alone. No pop of audio is limited by a pop slack,
because a slack limits only the classes below the arrival's. Audio regains a
64-byte decision every 256 cycles of a wait, so class 0 is also owed one more
decision for every 256 cycles it waits, which no bounded task reaches. The
class wait saturates at 63 decisions and its cycle count at 1,023, far past the
depth. The refusal term is summed in a width as wide as the queue bound, and a
saturated cycle count or refusal term lifts the bound.

``progress_reach_class`` shows that the depth of ``progress_bound_class``
reaches such waits. It fails when, with audio shaped, class 0 is in a wait in
which a decision of audio was counted after a refused pop of class 0. In its
trace a pop of class 0 is refused in a pushout slack and the next decision,
an audio packet, is counted in the same wait. This reach has no concurrent
twin. The ghost counts class waits only while the port is unshaped and TREADY
stays high, and a cover of such a wait of any class through a refused pop was
hit by neither ``video_storm_share`` nor ``storm_refused_pops`` under
Verilator. A cover point that no test hits fails ``make coverage``, and the
whole list was not run with it, so it was left out.

Proof results
~~~~~~~~~~~~~

The table gives each task's depth, result and processor seconds from the
``make formal`` of the six-core run of ``.ci/run``, while a second run held the
other two cores of the machine. It took 842 seconds of wall time, set by
``fit_counts``, which runs to its limit of 840 seconds with no answer and is
named in ``dv/formal/known_issues.list``. Every other task passed or, for a
reach task, failed at the step it must. A task that does not end on its own
gets no processor figure.

Four tasks run bmc3 on another solver than the default: the cell offer and
returned-cell reach tasks and the queue bound on CaDiCaL, and the class bound
on Glucose. Run side by side at the same load on the ghost cell model of the
time, the cell offer, the returned-cell reach and the class bound took 126,
141 and 243 processor seconds on the earlier solvers, and 68, 71 and 100 on
the new ones, at the same depth and with the same result. The cell tasks
became slower when the ghost cell model changed to updates of single cells
(``cells_one_packet`` took 112 processor seconds before and 180 after, side
by side), which the faster simulation of the model more than repays.

.. table:: Proof tasks of ``make formal``

   ====================  ========================================  ===========  =====  ==================  =========
   Task                  Properties                                Mode         Depth  Result              Processor
                                                                                                           seconds
   ====================  ========================================  ===========  =====  ==================  =========
   cells_offer           An offered cell is free                   BMC          27     pass                69
   cells_one_packet      Every used cell is in one live packet     BMC          19     pass                157
   cells_events          Opens, chains, links, handoffs,           BMC          16     pass                204
                         evictions, releases and splices name
                         whole packets in the right state
   cells_ingress         All 13 cell checks with the real ingress  BMC          16     pass                42
   cells_reach           A link, a discard, a release and an       reach        14     reached at step 13  10
                         eviction splice
   cells_reach_recycle   A returned cell taken again               reach        30     reached at step 28  68
   order_queues          Counts, heads, tails and cells of every   BMC          16     pass                506
                         queue, pops at the head, evictions at
                         the tail
   order_rules           The rules of the queue manager stand-in   BMC          16     pass                193
                         on the queue manager
   order_count           Packet count and non-empty flag of every  k-induction  none   pass                7
                         queue, on the queue manager alone, with
                         ``lemma_held``
   order_egress          Packets leave whole, in handoff order,    BMC          24     pass                22
                         with their TKEEP
   order_egress_user     Queue and class on the first beat         BMC          28     pass                17
   order_reach_queues    A pop and an eviction of a queue of two   reach        16     reached at step 15  9
                         packets
   order_reach_egress    A pop of a queue of two packets and a     reach        25     reached at step 24  23
                         packet out
   order_reach_count     A queue of 16 packets, on the queue       reach        31     reached at step 30  10
                         manager alone
   order_reach_rules     A pop accepted right behind an accepted   reach        16     reached at step 13  9
                         unlink of its queue
   pushout_classes       Runs only for pushout arrivals, unlinks   BMC          42     pass                31
                         only in a run, victims of lower lossy
                         classes
   pushout_apart         Victims neither written nor read, and     BMC          26     pass                33
                         the tail of their queue
   pushout_reach         An eviction                               reach        24     reached at step 23  22
   fit_decide_state      Admission's pools, map copies, control    k-induction  none   pass                3
                         state and counter enables
   fit_decide_sums       F, s, the total check and the parts of    k-induction  none   pass                5
                         the reach in the decision cycle
   fit_decide_margin     The reach and its folds add up to         k-induction  none   pass                4
                         F + E(c)
   fit_decide            Refused exactly when F + E(c) < s, no     k-induction  none   pass                10
                         run for a refusal, victim classes,
                         admission alone
   fit_decide_reach      A refusal for want of room and a run      reach        24     reached at step 22  25
                         start
   fit_run               Unlinks only for a request, confirmed     k-induction  none   pass                2
                         only in a run, lower victims, the run
                         ends on the victim that meets the
                         shortfall, pushout alone
   fit_run_reach         A run ending on its second victim and an  reach        16     reached at step 12  2
                         unconfirmed speculative unlink
   fit_counts            Counters within the buffer and equal to   k-induction  none   no answer           \-
                         the ghost sums, against the stand-in,
                         with the lemmas
   fit_unfit             An arrival that cannot fit is refused,    BMC          22     pass                178
                         against the stand-in
   fit_keeps             A refused arrival evicts nothing,         BMC          38     pass                15
                         evictions only for an arrival
   fit_start             A run starts only when the arrival fits   BMC          23     pass                112
                         with evictions
   fit_reach             A refusal and an admission after a run    reach        28     reached at step 27  41
   progress_queue_64     Queue bound with refusals, every queue    k-induction  none   pass                32
                         quantum 64 bytes (N = 10)
   progress_queue_2048   Queue bound with refusals, every queue    k-induction  none   pass                64
                         quantum 2,048 bytes (N = 65)
   progress_reach_queue  A queue waits its whole bound             reach        24     reached at step 15  34
   progress_bound_queue  Queue bound with refusals, with the real  BMC          31     pass                691
                         queue manager
   progress_bound_class  Class 0 within 3 decisions, audio within  BMC          32     pass                98
                         1, each with its refusal term, through
                         refused pops, with the queue manager
   progress_reach        Waits of class 0 and of audio             reach        30     reached at step 20  18
   progress_reach_class  A wait of class 0 through a refused pop,  reach        32     reached at step 19  18
                         with audio shaped
   ====================  ========================================  ===========  =====  ==================  =========

The processor seconds in the table add up to 2,784, and ``fit_counts`` adds
about 840, so the target needs about 60 processor minutes. On two cores it took
27 minutes of wall time in the two-core run of ``.ci/run``. ``fit_start`` runs
to 23 steps, fewer than the 28 at which ``fit_reach`` sees its events, so its
depth does not show that it reaches a refusal.

Cells and queue order stay bounded. The free list runs through the buffer
manager's link RAM and the packet lists through the queue manager's descriptor
RAM and its write buffer, so an induction would need a lemma for every list
entry in the RAM, and an earlier run of ``abc pdr`` on the bounded cell and
order tasks found no invariant within 15 minutes.

Open questions on the specification
-----------------------------------

* The latency target says "leaves". The tests measure from the last ingress
  beat to the first egress beat presented.
* The Scheduling section does not give the deficits' value after reset. The
  model starts them at zero, the lowest value that keeps its count of credit
  cycles an upper bound.
