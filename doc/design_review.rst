Spantik-PRF design review
=========================

The architecture plan was reviewed before design work by reviewers who had
no part in it and worked from the requirements and the plan alone. Each
finding below comes with the concrete case that fails, and the plan was
changed to the fix shown. Findings 12 to 17 were found later by working
recovery cases through the same plan, findings 18 and 19 by the
register conservation checker in top-level tests, and finding 20 by the
random run of the formal harnesses. Findings 21 to 26 came from a review of
the write-queue room count that lets the queue fill all 8 entries, and
findings 27 to 30 from a review of checkpoint slots and ROB entries taken
again in the cycle that frees them. Findings 31 to 40 came from two reviews
of the paired issue queues and three checkpoints a group, findings 31 to 34
from the review of the plan for that change and findings 35 to 40 from a
fresh review of the changed text. Each of these reviews worked from the
requirements and the changed text alone. Finding 41 was found by
``nonrep_random`` in top-level tests. Findings 42 to 46 came from a fresh
review of branches without a checkpoint, the divide-ready input, the LSQ
sizes and history forwarding, which worked from the requirements and the
changed text alone. Findings 47 and 48 came from a fresh review of the
changed recovery text. Findings 49 to 53 came from a fresh review of the
whole-ROB retire limit, the restart of branches without a checkpoint and
non-repeatable accesses, which worked from the requirements and the changed
text alone. Findings 54 to 59 came from a fresh review of the rule that a
violation report with ``precise`` set marks its load, which worked from the
requirements, the architecture and the changed text alone. Finding 60 was
found in the plan for zero idioms and constant registers before design
began, finding 61 by the ``spk_rat`` unit test while that feature was built,
and findings 62 to 66 by a fresh review of the constant-register text of
the interface and microarchitecture guides, which worked from the
requirements, the architecture and that text alone. Findings 67 to 72 came
from a review of the plan for move elimination with share counts, which
worked from the requirements and the changed plan alone. Findings 73 to 80 came
from a fresh review of the move-elimination text of the microarchitecture
guide, which worked from the requirements, the architecture and that text
alone. Finding 81 was found after release by working a full ROB through the
flush rule of the interface guide, and findings 82 and 83 by a review of
every compare of two ROB ids that followed it.

A finding is closed when the test or run in the last column passes. Where
that column says "not built yet", no test covers the case so far, and the
sentence after it says what is missing. The outcomes were read from
``make test`` and the unit tests. Severity is critical
for a case that corrupts architectural state or hangs, major for a missed
performance target or timing budget, and minor otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix, or the reason for none
     - Test or run that covers it
   * - 1
     - Group G2 in RN1 reads x5 from the map while G1 in RN2 is still
       writing x5. G2's source and previous mapping name the old register,
       which is later freed twice while G1's register leaks. Two writers of
       one register in a group leak in the same way.
     - critical
     - RN1 compares sources and destinations with the group in RN2 as well
       as within its own group. A younger writer takes the older writer's
       new register as its previous mapping.
     - ``spk_rat`` unit test (back-to-back groups that read and rewrite one
       register, two writers in a group) and the register-ownership check of
       every top-level test. Passes
   * - 2
     - Producer P is selected at t and its consumer C at t+2, because an
       older micro-op took the port at t+1 or C arrived through the snoop.
       C's PL stage in t+3 sees neither P's bus nor a captured payload, so C
       issues a stale operand.
     - critical
     - PL also forwards from the WB registers, so the capture timeline has
       no uncovered cycle.
     - ``late_consumer``. Passes
   * - 3
     - A 12-entry decode queue that frees entries only when RN2 takes them
       holds each group for three cycles and passes 4.0 micro-ops a cycle.
     - major
     - RN1 decides the prefix it takes and dequeues it. The queue has 18
       entries.
     - ``rand_stream``. Measured 3.93 micro-ops a cycle, short of 5.4 and
       listed as a known issue
   * - 4
     - About four ready reads per group spread at random over 8 banks put
       three distinct reads in one bank in 2 to 5% of groups, against the 1%
       limit.
     - major
     - The freelist spreads the speculative map evenly over the banks
       (fewest mapped registers first). The register model of the random
       stream is fixed before measurement (one integer source in five names
       the stack pointer, the rest uniform), and the rate with uniform
       choice is printed for information. A delayed read that lets a losing
       source advance was rejected, because the requirements state that a
       conflict stalls the younger slots.
     - ``rand_stream`` stall rate 0.83% of rename cycles, and ``same_reg``
       with no stall. Both pass
   * - 5
     - Load L broadcasts its speculative wakeup while consumer C is in RR
       (in the snoop) or queued behind older micro-ops. L misses, C was not
       selected in the shadow, so C keeps its source ready and later issues
       garbage.
     - critical
     - Every speculatively woken source carries the load's tag in the
       queues and in the snoop registers. A cancel clears every source with
       the tag, selected or not.
     - ``load_miss`` (a dependent in each stage from RN1 to DS at the cancel,
       dependents held off their port, a grandchild killed), ``load_to_use``,
       the misses in ``redirect_storm``, and the ``spk_iq`` unit test
       (cancel of a source woken but not selected, or woken before its queue
       write, kill in the shadow, a grandchild, a cancel in a restore cycle)
   * - 6
     - With more than six wrong-path entries in the decode queue, decode
       ready is low in the restore cycle, so the first correct-path
       micro-op enters rename three or four cycles after the mispredict.
     - major
     - In the restore cycle the queue drops its contents and takes the
       offered group. A micro-op counts as renamed when it enters RN1.
     - ``mispredict_latency``, 2 cycles with 238 to 240 micro-ops in flight.
       Passes
   * - 7
     - Register pc is queued in bank 3's write queue and two direct writes a
       cycle keep it from draining. pc is freed and reallocated, and the new
       owner's direct write is later overwritten by the stale queued value.
     - critical
     - Each bank writes in arrival order, with queued entries taking the
       write ports first. Forwarding takes the youngest match.
     - ``spk_prf_bank`` unit test (bursts of three or more writes into a full
       queue, rewrites of queued registers). Passes
   * - 8
     - An interrupt arrives after an AMO (or WFI) has acted but before it
       retires. The committed checkpoint is restored and the AMO runs again
       after the handler.
     - critical
     - No interrupt is accepted from the issue of a serializing micro-op
       until its retire.
     - ``spk_recover`` unit test (interrupt held while a serializing micro-op
       is in flight) and ``redirect_irq``. Both pass
   * - 9
     - A replay bound to a live checkpoint requests precise mode. Older
       micro-ops with filtered writes stay in flight and retire in precise
       mode as they complete, and a later trap restores a retirement map that
       names a register that was never written.
     - critical
     - Precise mode always begins with a restore of the committed
       checkpoint. A precise-mode replay request is handled like an
       exception.
     - ``redirect_replay`` and ``redirect_exc`` exercise precise replays and
       traps at random with every operand checked. No directed test of this
       exact sequence exists yet
   * - 10
     - A bank has room for one more write. Three variable-latency writers
       see the same room in one cycle, or two ports select for the same bank
       in one cycle, and the write queue overflows.
     - critical
     - Each bank keeps a registered room count and every writer has a fixed
       rank. A writer of rank r commits to a bank only while its room is at
       least r.
     - write-queue overflow assertion in every test, and the ``spk_prf_bank``
       stress that commits every rank whenever the room allows. No formal
       proof of it exists
   * - 11
     - Four ALU micro-ops all steer to the least occupied queue, which takes
       two a cycle, and DS has no prefix advance, so DS waits for ever. A
       serial per-slot steering chain does not fit in 3.0 ns.
     - major
     - Steering is parallel and DS advances a prefix. With the paired
       queues every class but ALU has one queue, ALU micro-ops alternate
       between IA and IB starting with the emptier one, and each of IA, IB,
       LD and FP takes four writes a cycle. This replaces steering by queue
       rank over the nine per-port queues on which the finding was raised.
     - ``steer_uneven``. The unit synthesis of ``spk_dispatch`` (+351 ps
       at the slow corner) was measured on the steering of the per-port
       queues. No figure is recorded yet for the paired-queue steering
   * - 12
     - A load replayed for a memory-order violation is bound to a checkpoint
       older than the store that detected it. The restore squashes the
       store as well, both execute again, the load can again run ahead of
       the store, and the replay can repeat for ever.
     - critical
     - After a memory-order replay, a load issues only once every older
       micro-op has completed, until the region that follows the restored
       checkpoint has retired. The store then completes before the load runs
       again.
     - ``replay_repeat``. Passes, and fails with the ordering removed
   * - 13
     - A trap taken in precise mode restores the retirement map. Returning
       the allocation vectors of every slot after the committed checkpoint
       frees registers that micro-ops retired in precise mode, so the
       retirement map still names them. The committed checkpoint slot keeps
       the map of the last region boundary, so a later restore of it brings
       back stale mappings.
     - critical
     - A restore of the retirement map frees exactly the registers that the
       retirement map does not name, and copies the retirement map into the
       committed checkpoint slot.
     - ``spk_freelist`` unit test (retirement-map restore) and
       ``precise_trap_state``. Both pass
   * - 14
     - In the restore cycle of a replay, decode still offers a group of the
       old path, and the decode queue takes it as if it were the first
       group after the restore.
     - critical
     - After a restore, the decode queue keeps only a group marked as the
       first group of the new stream. For a restore that a mispredict did
       not win, that group must also be offered after the flush output was
       valid.
     - decode-queue bench of the ``spk_rat`` unit test, and the keep and
       discard checks of every top-level redirect test. Both pass
   * - 15
     - A load waits in the load-store unit for an older store of its own
       region to drain to memory. The store drains only after it retires,
       and the region retires only when the load completes, so retire
       deadlocks.
     - critical
     - The load-store unit never holds a load for a store to drain. It
       reports such a load as a replay with precise set. In precise mode
       micro-ops retire as they complete, not by whole regions, so the
       store retires and drains before the load runs again.
     - ``precise_drain``. Passes
   * - 16
     - A device read that must happen exactly once executes, and then an
       interrupt or a replay restores a point before it, so the read is
       performed again.
     - critical
     - The load-store unit performs such a read only as the oldest
       micro-op in precise mode, after asking for precise mode with a
       violation report. It holds ``lsu_spk_nonrep_rt`` high from the start
       of the access until the commit port names the load, and the block
       takes no interrupt meanwhile. The load-store unit also holds back a
       younger store's completion and violation that would restore the
       retirement map until the input falls.
     - ``nonrep_irq`` (the device read is performed once and no interrupt is
       taken while the input is high) for the interrupt part. For the replay
       part, ``nonrep_store`` holds back in each of its eight rounds a younger
       store whose violation names a load bound to the committed checkpoint
       while the read is in progress, and ``nonrep_late_viol`` presents such
       a violation during the read in four of its eight rounds.
       ``nonrep_store`` fails unless every round holds a store back, and
       ``nonrep_late_viol`` unless at least one violation comes during a
       read. Their device models fail on a second read. All three pass at
       seed 1
   * - 17
     - A mispredict and a replay restore the same checkpoint in one cycle,
       and the replay wins. The restart is the micro-op after the
       checkpoint on the predicted path, so the branch's correct successor
       is lost.
     - critical
     - On equal restore points the mispredict wins, and the restart is the
       branch's correct successor.
     - ``same_ckpt_tie`` and the ``spk_recover`` unit test. Both pass
   * - 18
     - A region retires in the cycle its last result arrives, and its
       checkpoint becomes the committed one at the end of that cycle. In the
       same cycle a violation names a load of the next region, and recovery
       compares the load's bound slot with the committed slot of the cycle
       before, so it restores that slot as a live checkpoint. The LQ tail
       comes back one short, and a register is left both free and mapped.
     - critical
     - A region starts to retire only in the cycle after its last result,
       so the committed slot that recovery reads is never one cycle late.
     - ``redirect_replay`` at seeds 2 and 3, with the register conservation
       checker. Both pass
   * - 19
     - In precise mode a retire group passes the end of the first region
       after the restore, whose commit ends precise mode, and goes on into
       the next region. That region is then part-way retired outside precise
       mode. A later exception restores the committed checkpoint, which still
       names a previous mapping that the partial retire freed, so a register
       is both free and mapped.
     - critical
     - In precise mode a retire group ends at the first region end.
     - ``perf_counters`` at seed 5 and ``redirect_storm`` at seed 7, with the
       register conservation checker
   * - 20
     - In precise mode the last micro-op in the ROB retires in the cycle a
       ``UC_SYS`` reaches the decode-queue head, and rename takes an idle
       close on the region it still counts as open. The close reaches an
       empty ROB and marks no entry, so the slot never commits. The
       committed checkpoint later jumps over it without dropping its
       allocation vector, which names the UC_SYS's destination.
     - critical
     - Rename skips the idle close in a cycle that retires the last micro-op
       in the ROB, and renames the UC_SYS in the next cycle without one.
     - ``precise_sys_close``, with ``a_close_idle`` of ``spk_rob_chk``, and
       the random run of the formal harnesses at seed 12 over 200,000
       cycles. Both pass
   * - 21
     - A bank is reset with six results selected before reset still due in
       each of the next two cycles. The count reads 8 after reset, three
       variable-latency results are presented under it, and the old results
       arrive on top of them. The queue would hold 11 entries.
     - critical
     - The interface guide (Reset) requires the execution units and the
       load-store unit to be reset with the block, so that nothing issued
       before reset is presented after it. The testbench's execution models
       follow that rule.
     - ``reset_mid`` and ``reset_first``, with the write-queue overflow
       assertion
   * - 22
     - The rank table named ports only. A writer of a file that the table
       leaves out (FP-to-integer on I3, ``UC_SYS`` on I0) would write the
       bank without being counted and could overflow a full queue.
     - major
     - The table in the microarchitecture guide (Write queue room) lists
       every class that writes a register, with its port, rank and latency.
       ``spk_prf`` derives the latencies of each rank from the classes of its
       port, so the count already covered them.
     - ``spk_prf_bank`` unit test (every rank at each of its latencies) and
       ``rand_stream``, ``redirect_storm`` and ``cosim`` with the overflow
       assertion
   * - 23
     - No bound was stated on how long a divide or load-miss result can wait
       while lower ranks keep the count below its rank.
     - minor
     - The interface guide (Bank room) states why the wait ends in the core:
       the waiting micro-op holds back retire, so the bank's registers run
       out and the lower ranks stop writing it. No hardware change.
     - ``load_stress`` and ``wq_full_burst`` drain with every result landed
   * - 24
     - The interface said that no result is ever dropped, which a filtered
       write contradicts, and that the count is never above the free
       entries, without saying when they are counted.
     - minor
     - Every result that is presented and not filtered is written. The count
       is never above 8 minus the entries queued at the start of the cycle in
       which it is seen.
     - ``a_room_free`` of ``spk_prf_room_chk`` in every test
   * - 25
     - A variable-latency result shares its bus with the port's fixed-latency
       results, and the text gave no outcome when both want the same cycle.
     - minor
     - The interface guide (Bank room) states that the execution unit holds a
       variable-latency result until its bus carries no fixed-latency result.
     - ``load_stress`` and ``redirect_storm``, whose execution models
       present a variable-latency result only on a free bus
   * - 26
     - Under the old count a burst could never fill the write queue beyond
       4 of its 8 entries, because this cycle's selects were counted in
       full.
     - major
     - The count now bounds the occupancy of every later cycle, and this
       cycle's selects count only for the entries they need beyond the free
       write ports of their arrival cycle.
     - ``wq_full_burst`` (the queue reaches 8 entries with three writes in
       one cycle) and the ``spk_prf_bank`` unit test
   * - 27
     - An idle close takes a slot that the commit of the same cycle frees.
       The text said the column is copied when a group fires, which the idle
       close does not do, so the drop of the freed column could seem to win
       over the close's copy and leave a live checkpoint with no names.
     - critical
     - No hardware change. A column is never cleared when its slot is freed.
       The slot leaves the named set through the ring from the committed slot
       to the tail, and the idle close writes its column in the cycle it is
       taken. The Checkpoints section now says so.
     - ``slot_reuse`` (slots taken in the cycle a commit frees them) and the
       filtered-read check of every top-level test
   * - 28
     - A retire group passes a serializing micro-op into the next region, so
       the restore to its checkpoint in the next cycle meets a slot that is
       already free.
     - critical
     - No hardware change. The retire group already ends after a serializing
       micro-op, and the Regions section now says so.
     - ``redirect_storm`` and ``precise_sys_close``, with ``a_restore_range``
       of ``spk_rob_chk``
   * - 29
     - An idle close in a restore cycle would take the tail slot while the
       restore moves the tail.
     - minor
     - No hardware change. The idle close is never taken in a restore cycle,
       and the Checkpoints section now says so.
     - ``a_no_take_restore`` of ``spk_rat_chk`` in every test
   * - 30
     - The slot account of ``+RATE_DETAIL`` counted a stall as short of slots
       when the room was two only with the slots that the commit of the same
       cycle frees, so the group limit was under-reported.
     - minor
     - The account counts the room as the free count plus the slots that the
       commit of the cycle frees.
     - ``rand_stream`` with ``+RATE_DETAIL``
   * - 31
     - I3 selects a 3-cycle multiply in cycle t and a 1-cycle ALU micro-op in
       t+2, so both drive integer bus 3 in t+4. Two divides selected a cycle
       apart on I3 or F1 meet a busy divider. With both ports of a pair in
       one queue, a shared reservation would also hold back the other port.
     - critical
     - Each port keeps its own result-bus reservation and divider busy bit,
       set and checked at its own select.
     - ``spk_iq`` unit test (bus reservation of I3, busy divider),
       ``pair_bus``, ``pair_div``, and the check of one result a bus a cycle
       in the execution model of every top-level test. All pass
   * - 32
     - In precise mode micro-op m1 is renamed after the committed checkpoint,
       takes P50 (in that checkpoint's allocation vector) and retires. Then
       m2 traps at the head. Returning the allocation vector frees P50 while
       the retirement map still names it.
     - critical
     - A restore of the retirement map frees every register that the
       retirement-map live column does not name, and recounts each bank's
       mapped registers.
     - ``precise_retired_trap``, with the register conservation checker.
       Passes
   * - 33
     - In precise mode m1 retires, then a store reports a violation on m3,
       which is bound to the committed checkpoint. A restart after that
       checkpoint runs m1 again.
     - critical
     - Every restore of the retirement map restarts at the ROB head.
     - ``precise_retired_replay`` (every retired micro-op commits exactly
       once). Passes
   * - 34
     - A whole region retires in cycle t, and an interrupt accepted in t
       restores the committed checkpoint as it stood at the start of t. The
       region and its store run again.
     - critical
     - Retire stops in every restore cycle.
     - ``irq_region_retire`` (every store commits exactly once). Passes
   * - 35
     - A divide selected in the cycle in which it is killed sets the divider
       busy bit, which no result then clears, so the port never issues
       another divide.
     - critical
     - In ``spk_iq`` a divide select that the restore of the same cycle
       squashes does not set the bit, and an entry that the registered load
       cancel hits is not selected. The bit carries the divide's load
       dependence and is cleared by a flush or a load cancel that kills the
       divide, as well as by a result with its ROB id on the port's bus.
     - ``spk_iq`` unit test (divider freed by a restore, divide killed by a
       load cancel), ``pair_div`` and ``redirect_storm``. All pass
   * - 36
     - A divide result has no bus cycle and no bank room reserved at select.
     - critical
     - No hardware change. The execution unit presents a variable-latency
       result only in a cycle in which its bus carries no fixed-latency
       result and the bank room covers its rank (the interface guide, Bank
       room). The wait is bounded, because the ROB fills and rename stops.
     - ``load_stress``, ``pair_div`` and the check of one result a bus a
       cycle. All pass
   * - 37
     - The free count of checkpoint slots seems to leave out the takers of
       the group in RN2, so that the next group could be given the same
       slots.
     - critical
     - Not a fault. ``spk_rat`` lowers its free count by the takers of a
       group at RN1, in the cycle their slots are assigned. The Checkpoints
       section of the microarchitecture guide now says so.
     - ``spk_rat`` unit test (a third taker held back with two slots free)
       and ``ckpt3_mispredict``. Both pass
   * - 38
     - The write filter seems to miss a checkpoint column that is written in
       the same cycle as the result.
     - critical
     - Not a fault. ``spk_live`` writes the speculative column and the
       checkpoint columns in the same RN2 cycle, so the masks at the start of
       the WB cycle already name any register that a copy names. The
       Checkpoints section of the microarchitecture guide now says so.
     - ``filter_ckpt``, ``ckpt3_filter`` and the ``filter_safe`` proof.
       All pass, the proof bounded at 5 steps with full groups and
       6 with groups of two
   * - 39
     - Strict alternation sends every other ALU micro-op to a full IA or IB,
       and the rest of the group waits in DS behind it.
     - minor
     - In ``spk_dispatch``, while either queue can take no write, every ALU
       micro-op goes to the emptier one.
     - The ``spk_dispatch`` unit test, whose steering model sends every ALU
       micro-op to the emptier queue while the other is full, with the
       directed cases "IA full, six ALU" and "IA full, IB 31", and
       ``steer_uneven``
   * - 40
     - On I3 the bus reservations of older multiplies can keep an
       FP-to-integer micro-op waiting behind younger multiplies. The
       per-port queues behaved the same.
     - minor
     - While a micro-op of a class that only its port takes is kept off by
       a booking, the port selects no longer latency in the next cycle. The
       micro-op is then selected within 2 cycles unless an older one takes
       the port.
     - ``pair_f2i`` and the ``spk_iq`` unit test. Both pass. The
       FP-to-integer micro-op waited 3 cycles past its earliest cycle in
       each round, against a bound of 4
   * - 41
     - An interrupt is pending, and the load-store unit starts a
       non-repeatable device read in the cycle that the interrupt is chosen.
       The interrupt request saw only the registered copy of
       ``lsu_spk_nonrep_rt``, so the flush of the next cycle removed the
       started read and it ran a second time.
     - critical
     - ``spk_recover`` also holds off the interrupt on the unregistered
       input, so that no interrupt is taken from the cycle the access
       starts, as the interface guide states. A replay to the committed
       checkpoint reported in the cycle before the start would still flush
       the read. That case is left to the load-store unit, which must keep
       younger stores waiting until the read starts, and is listed in the
       README's known issues.
     - ``nonrep_random`` (seed 1 in the suite, seeds 2 and 3 run once)
   * - 42
     - In precise mode micro-op a (x5 to Pa) retires alone, then X traps at
       the head. The retirement map is restored and precise mode ends, but
       the committed slot still maps x5 to Pold and holds Pa in its
       allocation vector. A replay, an exception or an interrupt in the
       handler's first region restores it, so x5 maps to Pold, which has a
       new owner, and Pa is freed while it is named.
     - critical
     - A restore of the retirement map also rewrites the committed
       checkpoint (map, live-mask column, empty allocation vector, LSQ
       tails). The RTL already did this, and the plan now says so.
     - ``bound_trap`` (a replay bound to the committed checkpoint, an
       exception and an interrupt in the handler's first region, every
       reader of x5 checked, register conservation on). Passes
   * - 43
     - Divide-ready is registered at the block boundary. Divide D1 is
       selected in cycle s and is on its port in s+2, where the unit lowers
       the input, and the block sees the low input in s+3. A select that
       obeys the input alone puts a second divide selected in s+1 or s+2 on
       a busy divider. A divide cancelled in the load shadow or flushed
       before its port never reaches the unit, so a select that waits for
       the divide to reach its port can wait for ever.
     - critical
     - A port that selects a divide in cycle s selects no divide in s+1 and
       s+2, whatever becomes of it, and from s+3 it follows the input alone.
       The unit drives the input low from the cycle a divide is on its port
       until it can take another. The interface guide (Issue ports) gives
       the cycle table.
     - ``div_b2b``, ``div_ready_low``, and in every top-level test but
       ``rand_stream`` the unpipelined divider model, which fails a divide
       that reaches a busy divider or follows a low input by three cycles.
       Both tests pass at seeds 1, 2 and 3 and failed on the block before
       the change, whose issue queues still modelled the divider. At seed 1,
       31 of 32 divides and 31 of 32 FP divides in ``div_b2b`` were presented
       three cycles after the result of the one before
   * - 44
     - B0 takes checkpoint c0 and B1 in the same group binds to c0. Both
       mispredict in one cycle and both restore c0. If B1 wins, decode
       restarts after c0 on B0's wrong path, and B0, which is not squashed,
       has lost its one-cycle event.
     - critical
     - Of requests with the same restore point, the oldest micro-op wins,
       which squashes the others.
     - ``bound_tie`` (both orders of the two resolution inputs, and a bound
       branch against a replay bound to the same checkpoint, each of the two
       older). Passes
   * - 45
     - With a history of four WB cycles, a producer writes back in cycle w
       and its reader's AR in w+3 takes the value from the history and no
       bank port. DS holds RR until w+6, the entry is gone when RR reads
       again, and the snoop does not cover sources that were ready at
       rename, so a wrong operand issues.
     - critical
     - RR loads every operand, from a bank, a write queue or the history,
       in its first cycle and holds it while DS stalls.
     - ``hist_ds_hold``, which holds a reader of a result 3 or 4 cycles old
       in RR for at least 8 cycles, with its operands checked by the reference
       model. ``hist_realloc``, ``hist_filtered``, ``hist_restore`` and
       ``hist_mixed`` cover register reuse, filtered writes, restores and a
       register read both ways in one group. All pass at seeds 1, 2 and 3.
       At seed 1, ``hist_ds_hold`` held four readers of a result 3 or 4
       cycles old in RR for 12 to 15 cycles
   * - 46
     - A JALR without a checkpoint completes at WB in e+1, and its region,
       which holds its own wrong path, retires in e+2. A resolution in e+2
       restores in e+3 and undoes retired micro-ops and committed stores.
     - critical
     - A branch resolution must arrive no later than the branch's
       completion, as violation and exception reports must.
     - ``bound_late`` (the resolution in the result cycle of a bound branch
       or JALR whose region is otherwise complete). Passes
   * - 47
     - Ba, bound to ck, resolves as a mispredict in cycle t, and Bb, bound
       to the older cj, in t+1. Ba restores in t+1 and flushes in t+2, and
       Bb restores in t+2. Decode, having seen Ba's flush, offers Ba's
       restart after ck's owner in t+3. If the decode queue takes a
       ``new_stream`` group from an ``RK_BOUND`` restore cycle on, it takes
       that stale group, and the micro-ops from cj's owner to ck's owner are
       skipped. Decode cannot know the bound checkpoint before the flush in
       any case, because slot counts and closes are not visible at the ports.
     - critical
     - Decode restarts from the resolution ports for a bound branch as for
       any other, by the rule of the interface guide (Recovery requests in
       one cycle). In one cycle the resolution with the oldest carried
       restore point wins, and a resolution of the next cycle is followed
       only if its branch is older than the oldest micro-op that the
       followed one squashes. The restart of a bound branch is given by
       ``bound_pt`` of its resolution. An ``RK_BOUND`` or ``RK_MISPREDICT``
       flush is no restart. The decode queue keeps the ``new_stream`` group
       offered in the restore cycle only when a resolution wins, and after
       any other restore it discards the groups of the restore and flush
       cycles and takes the restart from ``flush.rob``.
     - ``bound_stale_restart`` (Bb winning, Bb squashed by Ba's restore,
       and a replay followed by a bound mispredict) passes at seeds 1, 2
       and 3, with every case reached and no stale group offered in a flush
       cycle. ``mispredict_latency_bound`` passes at seeds 1, 2 and 3. In
       every round the first correct-path micro-op entered RN1 2 cycles
       after the resolution of the bound branch, with 216 to 238 micro-ops
       in flight, which meets the 2 cycles of the requirement
   * - 48
     - The decode section said that every branch takes a checkpoint, and
       the ``STALL_CKPT`` reason counted the checkpoints that slots 0 to n
       need. A group [BEQ, LD] with no free slot and no LQ credit then
       counts as a checkpoint stall, although the branch binds and the load
       waits for its credit.
     - minor
     - A branch takes a checkpoint only while a slot is free and its group
       has taken fewer than three. Reason 4 holds only when slot n is a
       taker that must wait and no slot is left for it.
     - ``perf_bound_lsq`` (four rounds, each with every LQ credit held back
       and every slot taken by branches that wait on a held divide, then
       [BEQ, LD] offered alone after the decode queue has emptied). In the
       cycle in which the group waits at the head, the branch must bind, the
       counter model and ``rat_perf_stall_rn2`` must give the LQ reason, and
       reads of ``STALL_LSQ`` or ``STALL_CKPT`` presented in that cycle and
       the next must differ by 1 and 0. The test fails if a round never
       reaches the group, and passes at seeds 1 to 5 with all four rounds
       reached. ``perf_counters`` classifies every lost cycle by the same
       rule
   * - 49
     - A serializing micro-op S (``csrrwi frm``) completes after the region
       behind it, which holds an FP add rounded with the old ``frm`` and
       ends at a branch with its own checkpoint. A limit that passes both
       lets retire take S and the younger region in one cycle, so the add
       retires with the old rounding mode and the restore of S finds its
       slot already freed.
     - critical
     - A completed serializing micro-op stops the limit search, and the
       limit is set just after it. Nothing younger retires until its
       restore has been applied (``a_limit_serial`` and
       ``a_retire_serial_hold`` of ``spk_rob_chk``).
     - ``retire_sys_younger`` (12 rounds, each with the younger region done
       before S. Its first copy must never retire, and the copy that
       retires must have issued after the serializing restore) and the
       serializing case of the ``spk_rob`` unit test.
       ``retire_sys_younger`` passes at seeds 1, 2 and 3, with the case
       reached in all 12 rounds at each seed. The unit test passes at seeds
       1, 2, 3, 11, 12 and 13
   * - 50
     - The limit is found from the flops of the cycle before a restore, so
       after an interrupt accepted with two completed regions at the head,
       the next cycle retires a flushed region and commits its stores. A
       full ROB of completed regions gives a limit equal to the head, which
       reads as nothing to retire. The open region is empty, so no close
       comes and the core hangs.
     - critical
     - In a restore cycle the limit and the scan pointer are cut back to the
       restore point. Both are held as distances from the head (0 to 224),
       and retire never passes the tail (``a_retire_tail``,
       ``a_retire_restore`` and ``a_pointer_order`` of ``spk_rob_chk``).
     - ``retire_irq_two`` (interrupts raised 0 to 7 cycles after two regions
       with a store each complete, no retire in a restore cycle, every store
       committed once), ``retire_full_rob`` (224 entries behind a held
       divide must retire within 400 cycles of its release), and the
       ``spk_rob`` unit test (an interrupt and a retirement-map restore in
       the cycle the limit first covers two completed regions, a
       serializing restore as the limit reaches the region behind it, a
       full ROB across the index wrap). ``retire_irq_two`` and
       ``retire_full_rob`` pass at seeds 1, 2 and 3. At each seed 4 of the
       12 interrupt restores of ``retire_irq_two`` found both regions done
       and due to retire, and all four rounds of ``retire_full_rob`` filled
       the ROB. The unit test passes at seeds 1, 2, 3, 11, 12 and 13
   * - 51
     - Decode follows the resolution of bound branch Bb in cycle t and
       restarts after checkpoint c. The older Ba, also bound to c, resolves
       in t+1 although Bb's restore squashes it, and decode follows it too,
       so the stream after c is offered twice. A restart from the flush of
       the bound mispredict would offer it a second time as well.
     - critical
     - A resolution carries the restore point of its bound checkpoint
       (``bound_pt``, with its position and restart fetch tag). Decode and
       ``spk_recover`` apply one rule. In one cycle the oldest restore point
       wins, and of one restore point the older branch. A resolution in the
       next cycle is followed only if its branch is older than the oldest
       micro-op that the followed one squashes. The flush of a resolution
       is no restart.
     - ``restart_next_cycle`` (Ba and Bb bound to one checkpoint in even
       rounds, so Ba is left and no second flush may come, and Ba bound to
       an older checkpoint in odd rounds, so both are followed),
       ``restart_own_bound`` (a bound branch against one with its own
       checkpoint in one cycle, on both inputs), and ``redirect_storm`` with
       its branch-dense windows, in which the testbench decode model checks
       every followed resolution against the reference model.
       ``restart_next_cycle`` and ``restart_own_bound`` pass at seeds 1, 2
       and 3, and ``restart_next_cycle`` reached both cases in 6 rounds each
       at every seed. ``redirect_storm`` passes at seeds 1 to 7, 9 to 12,
       14 and 18, and ``redirect_replay`` at seeds 2 and 3. Its first runs
       on this rule failed in the testbench decode model, not in the
       block. The model looked the carried fetch tag up by its 11 bits,
       which wrap within the stream, and restarted at the position after the
       named micro-op. It now rebuilds the whole tag from the branch's own
       and restarts at the micro-op in flight after the named one, which for
       a corrected taker lies on its corrected path
   * - 52
     - The resolution of bound branch Bb and a violation on an older load
       arrive in one cycle. The replay wins, but the decode queue takes the
       group offered in the restore cycle, which is Bb's restart, so the
       micro-ops from the replay's checkpoint to Bb's are skipped.
     - critical
     - The decode queue keeps the restore-cycle group only when a
       resolution wins (kind ``RK_MISPREDICT`` or ``RK_BOUND``). After any
       other restore it discards the groups of the restore and flush
       cycles, and decode restarts from ``flush.rob``.
     - ``restart_replay`` (four rounds each with the replay's checkpoint
       older, with the branch's checkpoint older, and with one checkpoint
       for both and the load older, every micro-op between the two
       checkpoints committed once) and the ``spk_decode_queue`` unit test
       (groups offered around a restore of every kind). Both pass at seeds
       1, 2 and 3
   * - 53
     - In precise mode a device read N starts at the ROB head. A younger
       store then finds a violation on a load bound to the committed
       checkpoint, and its replay restores the retirement map and restarts
       at the head, so N is read twice. A rule on reports made before the
       start does not prevent it.
     - critical
     - In precise mode such a violation restores nothing at once.
       ``spk_recover`` marks the load's ROB entry as an exception would, the
       load cannot retire, and when it reaches the head the retirement map
       is restored from the load (kind ``RK_REPLAY``). Rename binds no
       branch to the committed checkpoint in precise mode, which
       ``a_precise_unbound`` of ``spk_resolve_chk`` and
       ``a_precise_branch_bound`` of ``spk_rat_precise_chk`` assert.
     - ``nonrep_late_viol`` (the violation reported before the read starts
       in even rounds and during the read in odd rounds, with the device
       model counting every read) and the mark cases of the ``spk_rob``
       unit test (a mark on a load behind an older incomplete entry, and a
       mark on an entry flushed the cycle before). ``nonrep_late_viol``
       passes at seeds 1, 2 and 3. At each seed all 8 violations were
       marked and restored at the head, 4 of them reported during a read,
       and every read was performed once. The unit test, which also marks a
       load in the cycle after the older store's completion report, the
       latest the interface allows, passes at seeds 1, 2, 3, 11, 12 and 13
   * - 54
     - Two device reads D0 and D1 of one region. D1 is reported with
       ``precise`` and marked, while the load-store unit holds the older D0
       for precise mode without a report of its own. The scan pointer stops
       at D0, which is never done, so D1 is never offered and precise mode
       never begins.
     - critical
     - The interface guide requires the load-store unit to report every
       load that it holds for precise mode, each with its own report, while
       precise mode is off. The block is unchanged, because the alternative
       needs a second prefix search over the ROB.
     - ``precise_two`` (two held loads of one region, each reported, in both
       orders and with an older region part-way through retire), which
       passes at seed 1. While precise mode is off, the testbench
       load-store model reports a held load as soon as it holds it, and again
       17 or more cycles after each report
   * - 55
     - A marked load becomes the oldest micro-op while precise mode is still
       off, the load-store unit starts the device read, and the offer of the
       marked entry then flushes it, so the read is performed twice.
     - critical
     - The interface guide allows a non-repeatable access to start only
       while ``spk_lsu_precise_rt`` is high and the load is the oldest
       micro-op, and states that a load reported outside precise mode is
       always flushed. ``a_nonrep_precise`` of ``spk_recover_chk`` asserts
       that ``lsu_spk_nonrep_rt`` never rises outside precise mode.
     - ``precise_busy``, ``precise_two`` and ``precise_irq``, whose device
       model fails on a second read, and ``nonrep_random``, all passing at
       seed 1
   * - 56
     - On the rerun after the precise entry, a branch of the load's region
       that took no slot on the first pass takes one. Its retire ends
       precise mode before the held device read reaches the head, and the
       load then waits for ever.
     - critical
     - The interface guide requires the load-store unit to report a held
       non-repeatable load again when ``spk_lsu_precise_rt`` falls before the
       access has started. Each round commits at least one checkpoint older
       than the load, so the read is performed within the 32 micro-ops of
       its region.
     - ``nonrep_rerun_branch`` (six rounds, in which branches behind a held
       FP divide take every slot, so that branch X of the read's region binds
       on the first pass and takes a slot on the rerun). Precise mode must
       fall before the read starts in at least one round, the testbench
       load-store model must report the read again, in the first cycle with
       precise mode off in even rounds and 12 cycles later in odd rounds, and
       that report must enter precise mode again. The read must be performed
       once, and every operand is checked. The test passes at seeds 1 to 7,
       with precise mode falling before the read in all six rounds.
       ``nonrep_random`` and the seed sweep pass with the same load-store
       model
   * - 57
     - A store completes after a younger load of its region and reports a
       violation with ``precise`` on it. A deadline at the load's own
       completion rejects this legal report, although the store keeps the
       region from retiring.
     - minor
     - The deadline of a report with ``precise`` is the completion report
       of the store that detects it, or the load's own completion when no
       store detects it. ``a_mark_deadline`` of ``spk_rob_chk`` checks the
       exact condition, that the search of the mark cycle stops at the
       marked entry or before it.
     - ``redirect_storm`` (its store model sends such reports) at the seeds
       of ``dv/top/tests.txt``, and the mark cases of the ``spk_rob`` unit
       test
   * - 58
     - In precise mode the load-store unit reports the device read at the
       ROB head with ``precise`` set. The head replay restores the
       retirement map from the load, the load is renamed again as the head
       and reported again, and nothing retires.
     - critical
     - The interface guide forbids ``precise`` on the oldest micro-op in
       precise mode, where the access is started instead.
       ``a_precise_report_head`` of ``spk_recover_chk`` asserts it.
     - ``make test``, whose every top-level test runs with
       ``a_precise_report_head`` bound
   * - 59
     - The interface guide, the counter table and the request-order table
       still described the immediate precise restore and its plain-replay
       fallback, ``storm_kinds`` required both outcomes, and the cover point
       of a serializing retire over an exception was reached only through
       that restore.
     - minor
     - The guides, the ``EXCEPTION`` counter row and ``storm_kinds`` were
       rewritten to the mark, and ``c_serial_over_exc`` is listed as
       unreachable with its reason.
     - ``redirect_storm`` at the seeds of ``dv/top/tests.txt`` and
       ``make coverage``
   * - 60
     - ``ADD x5, x0, x0`` is marked a move with source 0 = x0. x0 has no map
       entry, so x5 would be renamed to physical register 0, a free rename
       register, and ``ADD x6, x5, x5`` would read a stale or foreign value.
     - critical
     - Every copy of x0 is constant 0, never a move. Rename completes a move
       mark whose sources are all x0 or unused as constant 0.
       ``a_zero_move_const`` of ``spk_rat_chk`` asserts that such a move
       reaches RN2 as constant 0.
     - ``idiom_copy`` (ADD, OR and ADDI copies of x0 marked as constants and
       as moves, each with readers checked by the reference model), the
       ``spk_rat`` unit test and the assertion in every top-level test
   * - 61
     - The ROB commits the checkpoint slot of an idle close in the cycle in
       which the close writes it. The committed restart point is read from
       the slot before the write lands, so it takes the restart point of the
       slot's previous user, and a later restore of the committed checkpoint
       restarts decode at the wrong micro-op.
     - critical
     - ``spk_rat`` takes the restart point from the close itself when the
       committed slot is the slot that the close writes in that cycle.
     - the ``spk_rat`` unit test, which failed on it at 4 of 200 seeds before
       the fix and at none after it, and mutant m58
   * - 62
     - ``c.mv x5, x6`` expands to ``add x5, x0, x6``. A decoder that keeps the
       table order of the sources marks a move with x0 in source 0 and x6 in
       source 1, rename completes it as constant 0, and every reader of x5
       gets 0 instead of 7.
     - critical
     - The interface guide says that decode puts rs2 in source 0 for a move
       of ADD or OR with rs1 = x0. Rename also turns a move mark into
       constant 0 only when no source names a register, and otherwise lets
       the micro-op execute.
     - the ``spk_rat`` unit test (moves with x0 in source 0 and a register in
       source 1, expected to execute), ``a_zero_move_const`` and ``a_elim_mark``
       of ``spk_rat_chk``, and ``cosim`` of ``sw/bsearch.S`` and
       ``dv/tests/cases/cosim_idiom.S``, whose decoder swaps the sources
   * - 63
     - ``sub x5, x8, x8`` marked constant 0 and ``add x9, x16, x24`` share a
       group, with all three registers ready in bank 0. The eliminated
       micro-op takes a bank-0 port for a value that nothing reads, so the
       add waits a cycle and ``BANK_CONFLICT`` counts a stall.
     - minor
     - The sources of an eliminated micro-op leave RN1 as unused sources and
       take no bank port. ``a_elim_no_read`` of ``spk_rat_chk`` asserts it.
     - the ``spk_rat`` unit test, which expects unused sources on every
       eliminated slot, and the assertion in every top-level test
   * - 64
     - "Skips constants in every map-column update" can be read as skipping
       the whole update. A constant then replaces P in the retirement map in
       precise mode, P's bit stays set, P is not freed by a later
       retirement-map restore and leaks.
     - major
     - The microarchitecture guide says that only the constant's own part of
       an update is skipped, and that the register it replaces is cleared
       and uncounted as for any other new mapping. The design already did
       this.
     - the ``spk_live`` unit test (a model of the maps by logical register,
       with constant destinations and previous mappings and retirement-map
       restores), the ``spk_freelist`` unit test and ``reg_conserve``
   * - 65
     - The steering rule listed only ``UC_NOP`` and micro-ops with a
       decode-time exception as taking no queue write. For a DS group of an
       ALU micro-op, an eliminated ALU micro-op and another ALU micro-op, the
       queue of the third could not be decided.
     - minor
     - Eliminated micro-ops are listed with those that take no write and do
       not count in the alternation, as ``spk_dispatch`` already did.
     - ``idiom_steer``, which predicts the queue of every ALU micro-op in
       groups with constant writers, a ``UC_NOP`` and a decode-time exception
       at several queue counts, and the ``spk_dispatch`` unit testbench, whose
       steering model sees eliminated micro-ops in its random and directed
       groups. Passes
   * - 66
     - The guides gave no outcome for a constant mark on a load or a store,
       which would take an LQ or SQ entry and never execute.
     - minor
     - Rename ignores a mark on any class other than ``UC_ALU`` and
       ``UC_FPU``, and the micro-op executes.
     - ``reg_conserve`` and ``filter_safe``, whose decode stimulus puts marks
       on every class that takes no checkpoint and whose
       ``a_elim_as_marked`` expects the class rule
   * - 67
     - ``ADD x5, x0, x0`` is marked a move with source 0 = x0. x0 has no map
       entry, so x5 is renamed to physical register 0, a free rename
       register. ``x6 = x5 + x5`` reads a stale or foreign value or hangs,
       and the share count later frees register 0 while its new owner names
       it.
     - critical
     - Every copy of x0 is constant 0, never a move. Rename treats a move
       mark with source 0 = x0 as constant 0, and ``spk_rat_chk`` asserts
       that no such move reaches the map.
     - ``move_x0`` (ADD, OR and ADDI copies of x0 marked as moves and as
       constants, with readers checked by the reference model, and moves of
       the copy's destination) and the assertion in every top-level test.
       Fails, because a move of a constant reaches RN2 with ``move`` set
   * - 68
     - The share count cannot fit the retire free's +43.8 ps, so the free
       decision lands one cycle after retire. In precise mode ``li x5, 1``
       retires in t with previous mapping P7, and in t+1 an interrupt
       restores the retirement map from a column that still names P7. P7 is
       either lost for good or free while the rewritten committed
       checkpoint names it.
     - critical
     - The free decision is registered, and a restore in the next cycle sees
       the pending frees. A retirement-map restore frees them and leaves them
       out of the recount and the committed-checkpoint rewrite, and a
       checkpoint restore keeps them.
     - ``move_precise`` (an interrupt in precise mode and a mispredict
       restore in the cycle after a retire of an eliminated move and a
       writer, with conservation checked and every register handed out
       again) and ``reg_conserve`` with a retire followed by a restore.
       Both pass
   * - 69
     - ``mv x2, x1`` (x1 long ready in P) is eliminated in group G1. In the
       next cycle ``add x3, x2, x2`` in RN1 matches G1's destination in RN2,
       takes P and is marked not ready as for an allocating destination. The
       wakeup of P happened long ago, so the add waits forever and the ROB
       head stops.
     - critical
     - A source that takes a register through an eliminated move, in its
       own group or the group in RN2, takes the readiness and load
       dependence of the move's own source. RN2 keeps them for each
       eliminated move and snoops them while held, and only a match on an
       allocating destination is not ready.
     - ``move_read`` (readers in the move's group and the next, with the
       source written long before, around the move's RN1 cycle, while a
       bank conflict holds RN2, and by a load that misses and is cancelled).
       Fails on coverage of the write during the hold in RN2, and is listed
       in the README's known issues
   * - 70
     - ``ld x1`` allocates P and misses. A later group has ``mv x2, x1`` in
       slot 0 and ``li x1, 5`` in slot 1. The shared mark is a flop written
       at the end of RN2, so slot 1's overwrite clears P's speculative-map
       column, no checkpoint or retirement bit names P, the load's write is
       filtered, and ``add x3, x2, x2`` reads a stale bank value.
     - critical
     - The mark takes effect from the move's slot position. A younger slot
       of the same group that overwrites a name of the register leaves the
       column set, and a checkpoint taken inside the group after the move
       copies it set.
     - ``move_filter`` (that group with and without a branch in slot 2, the
       filter decision of the load's write and the operand check), which
       passes, and ``filter_safe`` with move marks in the groups
   * - 71
     - The invariant "share count equals retirement names less one" is false
       for a free register at reset, a register whose last name retired is
       neither free nor named while its free is pending, and "one or more
       in-flight micro-ops" drops the requirement's "exactly one", so an
       early free from a wrong previous mapping would pass the proof.
     - minor
     - Each name, from an allocation or an eliminated move, is in the
       speculative map or the previous mapping of exactly one ROB entry. A
       register is free exactly when it has no name, a pending free counts
       as named, and the count is retirement names less one when that map
       names the register and zero otherwise.
     - ``reg_conserve`` with the restated invariant, ``spk_conserve_chk`` in
       every top-level test, and ``move_share`` (one register named by x1
       to x31 and overwritten name by name, both names of a register
       overwritten in one retire group, squashed moves, a trap after a
       retired move), which passes
   * - 72
     - The rule "a move executes when its source is written by an older
       eliminated move of the group" is recursive, and it sets the group's
       register demand, bank pick and prefix take, all ahead of the
       freelist offer, so the plan's one added mux level understates the
       RN1 path.
     - major
     - The rule is decided from the marks and logical indices alone. A move
       executes when its source 0 is the destination of an older
       move-marked micro-op of the same group.
     - ``move_chain`` (chains of three moves in one group and across two,
       with ``ELIM_MOVE`` and ``MOVE_EXEC`` checked against the script),
       which passes, ``perf_move``, which compares both counters with the
       moves that the reference model renamed and executed and passes, and
       ``make sta``, which reports ``freelist_offer_rename`` at +88.2 ps
   * - 73
     - Slot 0 ``mul x1, x3, x4`` picks P40, whose ready bit is still set from
       its last owner, slot 1 ``mv x2, x1`` is eliminated, and slot 2
       ``add x5, x2, x2`` reads the ready table for P40 "like a map read".
       The add is ready at rename and reads P40's old value.
     - critical
     - A source through an eliminated move is not ready when the move's
       source resolves to an allocating destination of the group or of RN2,
       and reads the ready table only otherwise.
     - the ``spk_rat`` unit test (a source through an in-group move whose
       source takes an older slot's offer, expected not ready) and
       ``a_offer_not_ready`` of ``spk_rat_chk`` in every top-level test
   * - 74
     - Slot 0 ``ld x1`` allocates P and slot 1 ``mv x2, x1`` marks it. A mark
       update that clears on allocation after setting on a move leaves P
       unmarked, ``li x1, 5`` in the next group clears P's bit, and the
       load's miss result is filtered.
     - critical
     - The mark is cleared on allocation and on its free, and set again by a
       younger move of the same group.
     - the ``spk_live`` unit test (an allocation in slot 0 and a move of that
       register in slot 1, then an overwrite in the next group) and
       ``a_move_marks`` of ``spk_live_chk``
   * - 75
     - A checkpoint copied P's bit set because P was marked, P is freed and
       allocated again, and the stale bit breaks the exactness assertions of
       ``spk_live_chk`` and keeps filtering off P's next owner.
     - minor
     - A pending free is cleared from every checkpoint column, which is exact
       because no live checkpoint can name a register whose last name has
       retired outside precise mode.
     - the ``spk_live`` unit test, whose model compares every column bit
       exactly, and ``a_fire_fresh``, restated for marked registers
   * - 76
     - The guide recounted a retirement-map restore from the live column
       (registers) in one place and from the names of the retirement map in
       another. With x1 and x2 on P in bank 3 the column gives 1, two
       overwrites take 2, and the 6-bit count wraps to 63.
     - minor
     - The bank counts count names, and a retirement-map restore recounts
       them from the retirement map, with x0's entry counted in bank 0 as at
       reset.
     - the ``spk_freelist`` unit test (retirement-map restores with shared
       registers) and ``a_bank_names`` of ``spk_conserve_chk``, which
       compares every bank count with the names of the speculative map in
       every top-level test
   * - 77
     - Every free lands one cycle later, idioms or not, so a window short of
       free registers could lose rate on a stream without moves.
     - major
     - ``rand_stream`` is measured on the final RTL against the figures
       before the change.
     - ``make test TEST=rand_stream SEED=11``, which gives 5.415 micro-ops
       a cycle with 40.0% of sources ready and 0.718% bank-conflict stalls
       against 5.413, 40.1% and 0.676% before, with no cycle lost to free
       registers. The figures moved, so this finding is listed in the
       README's known issues
   * - 78
     - The registered free leaves the sum ``count + add - sub`` on the path
       from the late retire valid bits to the count flops.
     - major
     - ``make sta`` reports that path by name (``share_free_decision``).
     - ``make sta``, which reports ``share_free_decision`` at +518.5 ps
   * - 79
     - ``mv x2, x1`` waits in RN2 while x1's producer broadcasts, and the
       next group is ``mv x3, x2`` with ``add x4, x3, x3``. The add passes a
       move of its own group to the move in RN2, starts with an empty snoop
       entry and is woken only by the result.
     - minor
     - The inheritance select also names the RN2 move when the source passes
       a move of its own group whose source takes its register through that
       move.
     - the ``spk_rat`` unit test, which checks the inheritance select of
       every source against its model. No top-level test times the
       add's issue
   * - 80
     - With f0 to f31 on one register (count 31), six moves and six
       overwrites retire in one group, and a sum formed 5 or 6 bits wide
       wraps, so the register is freed early.
     - critical
     - The sum is formed 7 bits wide and signed.
     - the ``spk_share`` unit test, whose FP count reaches 31 with moves and
       overwrites retiring together, and ``a_fp_count_fits`` of
       ``spk_share_chk``
   * - 81
     - The ROB holds 224 micro-ops behind an unissued load, and the youngest,
       a branch with its own checkpoint, mispredicts. The flush id has the
       head's index and the other wrap bit, and ``!rob_older(id, flush_rob)``
       is true for the head, so the queues drop the load, the result
       registers drop a divide result of the head in the restore and flush
       cycles, and ``spk_recover`` takes the head's requests as flushed.
       Nothing retires again.
     - critical
     - Every compare against a flush id uses ``rob_at_or_after()``, which
       tests equality before the age order. The interface guide gives the
       test under Redirect.
     - ``full_rob_flush``, the ``spk_iq`` and ``spk_recover`` unit tests,
       ``make formal PROP=rob_age`` and the cover points
       ``c_full_rob_restore``, ``c_full_rob_result_restore`` and
       ``c_full_rob_result_flush``
   * - 82
     - A bound branch's restore point names a micro-op that has retired, one
       behind the head, and the ROB is full. The youngest micro-op, a branch
       with its own checkpoint, mispredicts on port 0 in the cycle that the
       bound branch mispredicts on port 1. The two points are a whole ROB
       apart and ``rob_older()`` holds neither way, so port 0 wins, its
       restore flushes nothing, and the bound branch's wrong path retires.
     - critical
     - A bound point at the other point's index with the other wrap bit is
       taken as the older, because no other point can lie that far back.
     - ``bound_point_full`` and the ``spk_recover`` unit test
   * - 83
     - In the state of finding 82, the bound branch mispredicts alone while
       a violation with ``precise`` set names the youngest micro-op, a load.
       The bound point is judged not older than the load, so the load is
       marked in the cycle that the restore flushes it.
     - minor
     - The bound point is compared with the load by ``rob_at_or_after()``.
     - ``bound_point_full`` (the ``a_mark_survives`` assertion) and the
       ``spk_recover`` unit test
