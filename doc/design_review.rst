Design review
=============

The plan of the block was reviewed before any RTL was written, by readers who
had no part in it and had only the requirements and the plan. They worked
concrete cases through it and reported the faults they could show. A second
reading of the plan later added four cases (S1 to S4). The admission pipeline
was changed later so that a one-victim pushout run answers in time for a
64-byte arrival every four cycles, and the map walk holds pops of the queue it
moves. That change was read the same way before its RTL, by a reader with no
part in it who had the requirements, the specification and the change, and it
added three cases (P1 to P3). W1 is the fault that the change fixes, found by
the proofs of make formal rather than by a reading. The data buffer was later
pipelined so that it routes at full size, which adds three cycles of read
latency in dequeue. That change was read the same way from its proposal, and no
fault was shown. The scheduler change that counts refused pops in the progress
bound, and keeps the pop outcome off the adders of the deficits and buckets,
was read the same way before its RTL and added R1 to R6. R7 was found in
simulation by ``refused_pop_decision`` rather than by a reading. T1 and T2
restate two rows of the timing relations, one that a reference model could not
follow and one that a directed simulation showed the RTL did not meet. The
change that lets the queue manager take its own limited pop out of the pop
slack (Q1) was read the same way before its RTL. No fault was shown in it, but
the reading found F1, a fault of the tree before it, and the gaps G1 to G5. The
change that keeps room beside the lossless pools for every lossy arrival, and
checks a COMMIT against the cells in use before applying it, was read the same
way before its RTL and added L1 to L6. The amendment that applies a COMMIT's
egress fields after the walk rather than at the check was read the same way
after its RTL had been written, and added L7 and L8. The rewrite of the
Scheduling decision row that counts those cycles was read the same way, from
the specification and from the RTL, and added L9 and L10. The reading of the
RTL also found L11, a fault of the tree before it. The change that mends L11
was read the same way before its RTL and added L12. Two proposals to mend L12
were read the same way. Their readings found L13, a fault of the tree, and
L14 in the proposals, which were therefore not made. The table keeps each case,
the fix that went into the plan and the specification, and the test or run that
covers it. Test names are those of the test list, and a run is named by its
make target.

.. table:: Findings

   ====  ==================================================  ========  =====================================================  ============================================================
   No.   Failing case                                        Severity  Fix                                                    Covered by
   ====  ==================================================  ========  =====================================================  ============================================================
   1     A pop already under way when a pushout decision     serious   Pops of classes below the arrival are checked against  top_pop_at_pushout
         samples E takes the only evictable packet, so the             a slack of F + E - s from the decision until the run
         run frees cells twice or hangs.                               ends. An eviction names its victim and is refused if
                                                                       the victim moved.
   2     A link into the victim queue lands in the cycle of  serious   The queue manager runs one operation per cycle, each   top_pushout_tail_arriving, top_one_packet_queues, qmgr_unit
         an eviction, so the wrong packet is evicted or the            seeing the state the previous one left, and forwards
         new packet's cells leak.                                      its descriptor writes. Links into victim classes wait
                                                                       until the run ends.
   3     A map commit's walk and a packet linking into a     serious   The walk starts only when nothing admitted is still    top_map_rewrite, top_xoff_map_commit
         remapped queue both move that packet's cells, so              being written and no run is active, and it moves a
         one class counter underflows.                                 queue's cells in the cycle it switches the queue.
   4     The next packet is chosen at the last read of the   serious   Dequeue asks when the unsent beats fall to a per-port  top_audio_latency_100m, _2g5, _10g,
         current one, so audio waits for the output FIFO               lookahead register.                                    top_audio_latency_sweep_10g
         and a jumbo, over the latency target.
   5     A blanket hold on lower-class pops during pushout   serious   The hold is replaced by the pop slack of finding 1,    top_video_storm_share
         starves a backlogged class in a video storm.                  and a refused pop keeps its deficits.
   6     F counts cells that do not exist (reserves over     serious   F uses max(O, R + H) for lossless classes, a COMMIT    top_pool_overclaim, top_overclaim, top_registers
         the buffer, a headroom lowered under the                      whose reserves and headrooms exceed the buffer is
         occupancy, a full queue remapped into audio), so              refused, and every admission checks the total.
         the writer waits for cells.
   7     A release credited during a run is seen through     serious   Credits of releases and discards are deferred to the   top_pushout_release_discard (discard just before the run)
         stale E and F, so the loop evicts a packet that               end of the run. Their cells return at once.
         was no longer needed.
   8     DRR that credits one round per cycle needs 143      serious   Deficits may go negative and owed rounds are credited  top_utilization_10g, top_shaper_jumbo, sched_unit
         cycles to reach a jumbo behind a 64-byte quantum,             in the background while the previous packet is sent.
         so 10 Gb/s reaches only 96.7%.
   9     A port bucket debited with the overhead delays      serious   Strict classes may pass the port bucket from minus     top_audio_behind_jumbo_100m
         audio after a jumbo by the overhead bytes, 720                the overhead (narrowed by S4), and the MAC model
         cycles at 100 Mb/s.                                           takes a first beat once the previous data has gone.
   10    A shaper that adds, caps and debits in one cycle    serious   Compare against burst minus rate precomputed, fold     make synth (the scheduler meets the clock; see README)
         takes about 2.5 ns at the slow corner.                        the debit in with a compressor, one carry chain per
                                                                       cycle.
   11    A packet being written whose queue was remapped     serious   Covered by the fix of finding 3.                       top_map_commit_in_run
         links during a run and shrinks F + E, so the run
         hangs.
   12    The headroom budget omitted the beats waiting in    minor     The budget counts the 16-beat FIFO. Holds stop the     top_xoff_map_commit
         the ingress FIFO during an admission hold.                    ingress rather than add cells. H = 320 stands.
   S1    F clamped at zero lets a run start that can never   serious   F stays signed in the fit test, the F + E test and     top_negative_free_space, admit_unit
         make room after a reserve is raised, so the                   the slack, and is clamped only for the dynamic
         ingress hangs.                                                threshold.
   S2    A pop one cycle before a decision is missing from   serious   Pops accepted since E was summed are taken out of E    top_pop_at_pushout, admit_unit
         the registered E, so the run can hang.                        before the decision.
   S3    A request held during a map commit keeps its old    serious   Admission looks the class up in its own active map in  top_map_rewrite, top_xoff_map_commit
         class and corrupts the class counters.                        the cycle it takes the request and returns it.
   S4    Audio misses its latency at 100 Mb/s behind a long  serious   Only classes with the PORT_EARLY bit (audio) pass the  top_audio_behind_control_100m
         network-control packet that was chosen at the                 port bucket from minus the overhead. The bound
         early port threshold.                                         holds for a port burst of zero.
   P1    A run's next victim is offered in the cycle the     serious   The next candidate is registered with its class's      admit_unit (second victim of one class), utm_admit_sva (a run
         one before it is credited, so its class's excess              excess less the victim before it and with the          answers only when its shortfall is gone), top_video_storm (runs
         is read before that credit and the run can end                shortfall left, and the next check uses those.         of two and four victims)
         with the arrival not fitting.
   P2    The speculative first victim is chosen from the     serious   Every event that changes a victim class is held from   top_pushout, top_pushout_tail_arriving, utm_admit_sva (the
         state of the accept cycle, and an event landing at            the accept cycle (links, pops, credits), so the        decision cycle sees the view of the accept cycle)
         the end of that cycle (a link or a release) makes             candidate and the decision see one view.
         it the wrong class.
   P3    A pop of the next victim's queue in the cycle       minor     An unlink is not held off by a pop of its queue in     qmgr_unit, qmgr_unit_small (an unlink right behind a pop of
         before holds that queue, so the victim waits and              the pop's descriptor cycle. It keeps its checks with   one to three packets)
         the run takes three cycles for it.                            and without the pop and picks one by its outcome.
   W1    A map walk step reaching a queue between a pop's    serious   The walk reads a queue and moves its cells a cycle     top_map_walk_offsets, admit_unit (walk near a pop), make formal
         grant and its strobe moves the popped packet's                later, and pops of the queue being read and of the     (fit:unfit, fit:counts)
         cells to the new class while its release credits              next one wait while the walk reads them.
         the old one, so the class counters drift.
   R1    Two queues refused in turn by a pushout storm       serious   Every refused queue keeps a mark of its own until a    sched_unit, sched_unit_small (refuse_all, refuse_round)
         unmark each other, so their class stays eligible              pop is accepted, or until no class is eligible
         and first in turn, no pop is accepted and the                 without the marked queues.
         port idles.
   R2    The 8-cycle decision window of the timing           minor     The window gains 5 cycles for every refused pop in     top_refused_pop_decision
         relations does not hold across a refused pop.                 between, and a class whose pops keep being refused
                                                                       has no bound while the refusals last.
   R3    A strict class below the pushout class is           minor     The strict sentence of the progress bound gains one    sched_unit (refuse, a strict class among refusals)
         refused too and is chosen one decision late,                  decision per refused pop. Exempting lossless classes
         with no refusal term in the bound.                            from the pop slack is left to the pushout rule.
   R4    Every refusal moves a round of quanta to the        minor     The share statement holds while no pop of the member   sched_unit (refuse_round)
         siblings, so the share statement does not hold                is refused, and each refusal can move one round of
         for a refused queue.                                          the other members' quanta away from it.
   R5    Debiting the port bucket a cycle late loses a       minor     Not taken. The debits stay in the outcome cycle, and   sched_unit (buckets, shaper, port_shaper), top_utilization_10g
         cycle per packet at a port burst of zero.                     the outcome only selects values formed beforehand.
   R6    A saturating ghost bound either cannot fail or      minor     The wait saturates at the value that the bound takes   make formal (progress:queue_64, progress:queue_2048,
         fails without a fault past the saturation.                    once the refusal count saturates, at its 31st          progress:bound_queue, progress:bound_class,
                                                                       refusal. A bounded task reaches at most 30 in a wait,  progress:reach_class)
                                                                       so every wait within its depth is checked.
   R7    The Scheduling decision row of the timing           minor     The row adds one cycle for every credit cycle in       top_refused_pop_decision (its decisions after a class
         relations gives 8 cycles from the request, but a              between, counted at the class level and at the queue   debt are skipped until its check is restored),
         class left far in debt by a long packet waits                 level of the class that would be chosen. The levels    sched_unit, sched_unit_small (a_decision_window)
         for background credit. The second jumbo of class              are credited in the same cycles, so a member at
         1 on a 64-byte quantum was presented 28 to 34                 deficit ``D`` waits ``floor(-D / Q) + 1`` cycles.
         cycles after its request once video had run out.
   T1    The Release row let a packet's cells return         minor     The row is narrowed to the reads of dequeue, which     top_storm_exhaust, top_refused_pop_decision, utm_deq_sva
         anywhere from the cycle it was chosen to 2 cycles             run at most 8 beats ahead of the port. The cells       (a_release_early, a_release_late) in every top-level test
         after its last beat, about 3,300 cycles for a                 return no earlier than 2 cycles after the beat 8
         jumbo at 10 Gb/s, so a reference model could not              beats before the last one is accepted.
         follow the credits in a storm.
   T2    Fifteen one-beat packets with a length error ahead  minor     The Link row gains 5 cycles for every packet of fewer  top_link_error_train, top_link_error_burst
         of a 64-byte packet delay its link to 68 cycles               than four beats, or discarded for a length error,
         after its last beat, over the 24 of the Link row,             among the 16 that reached admission before it, and
         because each holds admission for five cycles and              holds while no pushout run is under way. Admission
         takes one beat.                                               and its handshakes are unchanged.
   Q1    No fault shown in the change that lets the queue    none      Built as read. The queue manager sign-extends the      qmgr_unit, qmgr_unit_small (back-to-back limited pops with a
         manager take its own limited pop of the last cycle            slack before it takes out its own pop and the pop      slack of c1 + c2 and c1 + c2 - 1, a negative slack),
         out of the pop slack, while admission publishes               being checked.                                         admit_unit, top_pop_at_pushout, top_storm_egress
         its slack register alone.
   F1    A pop of the last queue granted in the walk's last  serious   The queue manager takes the class of a pop for the     qmgr_unit, qmgr_unit_small (a queue's class moved between
         cycle is checked against the class it had at the              slack check in its descriptor cycle, where the walk's  the grant and the check, both ways), top_commit_settle_pop
         grant, while a pushout request taken in the next              last move is already seen. No cycle at the ports
         cycle sees the new class. The pop slips past the              changes.
         zero slack of the decision, and the run starts a
         cell short and never ends.
   G1    Admission could keep taking out the strobed pop as  minor     A bound checker asserts that a limited pop in a run    Not covered in the design. The scheduler asks for a pop only
         well, so pops that fit are refused, and no planned            is taken exactly when its cells fit admission's slack  after the outcome of the last one, so no top-level test
         check would fail.                                             less the pop strobed in the same cycle.                meets the case, and the leftover subtract passed
                                                                                                                              top_storm_egress and top_video_storm. qmgr_unit fails when
                                                                                                                              its admission stand-in subtracts twice.
   G2    The fit proofs assert only admission's outcomes     minor     Not done in the proofs. Both checks are bound          not covered by a proof
         and read neither the slack range nor the accept               checkers in simulation (utm_admit_sva,
         rule.                                                         utm_pop_slack_sva).
   G3    No cover point shows the queue manager's own term   minor     Not kept at the top level. Two cover points of the     qmgr_unit (back-to-back limited pops with a slack of
         deciding an outcome.                                          case were written, but the top level cannot reach it   c1 + c2 and c1 + c2 - 1)
                                                                       for the reason of G1, so make coverage failed on
                                                                       them and they were taken out. qmgr_unit meets both
                                                                       cases with its back-to-back pops.
   G4    The hazard list missed the step from the walk's     minor     Fixed with F1. The admission testbench's model         as F1
         last cycle to a request, which is F1.                         already takes the class of the descriptor cycle, as
                                                                       the queue manager now does.
   G5    Mutant rows of the queue manager moved with the     minor     Rows 27, 28, 35 and 36 moved to their new lines. 28,   the four rows, run alone with the simulator (run.py --ids)
         change.                                                       35 and 36 are still killed and 27 is still proved
                                                                       equivalent.
   L1    A link that lands after the COMMIT check moves      serious   The check starts only once no admitted packet is       admit_unit (every taken and refused verdict judged against
         cells out of a lossless class that the check                  still being written or waits to link (the count of     the cells over the check's cycles), utm_admit_sva (G never
         counted as still holding them, so G falls below               admitted packets runs until the link), and it samples  negative, verdicts recomputed) in every top-level test
         zero after the walk and an audio arrival inside R             the counters of that cycle.
         + H fails the backstop with no error bit.
   L2    A COMMIT whose ingress side is refused has its      serious   A refused COMMIT applies nothing on either side. The   top_lossless_promise (a refused COMMIT with a class shaper
         egress side applied at once, so a role swap leaves            egress fields wait until admission has taken the       in it holds nothing back), regs_unit, top_commit_status
         audio lossless but no longer strict behind video.             COMMIT and walked the map.
   L3    The room rule, read when F is, refuses a video      serious   Only the lossy row compares G, and only for an         top_video_storm, top_storm_egress, top_lossless_promise (the
         arrival that needs a pushout run, since G equals F            arrival inside its reserve. A pushout arrival never    room rule)
         when no lossy class is under its reserve.                     compares it, and s <= F after its run gives n <= G.
   L4    The Link row's limits for a decision held by a      minor     The check takes two cycles, so the limits are          top_commit_held_link, top_map_rewrite
         COMMIT are no longer true once the check adds                 NumQueues + 20 + 5 e and NumQueues + 11 for each
         cycles.                                                       further COMMIT.
   L5    A COMMIT merged after the check, or written in the  minor     Shadow writes while PENDING is set are forbidden, and  regs_unit (a COMMIT in the cycle of a refusal and of the
         cycle that ends a pending one, leaves unclear                 a COMMIT written in the cycle that ends a pending one  walk's end stays pending)
         which values were checked and whether the new                 starts a new one.
         COMMIT is kept.
   L6    The check counts a class that the map moves a non-  minor     None in the design. The Configuration section states   top_lossless_promise (a map that moves a queue with linked
         empty queue out of at I, and counts cells in use,             both limits and what software can do.                  cells out of audio)
         so it can refuse a COMMIT that would have fitted,
         and under a load that refills the shared space a
         retried raise of a lossless pool is refused again.
   L7    A COMMIT that moves an audio queue into class 4     serious   The Configuration section tells software to commit     not covered by a test
         and makes class 4 strict schedules the moved queue            the egress fields of a class that gains queues before
         as a class that is not strict until the walk ends,            the map, and those of a class that loses queues after
         so a jumbo of video can be chosen ahead of it.                it. The design is unchanged.
   L8    The Scheduling decision row counts neither the      minor     The row adds every cycle of a COMMIT's egress apply    sched_unit (apply), top_map_walk_offsets and
         cycles in which the scheduler applies the egress              and of the map walk's pop wait from the request to     top_commit_settle_pop through a_decision_window of
         fields and decides nothing nor the walk's wait of             the decision. The design is unchanged.                 utm_sched_sva, which holds apply cycles to the 8 with no
         up to three cycles for a pop of the queue it                                                                         allowance and leaves out the cycles of a held pop
         reads.
   L9    Background credit runs in the cycles of an egress   minor     A cycle of two kinds adds one cycle.                   not covered by a test
         apply and its hold, so a cycle of both kinds could
         be added to the decision limit twice.
   L10   A COMMIT applied after the request can leave no     minor     Cycles in which no class is eligible are not counted.  not covered by a test (a_decision_window of utm_sched_sva
         class eligible (a PORT_EARLY bit cleared while the                                                                   counts the same way in every test)
         port bucket is below zero), as can a pause_rx bit
         that rises after the request, so no decision can
         meet the row.
   L11   A pushout run that takes its victims from the       serious   A pop no longer waits for an unlink of its queue in    top_pushout_own_queue, top_audio_behind_pushout,
         queue of an offered pop holds the pop for the                 the descriptor cycle. It is judged after that unlink,  top_pushout_empties_pick, qmgr_unit (test_pop_after_unlink,
         whole run, since unlinks go first and keep their              as an unlink behind a pop already was, so a run        test_pop_hold_bound)
         queue busy for a cycle, and audio that becomes                leaves it the cycles between its victims. The
         eligible meanwhile waits for that pop and the                 scheduler no longer holds a pop for two cycles after
         packet it takes.                                              each eviction of its queue. A pop of a queue that an
                                                                       eviction has just emptied is refused.
   L12   A refused pop costs 5 cycles from its offer to the  serious   None. Taking pops ahead of links bounds the wait to    not covered by a test
         next only when it is taken in the cycle it is                 one cycle, but a trial of it missed the clock in
         offered. In a run that unlinks every second cycle             synthesis and it was taken out. Leaving the refused
         the next offer falls on an unlink and waits a                 queue out of the pick in its outcome cycle saves the
         cycle, or three when a link wins the free cycle,              other cycle, but its readings found L13 and L14, so
         so a train of refused pops of a victim class goes             it was not made. Listed in the known issues of the
         past the 5 cycles for each of them that the                   README.
         Scheduling decision row allows.
   L13   A pop refused while its queue is the only usable    serious   None. Listed in the known issues of the README.        not covered by a test (a_decision_window of utm_sched_sva
         one costs 8 cycles. The scheduler marks the queue,                                                                   does not count the cycles in which the scheduler's
         its register of eligible classes falls to zero,                                                                      register of eligible classes is zero)
         and the mark is cleared through that register,
         while the specification counts those cycles,
         because the class still holds packets.
   L14   A proposal for L12 and L13 left a newly refused     serious   The proposal was not made.                             none, since the design does not contain it
         queue unmarked when no class is eligible without
         it, but kept the earlier marks, so a queue marked
         earlier stayed out of the decisions, and the
         scheduler sent queue 9 where the rules choose
         queue 8.
   ====  ==================================================  ========  =====================================================  ============================================================
