Spantik-PRF verification plan
=============================

Spantik-PRF is verified by self-checking SystemVerilog testbenches in
Verilator, with every bound checker of ``rtl/check`` compiled in. Expected
values come from one transaction-level reference model of rename, dataflow
and retire, written from the interface guide, never from the RTL. Stimulus
is random on fixed seeds (``$urandom``) with directed cases on top, and every
run starts from random initial state (``+verilator+rand+reset+2``). A
top-level test prints ``[<cycle>] ERROR: <message>`` for each check that
fails, and ends with ``TEST PASSED`` or
``TEST FAILED: <n> errors, the first at cycle <cycle>: <message>``. Every
test stops on a cycle watchdog rather than hanging.

Running the tests
-----------------

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make test``
     - every unit testbench and every top-level test in ``dv/top/tests.txt``,
       ending with the line ``N passed, N failed``
   * - ``make test TEST=rand_stream SEED=11``
     - one top-level test, with its output shown as it runs
   * - ``make test TEST=spk_rat``
     - one unit testbench
   * - ``make unit UNIT=spk_rat SEED=5``
     - one unit testbench on another seed
   * - ``make coverage``
     - every test again on coverage builds, then the line, branch and cover
       point report described under Coverage
   * - ``make sweep``
     - the top-level tests of ``dv/top/sweep.txt`` over their seed ranges,
       outside CI (see Seed sweep)
   * - ``make lint``, ``make elab``, ``make mutants``
     - the static checks and the mutation run described below

Each unit testbench builds once into ``build/unit_<unit>`` and the top-level
testbench once into ``build/top``, and the top-level tests are chosen with
``+TEST=<name> +SEED=<n>``. Each top-level run writes
``build/top/<test>_<seed>.log`` (``cosim_<seed>_<program>.log`` for cosim)
with its verdict beside it. A test that does not build, fails, or runs past
its wall-clock limit (``TEST_TIMEOUT``, 600 s by default) counts as failed.
Every line that a test prints starting with ``RESULT`` (a measured figure)
is repeated in the ``make test`` output.

Known failures
~~~~~~~~~~~~~~

A top-level run that fails in a known way is listed in
``dv/known_failures.txt``, with one line for each failure that it may
report. The line gives the run (``<test>:<seed>``, and ``:<program>`` for
cosim) and the message exactly as the test prints it after ``ERROR:``, with
the reason in a comment above it. A listed run still runs, and it is
reported on a line of its own and counted neither as passed nor as failed
only when all of the following hold:

* it ends on its own ``TEST FAILED`` line and the ``$fatal`` that follows
  it, with no other simulator error (a bound assertion among them),
* it prints an ``ERROR`` line for every error that ``TEST FAILED`` counts,
* every message that it prints has a line.

Any other failure of a listed run fails the run as it would without the
list. A time-out, a crash, a missing ``TEST PASSED`` or ``TEST FAILED`` line
and the cycle watchdog (``no retire for <n> cycles``, which the file may not
name) are never excused. A listed run that passes fails too, with a note to
take its lines out, and a listed message that a run no longer prints is
noted. The messages of ``rand_stream`` give each figure to four decimals,
so a line excuses only the figure that it names.

Unit testbenches
----------------

Only the hardest units get a testbench of their own. The others are covered
at the top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Checks
   * - ``spk_rat``
     - intra-group and RN1-against-RN2 dependences, x0, three checkpoints
       per group, branches that bind when no slot is left (the fourth branch
       of a group, a group that takes the last free slots, no slot free at
       all), ``UC_SYS`` and forced checkpoints that wait for a slot, a
       restore of a branch's bound slot while it is live and after it has
       committed, one-cycle restore of any slot, the retirement map, and
       constant marks of every kind in both files with readers in the same
       group, the RN2 group and the map, copies of x0 marked as moves, marks
       that must be ignored, and checkpoint and retirement-map restores of
       maps that name constants
   * - ``spk_freelist``
     - bank-balanced pick, allocation vectors returned by a restore, freeing
       at retire, no register lost or handed out twice, eliminated slots that
       request nothing, constant previous mappings that return nothing, and
       retirement-map restores of maps half or wholly made of constants
   * - ``spk_arb``
     - oldest-first grants, read sharing, partial advance, the
       three-reads-in-one-bank case over two cycles, history forwards from
       ``spk_bypass`` and hits that age out while AR waits, every operand
       routed only in its first RR cycle
   * - ``spk_prf_bank``
     - write order with a full queue, youngest-match forwarding, the room
       count, three or more writes to one bank while its queue is full
   * - ``spk_iq``
     - wakeup-select in consecutive cycles, load wakeup at the hit latency, a
       cancel of a source woken but not selected and of one woken before its
       queue write, a kill in the load shadow also through a child's
       wakeup, reissue after a kill, a cancel in a restore cycle and one for
       a squashed load, select withheld by bank room and port ready. A
       divide unit of 20 cycles on I3 and F1 drives divide ready, and the
       test fails when a divide reaches a busy unit. Directed cases cover
       divides every third cycle with divide ready high, divide ready low
       for 120 cycles, a divide killed in its load shadow and one flushed in
       PL (each followed by a divide in s+3), I2 and F0 issuing beside a
       busy unit for at least 40 cycles, and an FP-to-integer micro-op held
       by multiply bookings and selected two cycles after its first stall.
       A restore whose flush id is a whole ROB ahead of the head keeps the
       head's entry, its write, its micro-op in PL and its results in the
       restore and flush cycles
   * - ``spk_rob``
     - region retire, exception priority, fflags accumulation, previous
       mappings freed at retire, commit backpressure, the branch lookup of an
       entry that took no checkpoint at rename, also after a close marked it
   * - ``spk_live``
     - reference masks, the write filter, a checkpoint copied in the cycle of
       the write. A model of the maps by logical register checks every filter
       output and every column each cycle, with constant destinations and
       previous mappings in the groups and at retire
   * - ``spk_dispatch``
     - steering by queue rank, prefix advance, LSQ indices and credits, the
       restore point kept only for a branch or ``JALR`` without a checkpoint
   * - ``spk_recover``
     - request priority, precise mode entry and exit, interrupt acceptance,
       branches without a checkpoint: against the own-checkpoint branch of
       their slot on either resolution input, against a replay on the same
       slot in both age orders, bound to the committed checkpoint in and out
       of precise mode, and against an exception. The model orders requests
       by restore point, then micro-op age, then kind. Directed cases fill
       the ROB to 224 entries: a mispredict of the youngest keeps every
       request of the head, and a bound point whose micro-op has retired
       wins over the youngest branch and keeps the youngest load unmarked

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``rand_stream``
     - random micro-op groups at full width, mixed integer and FP, 40% of
       sources ready at rename, one conditional branch in 8.5 micro-ops and
       one branch or jump in 7.2 (see Throughput measurement), no
       mispredicts, execution models always ready
   * - ``redirect_storm``
     - mispredicts, memory-order replays (plain ones bound to a live
       checkpoint or to the committed checkpoint, and precise ones),
       exceptions, traps in precise mode, interrupts and serializing
       micro-ops together over 30,000 cycles, with random port backpressure,
       commit backpressure and LSQ credit holds. Loads return in 3 to 5
       cycles, or in 12 to 40 cycles for one load in ten, as variable-latency
       results without a load-miss cancel. Two branch-dense windows of 3,000
       cycles follow at full width, with nearly one micro-op in two a
       conditional branch or JALR, so that most decode groups carry three or
       more checkpoint takers. One micro-op in 30 is a divide there, and the
       divides queue behind the one divider and hold retire, so the
       checkpoint slots run out and later branches are bound. The test fails
       when no such group was taken, where ``MAX_CKPT_PER_GROUP`` is three
       or more when no RN2 group fired three checkpoints, and when these
       windows bound no branch for want of a slot or restored no mispredict
       from a bound checkpoint. When a restore kind has not been won by then,
       windows of 3,000 cycles follow, up to eight, each raising the rates of
       the events behind the kinds still missing (mispredicts, mispredicts
       of bound branches, replays, precise requests, faults, interrupts or
       ``UC_SYS`` micro-ops). The test prints the restores won by each event
       kind and fails when a kind or a kind of backpressure is missing
   * - ``cosim``
     - a program built with ``gcc-riscv64-unknown-elf``, replayed from an
       ISA simulator's commit log with random wrong paths (``PROG=``)
   * - ``same_reg``
     - every slot reads one register (no bank-conflict stall allowed)
   * - ``redirect_replay``, ``redirect_exc``, ``redirect_irq``
     - one recovery kind at a time under traffic
   * - ``b2b_alu``
     - two chains of 24 dependent ALU micro-ops on x5 and x6, interleaved in
       groups of one to four so that links fall on both ports of a pair and
       across IA and IB, in each of eight rounds. A held divide feeds both
       chain heads, so every link is in its queue before the chains wake.
       Every consumer must be presented in the cycle after its producer, and
       the test fails unless links on the other port of a pair, links across
       the queues, and links on each of I0 to I3 are all seen
   * - ``late_consumer``
     - consumers selected one and two cycles after the earliest
   * - ``steer_uneven``
     - groups of four ALU micro-ops, each renamed alone. The first goes to
       the queue of IA and IB with fewer entries (IA on a tie) and the rest
       alternate. The queue is judged by the port each micro-op issues on,
       with both queues empty, with twelve JAL micro-ops blocked in IA (I0
       and I1 held off) and with twelve multiplies blocked in IB (I3 held
       off). Then every integer port is held off while 80 ALU micro-ops
       arrive: IA and IB must both hold 32 when the ports are released, and
       all 80 must issue
   * - ``pair_bus``
     - multiplies and ALU micro-ops through IB, with I2 held off in even
       rounds so that every ALU micro-op of IB goes to I3. The execution
       model fails when a result bus carries two results in one cycle. The
       test counts the multiplies after which an older ALU micro-op was kept
       off I3 in the cycle that the multiply's result holds on int bus 3,
       and fails if there is none
   * - ``pair_div``
     - eight divides and eight FP divides a round queued behind busy
       dividers, among ALU and FP micro-ops that fill IB and the FP queue.
       In every cycle in which two or more ready ALU micro-ops (FP
       micro-ops) have waited in IB (the FP queue) for a cycle, I2 (F0) must
       present one. The test prints the gaps between issues on I2 and F0 and
       from each divide's result to the next divide, and fails if no such
       cycle came while a divider was busy, or if no divide was queued
       before the result of the one ahead of it
   * - ``pair_pick``
     - ready ALU and FP micro-ops at full width. In every cycle in which two
       or more have waited in IA, IB or the FP queue, both ports of the pair
       must present, the two micro-ops taken must be older than every one
       left waiting, and the two ports never present the same micro-op
   * - ``pair_f2i``
     - a ready FP-to-integer micro-op queued in IB behind two older
       multiplies and ahead of 8, 48 or 320 younger ones, with destinations
       x10 to x17 or, in one round of 320, x0. A multiply on I3 in cycle t
       holds int bus 3 in t+2, the bus cycle of an FP-to-integer micro-op
       presented in t+1 (design review, finding 40). Once such a booking
       keeps the FP-to-integer micro-op off I3, I3 must take it within two
       cycles, so its wait past its earliest presentation (queue write plus
       3) must not exceed the two older multiplies plus two cycles. Every
       cycle of the wait must have an older micro-op on I3 or follow a
       multiply on I3, and the test fails unless some cycle of the wait was
       kept off by a booking alone. The test prints the wait of each round,
       the cycle in which the ROB filled and the multiply throughput of I3
   * - ``hist_ds_hold``
     - IA and IB are filled with ALU micro-ops whose ports are held off, so
       the next integer micro-op waits in DS. A load (or an FP micro-op)
       writes x5 (f5) ahead of it, and its reader follows one group behind
       and sits in RR for at least 8 cycles. The gap after the producer grows
       over 24 rounds, so that the result is 3 to 10 cycles old when the
       reader is in AR. The test fails unless some round reads a result no
       older than ``hist_depth`` (4 in ``CFG_SERVER``) and holds RR for
       more than ``hist_depth`` + 1 cycles
   * - ``hist_realloc``
     - in each of 40 rounds a branch behind a chain mispredicts while its
       wrong path rewrites x5 to x8, and the correct path rewrites them and
       reads them at once. For every ready read in its first AR cycle, the
       test looks for an earlier owner's result on the same register. It
       prints the closest one and fails unless some read finds one within 16
       cycles. Closer reuse cannot happen, because a register is freed at
       retire or restore and its next owner writes back at least 9 cycles
       later
   * - ``hist_filtered``
     - a held divide writes x5 (f5), and its reader and a rewrite of x5
       share the next group. The divide is released as the group reaches
       RN1, AR or RR. In the last two cases no map names the divide's
       register by its write-back, so the write is filtered while the
       reader is still between rename and dispatch. The test fails unless
       some write is filtered that way
   * - ``hist_restore``
     - a held divide writes x5 and feeds a branch that mispredicts. A held
       FP divide writes f9 and a missing load x10, and they are released 0
       to 3 and 2 to 7 cycles after the divide. After a pause of 22 cycles
       the wrong path reads f9 and x5 in every group, and the first
       correct-path micro-op reads x10. The test fails unless some
       restore finds a ready reader of a result no older than ``hist_depth``
       in AR, some finds one in RR, and some correct-path read takes such a
       result
   * - ``hist_mixed``
     - the first and last slots of a group read x5 soon after it is
       written, and the four slots between read three registers of one bank
       two at a time, which holds the last slot in AR for three more
       cycles. The test fails unless some group reads x5 no older than
       ``hist_depth`` in its first slot and older in its last
   * - ``div_b2b``
     - eight divides and eight FP divides a round, ready and back to back,
       in four rounds, with nothing else on I3 and F1. A divide that has
       waited in its queue must be presented in every cycle whose
       divide-ready input three cycles before was high, unless a divide was
       presented on the port in one of the two cycles before. The test also
       fails unless some divide of each port is presented exactly three
       cycles after the result of the one before
   * - ``div_ready_low``
     - divide-ready is held low on I3 and F1 for 400 cycles while 24
       divides and 24 FP divides wait among multiplies, FP-to-integer, ALU
       and FP micro-ops, then toggles at random for 400 cycles. No divide
       may issue while the input is held low, I3 and F1 must keep
       presenting other micro-ops, and every divide must issue in the end
   * - ``mispredict_latency``
     - five mispredicts of a branch that holds its own checkpoint, each with
       a full decode queue and 200 micro-ops in flight. The first
       correct-path micro-op must enter RN1 2 cycles after the resolution
   * - ``mispredict_latency_bound``
     - the same for three branches that are bound, because one in four of
       the last 128 fillers is a branch and the slots run out. The restart
       is the micro-op after the bound checkpoint, which decode learns from
       ``bound_pt`` of the resolution and offers in the next cycle. The test
       checks the requirement of 2 cycles
   * - ``full_rob_flush``
     - a branch that mispredicts as the 224th micro-op of a full ROB, so that
       its flush names the head's index with the other wrap bit. The head (a
       load, a store, a ``UC_SYS``, a divide or an FP micro-op) is held in its
       queue by a low ready input until the flush cycle, or is a divide that
       has issued and returns its result in the restore or the flush cycle.
       The head must be presented, and every entry of the ROB and the correct
       path must commit exactly once, within fixed cycle bounds. Each case
       runs again with 223 micro-ops in flight. On the RTL before the flush
       compare was mended, every case with 224 micro-ops failed with nothing
       committed after the flush, and every case with 223 passed
   * - ``reset_mid``, ``reset_first``
     - reset in mid-traffic, and a decode group in the first cycle after it
   * - ``replay_repeat``
     - a load that runs ahead of an older store to its address is replayed,
       and the replay must not repeat for ever
   * - ``precise_drain``
     - a load waiting for an older store of its region to drain asks for
       precise mode, and the stream must retire
   * - ``nonrep_irq``
     - a device read in precise mode is performed once, and no interrupt is
       taken while ``lsu_spk_nonrep_rt`` is high
   * - ``same_ckpt_tie``
     - a mispredict and a replay restoring the same checkpoint in one cycle:
       the mispredict wins
   * - ``precise_trap_state``
     - after a trap in precise mode, a register written before the fault
       keeps its value through a later restore of the committed checkpoint
   * - ``wb_ar_rr``, ``mp_ckpt_stall``, ``replay_committed``,
       ``filter_ckpt``, ``wq_full_burst``, ``slot_reuse``
     - the corner cases below
   * - ``ckpt3_mispredict``, ``ckpt3_filter``, ``ckpt3_replay``,
       ``ckpt3_committed``, ``precise_retired_trap``,
       ``precise_retired_replay``, ``irq_region_retire``
     - the cases of three checkpoints a group and of precise-mode retire
       below
   * - ``bound_group4``, ``bound_live``, ``bound_committed``,
       ``bound_precise``, ``bound_tie``, ``bound_late``, ``bound_trap``,
       ``bound_stale_restart``, ``bound_point_full``
     - the cases of branches without a checkpoint below
   * - ``perf_counters``
     - every event counter against the testbench's own count, under
       mispredicts, replays, precise requests, exceptions, interrupts,
       serializing micro-ops and load-miss cancels, with random reads,
       presets, freezes and clears, some of them in the cycle of the event
       they count. It begins with accesses whose outcome is worked out by hand
       from the interface guide, and ends with a window of writers of each
       register class behind a held divide, so that rename runs out of
       registers, and a window of loads and stores with every LQ and SQ
       credit held back, so that rename runs out of credits
   * - ``perf_reset``
     - reset in mid-traffic with counter accesses in flight and presented
       while reset is asserted, then a read or a write of a counter in the
       first cycle after reset
   * - ``perf_bound_lsq``
     - the group [BEQ, LD] at the decode-queue head with no free checkpoint
       slot and no LQ credit, in four rounds. See Event counters below
   * - ``load_miss``
     - missing loads with a dependent in every stage from RN1 to DS at the
       cancel, dependents held off their port by a low ready or by an older
       micro-op, a dependent and a grandchild selected in the load shadow, a
       load whose address comes from a missing load, misses on both load
       ports in one cycle, and a cancel in the restore cycle of a mispredict
       that squashes the load. Each case is counted and must be reached
   * - ``load_to_use``
     - chains of hitting loads feeding ALU, store, load and FP micro-ops.
       Every dependent must be presented exactly ``lat_load`` cycles after
       its load, and the gaps are printed as a histogram
   * - ``load_stress``
     - mispredict traffic under backpressure with 30% of loads missing, and
       load hits presented at the hit latency whatever the bank room
   * - ``nonrep_store``
     - a store younger than a device read finds a violation on a load bound
       to the committed checkpoint while the read is in progress, in each of
       eight rounds. Odd rounds also raise an interrupt when the read starts.
       The violation marks the load, which must be restored from the ROB head
       in every round without an interrupt, and every micro-op of a round
       must commit exactly once. The prologue retires before the first round,
       so the read's region is the oldest when it asks for precise mode. See
       Device reads below
   * - ``nonrep_random``
     - the traffic of ``redirect_storm`` over 20,000 cycles, run on in steps
       of 5,000 cycles (at most four) until 20 stores were held back during a
       device read, with one load in 25 a device read and, after half of
       them, a store and a load before the next branch. See Device reads
       below
   * - ``precise_entry``
     - precise-mode entry and exit as the interface guide states them. Even
       rounds ask for precise mode while an older region waits on a held
       divide: the committed checkpoint must be restored at once (flush kind
       ``RK_EXCEPTION``) and flush that region, ``spk_lsu_precise_rt`` must be
       high in the cycle after the flush and stay high until the first
       checkpoint renamed after the entry retires, and must fall within two
       cycles after it. Odd rounds retire the first of two writers of x5
       alone in precise mode, in the middle of a region, and raise an
       interrupt before the second completes. The interrupt must be taken
       within four cycles, and the second writer, run again after it, must
       read the first writer's value through the retirement map
   * - ``precise_sys_close``
     - a device read enters precise mode, and its dependent ALU micro-op is
       the last in the ROB. A ``UC_SYS`` writing x17 follows after a gap
       that grows by one cycle in each of 48 rounds, so that in some round
       it reaches the decode-queue head in the cycle the last micro-op
       retires. No idle close may arrive while the ROB is empty, every
       UC_SYS must retire, and the test fails if no round reaches the case.
       See Idle close in precise mode below
   * - ``precise_busy``, ``precise_after_exc``, ``precise_two``,
       ``precise_irq``
     - a device read asks for precise mode behind a region part-way through
       retire, behind an exception, twice in one region, and with an
       interrupt pending. See Precise requests below
   * - ``nonrep_rerun_branch``
     - precise mode ends on the rerun before a held device read starts, and
       the read must be reported again. See Precise requests below

Reset is asserted alone, in mid-traffic, and followed by a decode group in
the first cycle after it ends.

Seed sweep
----------

The seed sweep runs the rate, recovery, load-miss, device-read and cosim
tests on many more seeds than ``make test``. It is not part of CI. You
start it with

.. code-block:: sh

   make sweep

which reads ``dv/top/sweep.txt``, a test list in the layout of
``dv/top/tests.txt`` in which a seed may be written as a range (``1-100``).
The top-level testbench is built once, four tests run at a time (``JOBS``,
or ``RUN_JOBS`` where it is set), and each run has a wall-clock limit of 900 s (``TEST_TIMEOUT``). The commit
log of each cosim program is made once and used for all of its seeds. Each
run writes its log in ``build/top`` as in ``make test``, and the sweep ends
with the ``N passed, N failed`` line of ``make test``. Known failures are
matched as in ``make test`` (see Known failures). To sweep other seeds, you
can pass a list of your own with
``python3 scripts/run_tests.py --list <file>``.

The sweep was last run on the RTL of this tree with move elimination, three
runs at a time on a loaded machine, and took 89 min. It ended with 261
passed and 2 failed, and 8 known failures that each reported only their
listed failures, with no operand or retirement mismatch. ``rand_stream``
misses the rate at six seeds (the figures are in the known issues of the
README). ``load_miss`` at seed 20 never reaches the case of a woken
dependent held off behind an older micro-op, and ``redirect_replay`` at seed
13 never has a mispredict meet a checkpoint in RN2 and a bank stall. The 2
failures were time-outs of ``redirect_exc`` at seeds 29 and 30 while the
machine was at a load of 37, and both passed in under a minute when run
again:

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Passed
     - Failed
   * - ``rand_stream``
     - 1 to 11
     - 5
     - 1, 2, 3, 5, 8 and 10 (rate under 5.4, known failures)
   * - ``redirect_storm``
     - 1 to 100
     - 100
     - none
   * - ``redirect_replay``
     - 1 to 30
     - 29
     - 13 (case not reached, known failure)
   * - ``redirect_exc``
     - 1 to 30
     - 28
     - 29 and 30 (time-outs, passed when run again)
   * - ``load_miss``
     - 1 to 20
     - 19
     - 20 (case not reached, known failure)
   * - ``nonrep_random``
     - 1 to 20
     - 20
     - none
   * - ``cosim``, ``sw/bsearch.S``
     - 1 to 20
     - 20
     - none
   * - ``cosim``, ``dv/tests/cases/cosim_bind.S``
     - 1 to 20
     - 20
     - none
   * - ``cosim``, ``dv/tests/cases/cosim_idiom.S``
     - 1 to 20
     - 20
     - none

A first sweep, on the RTL before the precise report became a mark, failed ``redirect_storm`` at seed 36 and
``nonrep_random`` at seeds 11, 12 and 20, each with ``replay of <load>:
flush RK_REPLAY from sequence <n>, expected the bound checkpoint at <m>``
and a flush older than expected. In every case a load marked in precise
mode reached the ROB head in the cycle in which a violation on a younger
load, bound to a live checkpoint, was due, and the block restored from the
marked load. The interface guide gives that head replay priority over the
violation (Recovery requests in one cycle), so the testbench was at fault.
Its flush check was corrected (see Restarts from the resolution), after
which every run of that sweep passed too. Each seed of ``cosim_bind.S``
restored 12 to 27 mispredicts from a bound checkpoint, and each seed of
``sw/bsearch.S`` 0 to 6. Note that ``redirect_storm`` prints the restores
won by each kind but not the pairs of kinds that met in one cycle, so the
sweep does not show which seeds reach ``c_irq_over_trap`` or
``c_irq_over_exc``. Only ``make coverage`` counts those.

Device reads
------------

The load-store model performs a device read only in precise mode, as the
oldest micro-op. A device load misses when it is presented, and asks for
precise mode with a violation report (``precise`` set) while precise mode is
off. The read starts once every older micro-op has been named by a taken
commit record and ``spk_lsu_precise_rt`` is high. The retire slots run ahead
of the commit port, and the retire of the first checkpoint after the entry
ends precise mode, so a read started from the retire slots could run outside
precise mode and be flushed by a later precise request. ``lsu_spk_nonrep_rt``
is high from the cycle the read starts until the commit port names the load,
and the data returns after ``device_cycles`` (20 in ``nonrep_store``, 16 in
``nonrep_random``).

While the input is high, a store that finds a violation on a load bound to
the committed checkpoint is held back: the model presents neither its
completion nor the violation. A load is bound to the committed checkpoint
when it has not retired and no region end lies between the oldest unretired
micro-op and the load. A load that the retire slots have shown, but no
commit record has named yet, is never bound to it, because outside precise
mode its region has retired and the committed checkpoint now ends that
region, and in precise mode it lies behind the ROB head.
In the first cycle with the input low, the oldest held store is completed,
together with its violation unless the load was flushed in the meantime.
In ``nonrep_random`` stores wait while an older device load has not started,
and a store completing during a read reports a violation on a load bound to
the committed checkpoint in 60% of cases.

``nonrep_store`` and ``nonrep_random`` check the following, and print the
counts:

* Every device read, counted by stream position, is performed exactly once,
  and the load retires without being flushed after its read started.
* No interrupt is taken while the input is high (checked in every test).
* Every held store is reported. A load that a restore squashes in the cycle
  of the report counts apart, because the block ignores a request for a
  squashed micro-op.
* When the model has the load bound to the committed checkpoint in precise
  mode at the report, the load must never retire. It must leave the ROB by an
  ``RK_REPLAY`` flush that names it while it is the oldest micro-op, or by an
  interrupt, a trap, a serializing flush or the replay of an older marked
  load, each of which flushes from the ROB head.
* Every other violation reported after a hold flushes its load two cycles
  later, by a replay or by an older request of the same cycle.
* Stores are held back at least once per round in ``nonrep_store`` and at
  least 20 times in ``nonrep_random``. At least one held violation is
  replayed, and in ``nonrep_store`` at least four loads are restored from the
  ROB head, one for each round without an interrupt.

The reference model follows precise mode from the flushes and the retire
slots. An ``RK_EXCEPTION`` flush starts it. The retire of a region end, an
``RK_TRAP`` flush and an ``RK_INTERRUPT`` flush end it, because the handler
runs outside precise mode. Note that the model turns precise mode on when
the flush output appears, one cycle after ``spk_lsu_precise_rt`` rises.

To show that the checks can fail, the hold was taken out of a scratch copy
of the model (``hold_store`` returning at once) while the block still
restored the retirement map for such a violation at once. With seed 1,
``nonrep_store`` then failed in rounds 1 to 7 (before the prologue was retired
first) and ``nonrep_random`` on several device reads, each performed twice,
because the violation flushed the read.

Precise requests
----------------

A violation report with ``precise`` set, presented outside precise mode,
marks its load and restores nothing at once. The ROB offers the marked load
as it offers an exception, and the block then restores the committed
checkpoint (flush kind ``RK_EXCEPTION``) from the ROB head and starts precise
mode, without a trap. Four directed tests check this at the ports with the
device-read model of Device reads, which fails on a second start of any
read. The model holds each device load's request back until the test lets it
ask, so the request comes in a chosen cycle. Each test checks every restore
that follows a request as follows:

* The flush has kind ``RK_EXCEPTION`` and ``flush.rob`` is the ROB head.
* The restore cycle comes after the request and after the load's region has
  become the oldest with every older micro-op completed, both seen no later
  than two cycles before the flush.
* No trap is presented with it.
* ``spk_lsu_precise_rt`` is low from the request until the restore and high
  in the cycle after the flush.
* The read starts after that flush, is performed exactly once, and its load
  retires without being flushed. No ``RK_REPLAY`` flush occurs, because no
  plain violation is reported.
* Every micro-op of the round commits exactly once, except a faulting one,
  which never commits.

An older region is left part-way through retire by a region of 21 completed
micro-ops behind a held divide. The commit port is held, the divide is
released, and retire stops after the two commit records that may wait. The
commit port is released 30 cycles after the request.

``precise_busy`` asks while the older region is part-way through retire, in
six rounds. The block must not restore before that region has retired. In odd
rounds a held divide sits ahead of the load in its own region and is released
30 cycles after the older region, so the restore must also wait for it.

``precise_after_exc`` asks behind an older micro-op E with an exception, in
six rounds of three forms: E has a decode fault behind a held divide in the
load's region, E is a store whose fault is reported 12 cycles after the
request, or E has a decode fault in an older region behind a held divide.
The first restore must follow E's exception and E's readiness. E must then
trap at the ROB head in precise mode (``RK_TRAP``, with its trap presented),
and the load must ask again after the trap and be read once after its own
restore.

``precise_two`` asks for two device loads of one region. The violation input
carries one report a cycle, so the two requests come in consecutive cycles,
the younger load's first in even rounds and the older load's first in odd
ones. Rounds 0 to 3 ask while an older region is part-way through retire and
rounds 4 to 7 while the loads' region is the oldest. One restore, judged
against the older load, must flush both, and each read is performed once.

``precise_irq`` asks with ``irq_spk_pending`` high in six rounds of three
forms: the interrupt rises with the request while the load's region is the
oldest, with the request while an older region is part-way through retire,
or five cycles after such a request. In the first form the first flush of
the load must be ``RK_INTERRUPT`` from the ROB head. In the other two nothing
may be flushed before the older region has retired, and the first flush is
the interrupt or the load's own restore. Every read raises the interrupt
again when it starts, so no interrupt flush may come two cycles after a cycle
in which ``lsu_spk_nonrep_rt`` was high, the interrupt must be taken after
the read, and every trap must be an interrupt presented with its flush.

``nonrep_rerun_branch`` makes precise mode end before the read is the
oldest micro-op, in six rounds. A held FP divide sits at the ROB head and 32
branches behind it take every checkpoint slot, so branch X, which sits
between a chain of five writers and the device read D, binds on the first
pass. The divide is released once X is renamed and D has asked. On the rerun
after the entry X takes a slot, and its retire ends precise mode while D
waits behind it. The model asks for a held device load in the first cycle in
which it sees precise mode off, because a load renamed in precise mode has
not asked before, and again more than 16 cycles after each request. Odd
rounds hold this request back for 12 cycles. Each round must bind X on the
first pass and give it a slot on the rerun, and the entry must pass the
checks above. Where precise mode falls after the entry and before the read
starts, D must be reported again before the read, that report must pass the
same checks with the fall as its start, and the read must follow it. The
test fails if this happens in no round, if either timing of the second
report is never seen, or if an operand is left unchecked.

A scratch copy of the testbench whose load-store model asks only from the
first instance of a device load at its stream position never reports D
again. With seed 1, ``nonrep_rerun_branch`` then stopped in round 0 with no
retire for 2000 cycles.

Run against a block that restores at once for such a request, or replays
the load while a region is part-way through retire, ``precise_busy`` with seed 1 failed in
every round, because the load was replayed (``RK_REPLAY``) two cycles after
the request while the older region was still part-way through retire. The
other three tests failed on the same restores, and ``precise_after_exc``
also on restores taken before the exception was known or before the held
divide completed.

Corner cases
------------

Each corner case of the requirements has a directed test that counts the
case, prints the count and fails when it is zero. The stage of a micro-op is
found through the probe points listed in the microarchitecture guide, and
every operand is checked against the reference model as in any other test.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - How it is reached and checked
   * - a producer writes back while its consumer is in AR, and while it is
       in RR
     - ``wb_ar_rr``
     - A divide (integer or FP) is held until its consumer fires from RN2 or
       advances from AR, so its result is in the WB registers while the
       consumer is in AR or in the RR register. Both stages must be seen.
   * - a mispredict arrives in the cycle of a checkpoint allocation and a
       bank stall
     - ``mp_ckpt_stall``
     - Groups read three registers of one bank and carry a branch, so RN2
       holds a checkpoint while a conflict holds back an AR slot. A winning
       mispredict must be presented in such a cycle. The 60 rounds outnumber
       the 33 checkpoint slots, so a slot lost by the restore stops rename.
   * - a replay is bound to the committed checkpoint
     - ``replay_committed``
     - A store is held until the branch before its load has retired (or
       retires in that cycle). The replay must restore the committed
       checkpoint, and the restore must name the committed slot.
   * - a suppressed write hits a register named by a checkpoint taken that
       cycle
     - ``filter_ckpt``
     - A held divide writes x5 in the cycle in which RN2 takes a branch's
       checkpoint and, in a younger slot, maps x5 anew (and in the cycle
       after, in other rounds). Only that checkpoint names the register. The
       write must be kept, and after the branch's mispredict restores the
       checkpoint a consumer reads x5 from the file.
   * - three or more writes target one bank while its write queue is full
     - ``wq_full_burst``
     - In each of 16 rounds, ALU writers of one bank, renamed one a group,
       wait on two held loads that miss: 8 or 10 writers on the first and
       12 on the second. The loads are released up to two cycles apart. The
       queue of each bank is modelled from the kept writes in WB. A fill is
       a cycle of three or more writes that leaves a queue at 8, counted
       once until that queue is empty again, so two fills are always
       separate bursts. The test prints the fills and fails if there are
       fewer than two. A cycle that would leave more than 8 entries, or a
       room output above the entries left, fails the test.
   * - rename takes a checkpoint slot in the cycle that a region commit
       frees it, and ROB entries in the cycle that they retire
     - ``slot_reuse``
     - Phases of 2,500 cycles alternate over 30,000 cycles. In even phases
       four micro-ops in ten are branches and ports I0 and I1 are held off
       in 70% of cycles, so every slot fills and rename stalls for one. Odd
       phases have few branches and many divides, so the ROB fills. The test
       rebuilds the slot queue from the free count, the commit list, the
       RN1 group and the idle close, and fails on a take that is not the
       queue tail, a take onto the committed slot, a commit out of order, a
       free count that differs from the queue, or a group larger than the
       free ROB entries plus the retiring ones. It counts the takes with no
       slot free that a commit of the same cycle allows (after a stall, and
       with two checkpoints in the group), those met in that cycle or the
       next by a mispredict, by a replay bound to the committed checkpoint
       or by an interrupt, and the
       groups that fill a full ROB as it retires, also across the index
       wrap. Each count must be above zero. The test asks for the replay
       in half of the reuse cycles and the cycles after them, on a load that
       has run behind a store still outstanding. Stores complete up to 30
       cycles after issue, so that such a store is often found.

Three checkpoints a group and precise-mode retire
-------------------------------------------------

Rename takes up to three checkpoints a group, and a micro-op that takes none
is bound to the nearest older checkpoint, which can be one of the three of
its own group. The tests below find the checkpoint slot of each micro-op in
``rat_all_group_rn2`` (fields ``ckpt_valid``, ``ckpt`` and ``bound``) in the
cycle its group fires, and the restore in ``rcv_all_restore_rs``. Each one
counts its case, prints the count and fails when it is zero. Register
conservation, the filtered-read check and the operand and retire checks of
the reference model stay on.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - How it is reached and checked
   * - a mispredict of a taker of a three-checkpoint group, restored while
       RN2 holds the next group's checkpoint and AR a bank conflict
     - ``ckpt3_mispredict``
     - A group of three branches, each followed by a writer of x20, x21 or
       x22, has its first, second or third branch mispredict behind a chain
       of one to four ALU micro-ops. Its wrong path and the correct path
       carry groups that read three registers of one bank and hold a
       branch. The restore must name the slot that RN2 gave the branch, and
       the correct path reads x20 to x22 as that checkpoint maps them. The
       test needs a restore of a third checkpoint, and a three-checkpoint
       mispredict that arrives while RN2 holds a checkpoint and AR a bank
       conflict, so that the restore meets that checkpoint allocation. The
       count of restore cycles that still show both is printed for
       information.
   * - a write whose register is named by the third checkpoint taken in its
       WB cycle
     - ``ckpt3_filter``
     - A held divide writes x5 as the group that takes three checkpoints
       fires (or in the cycle after), and the group maps x5 anew behind its
       third branch, so only the group's checkpoints name the register. The
       write must be kept. The third branch mispredicts, and the correct
       path reads x5 from the file after the restore.
   * - a memory-order replay bound to the third checkpoint of a group
     - ``ckpt3_replay``
     - A store is held until a younger load to its address has run. The load
       follows the three branches of one group, in that group or in the next.
       The load must enter RN2 bound to the third branch's slot, and the
       replay must restore that slot.
   * - a replay bound to the committed checkpoint while a group takes three
       checkpoints
     - ``ckpt3_committed``
     - The branch before a store and its load retires, and nine groups of
       three branches follow the load. Once the load has run, the store is
       let go in a cycle in which RN1 takes three takers, so that RN2 fires
       them as the violation is reported. The restore must name the
       committed slot, and the store must commit once.
   * - a trap in precise mode after micro-ops retired since the committed
       checkpoint
     - ``precise_retired_trap``
     - A faulting load behind one or two writers of x5 and x6 enters precise
       mode through the committed checkpoint. The writers run again, retire
       one by one, and the load traps at the ROB head. The handler reads x5
       and x6, which must hold the writers' values, and writes 21 other
       registers. Register conservation catches a register of the retirement
       map that the trap freed.
   * - a precise-mode replay bound to the committed checkpoint after a
       micro-op retired
     - ``precise_retired_replay``
     - A device read enters precise mode. The read and a writer retire, then
       a held store is let go and finds a violation on a younger load of the
       same region, which marks the load. The first restore after the report
       must wait until the load is the oldest micro-op and must then restore
       the retirement map with kind ``RK_REPLAY``, naming the load as the
       oldest flushed micro-op. The load must not retire before it. The
       read, the writer, the store, the load and its reader must each commit
       exactly once, the read must be performed once, and every one of the
       ten rounds must reach the case.
   * - an interrupt accepted in a cycle in which a complete region is ready
       to retire
     - ``irq_region_retire``
     - A region of a held divide, a store, its reader and a branch is
       followed by a second region with a store. Four calibration rounds
       measure how many cycles after its last result a completed region
       retires at the earliest. In the other 36 rounds the interrupt is
       raised 0 to 11 cycles after the divide is let go. The case is reached
       when the interrupt restore finds the head region complete for at
       least that many cycles. No micro-op may retire in any restore cycle,
       and every store must commit exactly once.

Branches without a checkpoint
-----------------------------

A conditional branch or JALR takes a checkpoint slot only if one is free and
its group has taken fewer than three. Otherwise it is bound to the nearest
older checkpoint, or to the committed checkpoint, and rename goes on. Its
mispredict restores that checkpoint with flush kind ``RK_BOUND``, and the
flush names the branch in ``branch_rob`` and ``branch_ftag``. The testbench
follows this rule in every test:

* A branch is bound when it enters RN2 without ``ckpt_valid``. A branch may
  do so only when the older takers of its RN2 group number three, or when
  the free count that RN1 saw in the cycle before (``probe_slot_free_rn1``)
  was no larger than those takers. The check is left out in the cycles next
  to a restore. A ``UC_SYS`` micro-op never enters RN2 without a checkpoint.
* An issued ``UC_BRANCH`` or ``UC_JALR`` must carry ``ctl.bound`` exactly
  when it entered RN2 bound.
* Of the mispredicts presented in one cycle, the one whose restore point is
  oldest wins, and of one restore point the oldest branch. A branch with
  its own checkpoint restores after itself. A bound branch restores after
  its bound checkpoint, or at the ROB head when that is the committed
  checkpoint or, in precise mode, the retirement map. A violation competes
  by the same rule.
* The winner of an ``RK_BOUND`` restore must be a bound branch. Its flush
  must start at the micro-op that the rule gives and name that branch.
  Decode offers the micro-op after the bound checkpoint as a new stream from
  the restore cycle on, and fetches the branch once more on its correct
  path.

The directed tests below find the checkpoint of each micro-op in
``rat_all_group_rn2`` (``ckpt_valid``, ``ckpt`` and ``bound``) and the
restore in ``rcv_all_restore_rs``, as the tests of three checkpoints a group
do. Each one counts its case, prints the count and fails when it is zero.
Every round also checks how often each marked micro-op committed (a
retired micro-op once, a wrong-path store never), and the operand and retire
checks of the reference model and register conservation stay on.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - How it is reached and checked
   * - a fourth branch in one group
     - ``bound_group4``
     - Three branches and a fourth one that waits on a held divide are
       renamed in one group, with a writer of x20 between the third and the
       fourth in odd rounds. The fourth must enter RN2 bound to the third
       one's slot. Its mispredict must restore that slot and flush from the
       writer or from the branch itself, and a reader of x20 on the correct
       path checks the writer's value.
   * - a bound branch mispredicts while its checkpoint is live
     - ``bound_live``
     - An FP divide holds retire while 32 branches take every slot. A
       writer, a store and a branch that waits on a held divide follow, and
       the branch must be bound to the slot of the 32nd branch. Its
       mispredict must restore that slot and flush from the writer. The
       writer, the store and the branch commit once, and the store on the
       wrong path never.
   * - a bound branch mispredicts while bound to the committed checkpoint
     - ``bound_committed``
     - As ``bound_live``, but the FP divide is let go first, and the branch
       resolves only once the 32nd branch has retired and holds the
       committed checkpoint. The restore must name the committed slot and
       flush from the ROB head, which is the writer.
   * - a bound branch mispredicts in precise mode
     - ``bound_precise``
     - A device read enters precise mode. The read and a writer of x5
       retire, while the first of four branches in a group waits on a held
       divide, so that precise mode stays on. The fourth branch reads a
       held missing load and mispredicts. The restore must take the third
       branch's slot while ``spk_lsu_precise_rt`` is high, and the read must
       be performed once. Every precise-mode entry restores the committed
       checkpoint and frees every other slot, and the first checkpoint taken
       after it ends precise mode when it retires, so a bound branch in
       precise mode is always bound to a live checkpoint.
   * - a checkpoint's own branch and a younger branch bound to it mispredict
       in one cycle, in both orders of the two resolution inputs (design
       review, finding 44)
     - ``bound_tie``, rounds 0 and 1 of four
     - The third taker of a group mispredicts, and the fourth branch, on its
       wrong path and bound to its slot, mispredicts in the same cycle. Both
       wait on one held divide. The execution model puts the older
       resolution on input 0 and then on input 1. The restore must be the
       third taker's own (``RK_MISPREDICT``), flushing from the micro-op
       after it.
   * - a bound branch and a replay bound to the same checkpoint in one
       cycle (finding 44)
     - ``bound_tie``, rounds 2 and 3 of four
     - A held store is let go in the cycle that a bound branch mispredicts,
       and finds a violation on a load bound to the same checkpoint. When
       the branch is older, the restore must be ``RK_BOUND`` from the
       branch, and when the load is older, ``RK_REPLAY`` from the load. The
       store must commit once.
   * - a resolution presented in the completion cycle of a bound branch
       whose region is otherwise complete (finding 46)
     - ``bound_late``
     - The fourth branch of a group (a JALR in odd rounds) waits on a held
       divide while its own wrong path, a store, an ALU micro-op and a
       branch that takes the next checkpoint, completes. The resolution
       must come in the branch's result cycle, the restore must be
       ``RK_BOUND`` from the branch, no micro-op of the region may retire,
       and the wrong path must never commit.
   * - a restore of the committed checkpoint in the first region after a
       trap in precise mode (finding 42)
     - ``bound_trap``
     - A faulting load enters precise mode, its writer of x5 runs again and
       retires alone, and the load traps at the head. In the handler's
       first region, a replay bound to the committed checkpoint, an
       exception, or an interrupt (in turn) must restore the committed
       slot, and every reader of x5 in the handler must take the writer's
       value.
   * - a restart offered in the flush cycle of an older restore (finding 47)
     - ``bound_stale_restart``
     - Two branches wait on one held divide. Ba reads it directly and
       resolves in cycle t, and Bb reads it through an ALU micro-op and
       resolves in t+1. Each is the fourth branch of its group, so each is
       bound to the third taker's slot. In rounds 0, 2, 4 and 6 Bb is older
       and bound to the older checkpoint, with Ba on its wrong path, so both
       restore and the stale restart of Ba is offered in Bb's flush cycle.
       In rounds 1, 3, 5 and 7 Bb is on Ba's wrong path and is squashed by
       Ba's restore, and no second flush may follow. In rounds 8 to 13 a
       load on the bound branch's wrong path is replayed one cycle ahead of
       the branch's resolution, in the issue cycle of the ALU micro-op that
       the branch reads, while an older store is held. The replay restart
       is offered in the branch's flush cycle. Decode in this test turns to a
       new restart only after the cycle in which it saw the flush, which the
       interface allows. Every correct-path micro-op must commit once and
       the wrong paths never.
   * - a bound branch whose point has retired, with the ROB full up to a
       micro-op 224 entries after that point
     - ``bound_point_full``
     - The third taker O of a group retires while B1, the fourth branch and
       bound to O's slot, waits on a held divide at the ROB head. B1's wrong
       path fills the ROB to 224 entries, or 223 in half the rounds. Its
       youngest micro-op is either a branch B0 with its own checkpoint,
       which mispredicts in B1's cycle, or a held load for which a report
       with ``precise`` set arrives in that cycle. B1's resolution comes on
       input 1 and then on input 0. The restore must be ``RK_BOUND`` of O's
       slot, which is the committed slot, with ``flush.rob`` at the head, one
       after O, and ``rcv_rob_mark_rs`` must not mark the load. No other
       flush may follow and precise mode must stay off.
       The restart must enter RN1 two cycles after the resolution, and a
       correct path of 224 more micro-ops must commit once while the wrong
       path never does.

The first seven were run on the RTL before branches could bind, and every
one of them except ``bound_trap`` failed, on the binding check or on the
restore. All eight pass at seed 1. In ``bound_stale_restart`` at seed 1,
10 stale groups were offered and taken in a flush cycle, four of Ba and six
of a replay.

``bound_point_full`` was also run on the RTL from before a retired bound
point was taken as the older of two points a whole ROB apart. With 224 in
flight and B1's resolution on input 1, B0 won with ``RK_MISPREDICT`` and a
``flush.rob`` one past the youngest micro-op, which flushed nothing, and
B1's wrong path retired. With the precise report, ``rcv_rob_mark_rs``
marked the load in the restore cycle. The rounds with B1 on input 0 and
both branches, and every round with 223 in flight, passed there.

Retire limit
------------

The ROB retires up to its limit, which it sets after the last region end
older than the oldest entry that is not done or holds an exception. The
tests below check the two places where that limit must stop short of done
regions, and the case in which every entry is done. Each one counts its case
and fails when a round misses it. The operand, retire and commit checks of
the reference model stay on, and so do the checks of every flush.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - How it is reached and checked
   * - a completed ``UC_SYS`` whose younger region completed first
     - ``retire_sys_younger``
     - A held divide closes its region ahead of a ``UC_SYS`` that writes
       x17, and the region behind it (two FP adds, the second reading the
       first, and a branch) completes while the divide is held, so the
       ``UC_SYS`` cannot issue. Released, the divide's region retires, and
       the ``UC_SYS`` issues and completes after the younger region. The
       first copy of the younger region must never retire. Its retired
       copy must have issued after the serializing restore, a reader of
       x17 and the FP results follows, and the ``UC_SYS``, each FP add and
       the branch must each commit exactly once. All 12 rounds must reach
       the case.
   * - an interrupt accepted with two done regions at the ROB head
     - ``retire_irq_two``
     - Two regions with a store each (a held divide, a store and a branch,
       then an ALU micro-op, a store and a branch) complete together when
       the divide returns. Four calibration rounds measure how soon they
       retire. In the other 32 rounds the interrupt is raised 0 to 7 cycles
       after the divide is let go. The case is reached when the interrupt
       restore finds both regions done for at least that many cycles. No
       micro-op may retire in a restore cycle, every store and branch must
       commit exactly once, and the stores counted on the commit port must
       equal the stores of the stream.
   * - a full ROB of done regions with an empty open region
     - ``retire_full_rob``
     - A held divide heads 224 micro-ops in regions of 8 to 11 that end
       in a branch, with integer and FP writers alternating. Once the ROB is
       full and every entry but the divide is done, the divide is let go.
       The whole ROB must retire within 400 cycles. All four rounds must
       fill the ROB.

Restarts from the resolution
----------------------------

Decode restarts from the resolution ports for every mispredict, bound or
not. The testbench decode model sees only the two resolution inputs and the
flush output, and follows this rule:

* Of the mispredicting resolutions presented in cycle t, the one with the
  oldest restore point wins. The restore point of a branch with its own
  checkpoint is the branch, and that of a bound branch is ``bound_pt``
  (``rob``, or the committed checkpoint, which is older than every live
  one). Of one restore point, the older branch wins. The model orders the
  points by the sequence numbers of the micro-ops that ``ftag`` and
  ``bound_pt.ftag`` name, not by ROB id, because a point that has retired
  can be 224 entries behind the youngest micro-op, where ``rob_older()``
  holds in neither order.
* A resolution presented in t+1 is followed only if its branch is not
  younger than the restore point of the one followed in t, and none is
  followed for a branch that the flush of the current cycle squashes. The
  testbench finds those with its own form of the rule of the interface guide
  (Redirect). An id is at or after ``flush.rob`` when it lies 0 to 223
  entries beyond it, counted modulo 448, so the head of a full ROB, which
  lies 224 entries behind it, stays in flight.
* Decode offers the restart as a new stream from the cycle after the
  resolution. For a branch with its own checkpoint this is the micro-op
  after the branch. For a bound branch it is the micro-op after the one
  named by ``bound_pt.ftag``, or that micro-op itself when ``bound_pt.at``
  is set, and the branch is fetched once more on its resolved path. The
  fetch tag is looked up by its whole value, rebuilt from the branch's own
  tag, because the 11 bits wrap within the stream. The micro-op after it
  is the one in flight behind it, so after a taker that was corrected it
  lies on the corrected path.
* An ``RK_MISPREDICT`` or ``RK_BOUND`` flush is no restart. After any other
  flush, decode restarts from ``flush.rob`` as before.

Each followed resolution is compared with the reference model, which picks
the winner from its own account of regions and checkpoints. The two must
name the same branch, and for a bound branch the restart must be the first
micro-op that the model expects the restore to flush. A flush must come two
cycles after every followed resolution, because the block restores for it
or for an older request. A branch fetched on its resolved path stays
corrected until that flush shows that the block kept the restart, so a
restart that loses to a replay fetches it on the resolved path again. The
branch unit model returns ``bound`` and ``bound_pt`` exactly as the issue
port carried them.

Because no restart comes from an ``RK_BOUND`` flush any more,
``bound_stale_restart`` no longer requires a stale group in the flush cycle
of the second restore. It still checks both flushes and the commits of
every round.

In precise mode a violation on a load bound to the committed checkpoint
causes no flush two cycles later. The reference model marks the load, and
the restore must come as an ``RK_REPLAY`` flush from the ROB head once the
load is the oldest micro-op. That replay wins over every request of a
younger micro-op in its restore cycle, so a violation on a younger load
that is due in the same cycle is squashed and not checked for a restore. A
marked load must never retire. The load-store model reports every violation
at once, also while ``lsu_spk_nonrep_rt`` is high, and fails when a device
read starts a second time. Only ``nonrep_store`` and ``nonrep_random`` still hold such a store
back until the input is low, which the interface allows.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - How it is reached and checked
   * - a younger bound branch resolves in t and an older one bound to the
       same checkpoint in t+1
     - ``restart_next_cycle``, even rounds
     - The third taker of a group is followed by a writer of x10 from the
       held divide, Ba, which reads x10, and Bb on Ba's wrong path, which
       reads x8. Both are bound to the third taker's slot. The restore of
       Bb must flush from the writer, and no flush may follow for Ba, which
       that restore squashes. Every correct-path micro-op must commit once,
       so a restart followed twice shows as a second commit.
   * - the same with the older branch bound to an older checkpoint
     - ``restart_next_cycle``, odd rounds
     - Ba ends its group, and its wrong path holds three takers and Bb, so
       Bb is bound to a younger slot. Both restores must happen, Bb's in
       t+1 and Ba's in t+2, and decode must follow both.
   * - a bound mispredict and an older load's violation in one cycle, the
       replay's checkpoint older
     - ``restart_replay``, rounds 0, 3, 6 and 9
     - A held store is let go in the cycle in which Bb, bound to the third
       taker of the next group, mispredicts, and it finds a violation on a
       load bound to the group before. The restore must be ``RK_REPLAY``
       from the load, and the takers between the load and Bb must commit
       once, although decode had turned to Bb's restart.
   * - the same with the branch's checkpoint older
     - ``restart_replay``, rounds 1, 4, 7 and 10
     - The load is on Bb's wrong path behind a taker. The restore must be
       ``RK_BOUND`` from Bb, and the load must never commit.
   * - the same with one checkpoint for both
     - ``restart_replay``, rounds 2, 5, 8 and 11
     - The load and Bb are bound to one slot and the load is older. The
       restore must be ``RK_REPLAY`` from the load.
   * - an older bound branch and a younger branch with its own checkpoint
       resolve in one cycle
     - ``restart_own_bound``, rounds 0, 1, 4, 5 and so on
     - The older branch is the fourth of its group and ends it, and the
       younger starts the next group on its wrong path. The restore must be
       ``RK_BOUND`` from the older branch, with the older resolution on
       input 0 and then on input 1.
   * - an older branch with its own checkpoint and a younger bound branch
       resolve in one cycle
     - ``restart_own_bound``, rounds 2, 3, 6, 7 and so on
     - The younger branch is bound to a slot taken on the older one's wrong
       path. The restore must be ``RK_MISPREDICT`` from the micro-op after
       the older branch.
   * - a violation on a load bound to the committed checkpoint before and
       during a device read at the ROB head in precise mode
     - ``nonrep_late_viol``
     - A device read waits in precise mode behind a held divide, with a
       held store and a load of the store's address behind it. In even
       rounds the store is let go before the read starts, in odd rounds
       while it is in progress. The load must be restored at the head, the
       read must be performed once and retire, and the store and the load
       must commit once.
   * - the replay of a marked load at the ROB head and a plain replay of a
       younger load bound to a live checkpoint
     - ``restart_head_replay``
     - In precise mode a held divide keeps the marked load from the head,
       and a younger load L2 is bound to the checkpoint of a branch between
       them. Round 0 presents no violation on L2 and measures how many
       cycles after the last older retire the head replay restores. The
       other rounds present the violation on L2 in the cycle after the
       divide is let go, or one or two cycles after the last older retire,
       so it comes before, in the same restore cycle as and after the head
       replay. No plain replay of L2 may restore in or after the cycle in
       which the head replay is due, and every micro-op of the round must
       commit once.

Each test prints how many resolutions decode followed and left by the rule,
counts its cases, and fails when a case was never reached.

Constant registers
------------------

The reference model completes a marked micro-op at rename by the rules of
the interface guide (Idiom marks) and expects it never to reach an issue
port or present a result. Its readers must receive the constant's value on
their issue port, from the model's own table of the five values. The random
recovery tests (``redirect_storm``, ``redirect_replay``, ``redirect_exc``,
``load_miss`` and ``nonrep_random``) mark a share of their micro-ops as
constants, as copies of x0 marked as moves, as moves that execute and with
marks that rename must ignore, each with readers close behind (about 12% of the micro-ops carry a mark,
``idiom_pm`` of the stream, and about 9% are eliminated). The marks halve
the bank conflicts of these streams, so the redirect tests with marks
run up to four more windows of 5,000 cycles while a
mispredict that meets a checkpoint in RN2 and a bank stall has not been
seen. ``rand_stream`` keeps its stream unmarked and prints its count of eliminated
micro-ops, which must be zero.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``idiom_read``
     - each of the five constants read in its own group, in the group behind
       it while it is in RN2, and from the map, on every port class. A group
       whose sources are all constants, x0 or unused must take no bank read
       in its first RR cycle, and a group that reads registers is the
       positive control
   * - ``idiom_copy``
     - ADD, OR and ADDI copies of x0 marked as constants and as moves, with
       the reader ``x6 = x5 + x5`` of the design review, an FP copy of x0 and
       moves of registers, which must execute
   * - ``idiom_prev``
     - constants and registers overwriting each other on two integer and two
       FP names, with constant previous mappings checked at RN2 and at
       retire, and enough other writers that each file allocates at least
       twice its register count
   * - ``idiom_mispredict``
     - a branch checkpoint that names constants and a correct path that
       reads them, with wrong paths that write registers or other constants,
       and the reverse case
   * - ``idiom_trap``
     - a trap in precise mode that restores a retirement map naming four
       constants, which the handler then reads, and in odd rounds an
       interrupt that restores the rewritten committed checkpoint
   * - ``idiom_conflict``
     - a constant writer and a checkpointing branch in a group held in AR by
       a bank conflict, and a restore of that checkpoint
   * - ``idiom_ignored``
     - marks with destination x0, on a ``UC_NOP``, with an index outside the
       table and on moves of registers, each of which must execute
   * - ``idiom_steer``
     - DS groups that mix ALU micro-ops with integer and FP constant writers,
       a ``UC_NOP`` and a decode-time exception at varying slots, including a
       group that is eliminated whole. They run with both queues empty, with
       IA or IB holding twelve blocked entries and with IA or IB full. The
       testbench predicts the queue of every ALU micro-op from its own count
       of IA and IB by the steering rule and compares it with the queue write
       at DS and with the issue port
   * - ``cosim`` of ``dv/tests/cases/cosim_idiom.S``
     - every constant idiom of the RV64GC list, readers in the same group,
       the next group and later, idioms on wrong paths and around
       mispredicts, copies of x0 and moves, FP readers that check the
       NaN-boxing, and constants stored to memory and read back, at seeds 1
       to 3
   * - ``cosim`` of ``dv/tests/cases/cosim_move.S``
     - move chains in one decode group and across groups, overwrites of a
       move's source and destination in either order next to the move and
       behind a divide, a shared register kept through a loop that
       allocates the others again, FP moves, moves on both paths of
       data-dependent branches and behind replayed loads, some of them in
       precise mode, at seeds 1 to 3. The program header asks for load
       replays (``cosim-replay-pm``) and a share of precise replays
       (``cosim-precise-pct``), and every eliminated correct-path move is
       checked against the log

Every test checks each operand against the reference model with register
conservation on, and ``perf_counters`` checks ``ELIM_CONST`` against the
count of its script and of the testbench probes.

The reference model decides move elimination itself, from the rename groups
that it sees enter RN2 and the group rule, and checks the destination tag,
``elim`` and ``move`` of every move at RN2, the ``move`` bit at retire, that no
eliminated move issues, and every reader through any number of moves
against the value and timing of the real producer. The random recovery
streams (``redirect_storm``, ``redirect_replay``, ``redirect_exc``,
``redirect_irq`` and the others with idiom marks) follow a move with a chain
of two or three moves or with overwrites of its source and destination in
either order, next to it or a few micro-ops later, in both files.
``rand_stream`` draws no move, so its stream is unchanged.

Move elimination
----------------

The move tests decide in the testbench, from the marks and logical indices
of each rename group, which moves rename must eliminate and which must
execute under the group rule. In the first RN2 cycle of every micro-op they
compare the destination of an eliminated move with the tag that its source
0 names, and every source and previous mapping with the renamed
destination of its writer, so a reader through a move must name the
move's register. A source that reaches a register through an eliminated
move must be ready at rename when the register was written more than ten
cycles earlier. The tests follow the names that the retirement map holds
for each register from the retire slots, and fail when rename hands out a
register that a retired name still holds, or offers one earlier than two
cycles after the retire that freed it. The retire slots must carry
``move`` exactly for the eliminated moves that name a register, and no
eliminated move may reach an issue port. Each test writes every logical
register of both files at its end until rename has handed out every
register again, and fails if it cannot.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``move_x0``
     - ADD, OR and ADDI copies of x0 marked as moves and as constants, with
       readers in their own group and the next, a move of the copy's
       destination in the same group (which executes when the copy carries
       a move mark) and moves that take constant 0 in the next group
   * - ``move_read``
     - readers of an eliminated move in its own group and in the group
       behind it, with the move's source written long before, written at a
       gap of 0 to 9 cycles ahead of the move (which reaches the move's RN1
       cycle), written while a bank conflict holds the move's group in RN2,
       and loaded by a load that misses and is cancelled
   * - ``move_filter``
     - ``ld x1`` misses, then ``mv x2, x1`` in slot 0 and ``li x1, 5`` in slot
       1 of one group, with and without a branch in slot 2. The load's write
       must not be filtered, and ``add x3, x2, x2`` must read the loaded
       value
   * - ``move_chain``
     - three moves in a chain in one group and across two groups, in both
       files. ``ELIM_MOVE`` and ``MOVE_EXEC`` are read through the register
       port before and after the rounds and must differ by the counts of the
       script
   * - ``move_precise``
     - a held divide that writes x6 and a move of x5 to x7 retire in one
       group. In precise mode, which a faulting load starts, an interrupt is
       raised 0 to 7 cycles after the divide's release, or the load traps at
       the ROB head. Outside precise mode a branch of the next region reads a
       load that misses and mispredicts, and the load is released from 3
       cycles before to 4 cycles after the divide. The test must see a
       retirement-map restore and a checkpoint restore in the cycle after a
       retire that freed a register, and a retirement-map restore in the
       cycle after a retire of a move and a writer
   * - ``move_share``
     - one register named by x1 to x31 through moves and overwritten name by
       name (it must stay out of rename until its last name retires and be
       handed out again later), both names of a register overwritten in one
       retire group, moves squashed by a mispredict before they retire, a
       trap in precise mode right after a retired move, and a move of a
       load that misses
   * - ``perf_move``
     - random counter accesses over a random stream with move marks, whose
       ``ELIM_MOVE`` and ``MOVE_EXEC`` the counter model predicts from the
       RN1 head by the group rule, then a scripted run of five moves a round
       with chains, read back through the register port

These results were taken at seed 1 on the RTL of move elimination:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``move_x0``, ``move_filter``, ``move_chain``, ``move_share``
     - pass. ``move_filter`` keeps all 16 load writes, and ``move_share``
       hands out again every register it was given
   * - ``move_precise``
     - passes, and at seeds 2 to 6 as well. At seed 1 an interrupt raised 3
       cycles after the divide's release, and a load released 1 cycle before
       it, put their restores in the cycle after the retire, and each
       required case is reached twice
   * - ``perf_move``
     - passes
   * - ``move_read``
     - fails on coverage: no write of the move's source landed while a bank
       conflict held its group in RN2. Listed in ``dv/known_failures.txt``

Each test ends with a filler that holds a divide at the ROB head and
offers more writers than the file has free registers, then releases the
divide once rename has taken nothing for 40 cycles, so that every free
register is in use at once. Two fills of each file cover the registers
free at the start and those mapped at the start.

Rename groups are the six entries at the decode-queue head, not the groups
that a script gives decode, so the split of a scripted run between
``ELIM_MOVE`` and ``MOVE_EXEC`` follows the rename groups. ``perf_move``
compares each counter with the moves that the reference model eliminated
and executed over the run, and requires that their sum is the number of
scripted moves and that at least one executed.

To show that the checks can fail, a scratch copy of the testbench expected
one eliminated move too many in ``move_chain``, a filtered load write in
``move_filter`` and one name left on the shared register in ``move_share``,
and each of the three runs failed on that check.

A move whose source 0 is written by an older move-marked micro-op of its
group executes, and the tests expect it on a port. A move whose source
holds a constant is eliminated and counted in ``ELIM_MOVE``, but it carries
``move`` clear in RN2 and at retire, because it names no register.

Cosim test
----------

``make test TEST=cosim PROG=sw/bsearch.S`` replays the retired instructions
of a program through the block. The requirements name Spike's commit log
(``spike --log-commits``) as the source. Spike is not served as a Debian
package, so QEMU's user-mode emulator (``qemu-riscv64`` from ``qemu-user``)
stands in for it. Debian builds it without its instruction-log plugin, so
``scripts/cosim_log.py`` runs the program with ``-one-insn-per-tb -d
in_asm,cpu,fpu,nochain``, which dumps every register before each
instruction. The script builds the program with ``riscv64-unknown-elf-gcc``
and writes ``build/cosim/<program>.commits`` in the layout of Spike's log:
program counter, encoding, destination register and value, fflags when they
change, and the memory address and store data. It decodes the destination
from the encoding and fails when the dumps show any other register change.

The testbench (``dv/top/spk_tb_cosim.svh``) then works as follows:

* Each instruction is decoded into one micro-op by the rule in the interface
  guide (Decoding RV64GC). The decoded destination and memory operand must
  match the log.
* Decode fetches blocks of 64 bytes (``FOFS_W`` halfword offsets) and ends a
  group at a block boundary or a taken branch. Each block, and each restart
  after a redirect, takes one of the 64 fetch-target queue entries
  (``FTQ_W``), and the fetch tag carries the entry index and the halfword
  offset, as the interface guide states. An entry is free again once no
  micro-op in flight names it, and fetch holds while fewer than seven
  entries are free. The testbench keeps the block address of every entry
  and checks that each issued tag maps back to the instruction's program
  counter.
* With a fixed seed, 20% of the conditional branches and JALRs (``+MP_PCT``)
  are marked as mispredicted. Their resolution reports a mispredict, and
  decode offers random micro-ops until the restore.
* A correct-path micro-op returns the log's result, loads included, and a
  wrong-path micro-op a random value. Every source operand of a correct-path
  micro-op is checked against the register value that the log implies, as
  are load and store addresses (base plus immediate) and store data. The
  reference model also checks every operand against its producer, wrong
  paths included.
* The retire order must be the log order, with no wrong-path micro-op
  retiring and the exact count of the log. After every commit record, the
  fflags accumulated on the commit port must equal the log's.

Before the program, 63 micro-ops write every register with a random value,
so a program must write a register before it reads it, and the test fails
otherwise. QEMU reports only the accumulated flags (``fcsr``), so each FP
micro-op is given the flags it newly set, and a flag that a later
instruction raises again is not seen per micro-op. The accumulated value is
exact.

The test fails when the toolchain or QEMU is missing, when the program exits
with a non-zero code (``sw/bsearch.S`` checks its own answers), and when the
log is empty, cannot be parsed, or is shorter than the count on the
program's ``cosim-min-retired`` line. It prints the instructions retired, the
micro-ops retired and issued, the wrong-path micro-ops squashed and the
operands checked.

``dv/tests/cases/cosim_ftq.S`` (seed 2 in ``dv/top/tests.txt``) fills the
fetch-target queue. Each round starts with a chain of six dependent divides,
which holds retire, and then runs 90 jumps and 10 taken branches, each over
one instruction. Each of them opens a new entry, and the jumps take no
checkpoint, so the queue fills before rename runs out of checkpoint slots.
The program states
``cosim-min-fetch-hold: 1``, and the test fails when fetch never held for a
full queue. While fetch holds, a decode model that reused a live entry would
fail the check of each issued tag against its program counter, or find no
free entry and fail at once.

``dv/tests/cases/cosim_bind.S`` (seed 3) runs 48 conditional branches, each
behind an add, after a chain of six divides in each round, so rename runs
out of checkpoint slots and binds the later branches. A mispredict of a
bound branch restarts at the instruction after its bound checkpoint, and
decode fetches the instructions up to the branch again from the log, with
the branch on its correct path this time. The program states
``cosim-min-bound-restores: 1``, and the test fails when no mispredict was
restored from a bound checkpoint. Every run prints that count, which was 13
for this program at seed 3 and 2 for ``sw/bsearch.S`` at seed 1.

``make test`` also checks the conversion itself. It runs
``dv/tests/cases/cosim_basic.S``, a few instructions of each kind, through
the script and compares the result line by line with
``dv/tests/cases/cosim_basic.commits``, whose values were worked out from the
ISA semantics and whose encodings come from the assembler listing.
``make test TEST=commit_log`` runs this check alone.

Throughput measurement
----------------------

``rand_stream`` measures the rename and retire rates over 50,000 cycles,
after 1,000 cycles of warmup, on one stream that is fixed before the run and
never adapts to the rate it measures. A micro-op counts as renamed when it
enters RN2.

The execution models are always ready. Every port accepts every cycle, the
divide-ready inputs stay high and each divide unit takes a divide every
cycle, and every unit returns at its stated latency: the configuration's latencies for
ALU, multiply, FP-to-integer and FP micro-ops, the load hit latency
``lat_load`` (3, so a load on its port in cycle t presents its result in
t+2) for every load, and ``DIV_LATENCY`` and ``FDIV_LATENCY`` (20 cycles)
for divides, which have no latency in the configuration. A store reports its
completion in its EX cycle (``STORE_LATENCY`` of 1). The constants are in
``dv/top/spk_tb_pkg.sv``. No load misses in this test. Misses and their
latencies of 12 to 40 cycles are left to ``redirect_storm``, ``load_miss``
and the other tests. A divide result still waits for the room of its
destination bank, as every variable-latency writer must.
The commit port is always ready, LSQ entries are returned as soon as a
commit record names them, and there are no mispredicts, replays, exceptions
or interrupts.
After the measurement window, the test gives I3 and F1 the unpipelined
dividers of the other tests for 12,000 cycles and prints, for information,
the micro-ops accepted and retired a cycle over the last 10,000 of them.

Every micro-op after the prologue takes its class at random with the
default weights of ``spk_tb_knobs`` (``dv/top/spk_tb_base.svh``), which
``rand_stream`` does not change:

.. list-table::
   :header-rows: 1

   * - Class
     - Weight
     - Share
   * - ``UC_ALU``
     - 330
     - 33.9%
   * - ``UC_FPU``
     - 190
     - 19.5%
   * - ``UC_LOAD``
     - 160
     - 16.4%
   * - ``UC_BRANCH``
     - 115
     - 11.8%
   * - ``UC_STORE``
     - 80
     - 8.2%
   * - ``UC_MUL``
     - 30
     - 3.1%
   * - ``UC_F2I``
     - 30
     - 3.1%
   * - ``UC_JAL``, ``UC_JALR``, ``UC_NOP``
     - 10 each
     - 1.0% each
   * - ``UC_DIV``, ``UC_FDIV``
     - 4 each
     - 0.4% each
   * - ``UC_SYS``
     - 0
     - none

Of the loads, 30% write an FP register, and 40% of the stores take their
data from an FP register. One ``UC_FPU`` micro-op in ten reads one integer
source and no FP source. No idiom is marked unless you give ``+IDIOM_PM``.

The register model is the following:

* After a prologue that writes every register, one integer source in five
  names the stack pointer (``x2``), which no later micro-op writes.
* Every other source draws a distance d, uniform from 1 to ``DEP_SPAN``
  (175) micro-ops, and names the destination of the youngest micro-op of its
  class at least d micro-ops back. Its producer is the youngest writer of
  that register, which can be nearer than d.
* Destinations are uniform over the class's registers.

The stream draws from its own generator, seeded by ``+SEED``, so it is the
same micro-op for micro-op whatever the block's timing, and two revisions of
the block can be compared on it.

``DEP_SPAN`` is 175. It was calibrated on the block itself, at seed 11, so
that the ready share that ``rand_stream`` measures there is 40% to within
half a point, and it gave 40.1%. Each span below was run once with
``+DEP_SPAN=<n>``, and the span whose share lies nearest 40.0% was taken,
the smaller one on a tie. The rate played no part in the choice:

.. list-table::
   :header-rows: 1

   * - ``DEP_SPAN``
     - 165
     - 170
     - 171
     - 172
     - 173
     - 174
     - 175
     - 176
     - 178
     - 180
   * - Sources ready at rename, seed 11
     - 39.2%
     - 39.8%
     - 39.6%
     - 39.8%
     - 39.8%
     - 40.3%
     - 40.1%
     - 40.1%
     - 40.3%
     - 40.4%

The span is the same for every seed and every later run. It is
recalibrated only when a change to the RTL moves the share at seed 11 out
of 38% to 42%, and the change then gives the old and the new span here.
A source is ready at rename when its producer's result reached the WB
registers by the consumer's RN1 cycle. The rate target counts as met only
when the rate is at least 5.4 and the ready share that the run measures on
the block lies between 38% and 42%.

``rand_stream`` fails when the rename or the retire rate is under 5.4, when
the ready share lies outside 38% to 42%, when bank-conflict stalls take 1%
of rename cycles or more, or when the window is shorter than 50,000 cycles.
Each miss prints its own ``ERROR`` line with the figure, and the ``RESULT``
lines still mark each target as met or ``MISSED``. CI runs seed 11. The seed
sweep runs seeds 1 to 11, and the seeds that miss the rate are listed in
``dv/known_failures.txt`` with both rate messages and in the known issues
of the README.

An earlier span of 140 had been calibrated on the dataflow model below,
with its rename capped at 5.4 a cycle, and gave only 36.5% ready on the
block at seed 11. Every run still prints that model's share for
information (43.7% at seed 11 with a span of 175).

The test also prints the stream's dataflow bound, from an independent model
in ``dv/top/spk_tb_ideal.svh``. It is an ideal machine with six-wide rename
and retire, a 224-entry window whose entries enter RN2 again one cycle after
they retire, the same execution latencies, 6 cycles from
RN2 to the first EX cycle, 3 cycles from the result bus to the retire slots,
and no bank, port, queue, checkpoint, LSQ or region limit. If the bound is
below 5.4, the stream caps the rate, and the stream model must be fixed.
The two latencies are the least that the block shows, and every run prints
them next to the block's own (``6 at least`` and ``3 at least``). The delay
from the result bus to retire, the retire width and the region length are
set per instance, and only the candidates below change them.

The ideal machine can also add the block's limits, each on its own switch.
Two of them come in an old and a new form, so that the old rules and the new
ones can be compared on the same stream:

* the checkpoints of a rename group, two under the old rules and three under
  the new ones,
* the issue queues, one 16-entry queue a port under the old rules and the
  paired queues under the new ones.

The checkpoint slots and region retire are the same under both. The test
feeds the stream to one instance with each limit alone, to one with all four
old limits and one with all four new limits, and to one with all four new
limits and each candidate below. It prints every bound on every run, and
``+RATE_DETAIL`` adds the retire rate, the ready share and the DS wait
cycles of each instance. The drop from the dataflow bound to a limit's bound
is what that limit costs, and the gap between the bound with all four and
the measured rate is the cost of the rest of the block (bank conflicts,
write-queue room, free registers, LSQ credits and the wakeup of load
dependents). The old limits follow the interface and microarchitecture
guides, and the new ones the Spantik-PRF architecture (Rename and register
state, Scheduling). Wherever a rule leaves a choice, the machine takes the
one that gives the higher rate:

.. list-table::
   :header-rows: 1

   * - Limit
     - How the ideal machine applies it
   * - 33 checkpoint slots
     - A conditional branch, a ``UC_JALR`` or ``UC_SYS`` micro-op, and a
       micro-op that brings the open region to 32 take a slot at rename.
       Checkpoint j waits until checkpoint j-32 has retired and become the
       committed checkpoint. The freed slot can go to a micro-op that enters
       RN2 one cycle after that retire, as a freed ROB entry can
   * - branches bind (new form of the 33 slots)
     - a conditional branch or ``UC_JALR`` micro-op that finds no slot free
       in its rename cycle, or whose rename cycle already holds the group's
       limit of checkpoints, takes no slot, stays in its region and is
       renamed in that cycle. A ``UC_SYS`` micro-op and a micro-op that
       brings its region to 32 still wait
   * - two checkpoints a group (old)
     - a third checkpoint in one rename cycle moves to the next cycle
   * - three checkpoints a group (new)
     - a fourth checkpoint in one rename cycle moves to the next cycle
   * - region retire
     - a region retires in order, up to six micro-ops a cycle, no earlier
       than three cycles after its last result, with at most two region ends
       retiring in one cycle. The scan pointer adds no delay
   * - one queue a port (old)
     - one queue of 16 entries per port. DS steers by the rule of the
       microarchitecture guide (Steering), with ``UC_JAL`` and ``UC_JALR``
       counted as branches, and writes up to two micro-ops a cycle to a
       queue with room. Each port selects its oldest entry whose sources
       allow it, one a cycle
   * - paired queues (new)
     - IA (I0, I1), IB (I2, I3), LD (L0, L1) and FP (F0, F1) of 32 entries,
       written up to four a cycle, and ST (S0) of 16 entries, written up to
       two a cycle. DS sends ALU micro-ops to IA or IB, whichever holds fewer
       entries at the start of the cycle (IA on a tie), and alternates
       within the group. Branches, ``UC_JAL``, ``UC_JALR`` and ``UC_SYS`` go
       to IA, multiply, divide and FP-to-integer to IB, loads to LD, stores
       to ST and FP micro-ops to FP. In program order, each micro-op takes
       the first cycle that its sources allow in which a port of its queue
       that executes it is free. Of two free ports it takes the one that
       executes fewer classes (I1, I2, L0 or F0), which leaves the other
       free for the micro-ops that only it can take

Under both queue limits, the first micro-op that does not fit waits in DS
with every younger one, RN2, AR and RR take a new group only when the next
stage has taken the whole group before it, a micro-op written in DS can be
selected in the next cycle, and an entry leaves its queue in its select
cycle.

Three candidates are measured on top of the new rules with all four limits:
ST of 24 entries, three region ends a retire cycle, and both.

The rules below are left out. Each of them could only lower a bound, or
never applies in the ideal machine:

* The close that retire requests is not modelled. It can only fire when
  rename runs dry, which never happens in the ideal machine.
* A ``UC_SYS`` micro-op takes its checkpoint, but the close before it and
  its wait for the ROB head are not modelled. ``rand_stream`` has none, and
  a run that has some prints their count under the bound.
* Under the old rules, an entry selected with a load dependence stays in its
  queue until the dependence ages out. The ideal machine frees every entry
  at select. Under the new rules only a load that misses stays, and the
  stream has no misses.
* Selects are never held for bank room or for a result-bus cycle that the
  port has reserved for an older micro-op of another latency, and a divide
  holds its port for its select cycle only.

The machine processes the stream one rename group at a time. When a group
closes, its stage cycles follow from the group before, its micro-ops are
steered and selected in program order, and each port's select cycles are
reserved oldest first, which is what oldest-first select gives. Retire
cycles are settled when a region closes, and rename only ever needs the
retire cycles of regions that are already closed.

Run ``make test TEST=rand_stream SEED=<n>`` to print the bounds, through
rename in micro-ops a cycle, of the table below. They were measured with that
target at seeds 11, 1, 2 and 3:

.. list-table::
   :header-rows: 1

   * - Limits of the ideal machine
     - Seed 11, old rules
     - Seed 11, new rules
     - Seed 1, old rules
     - Seed 1, new rules
     - Seed 2, old rules
     - Seed 2, new rules
     - Seed 3, old rules
     - Seed 3, new rules
   * - none (dataflow bound)
     - 5.771
     - 5.771
     - 5.737
     - 5.737
     - 5.722
     - 5.722
     - 5.733
     - 5.733
   * - 33 checkpoint slots
     - 5.598
     - 5.598
     - 5.585
     - 5.585
     - 5.571
     - 5.571
     - 5.576
     - 5.576
   * - checkpoints a group (two, three)
     - 5.724
     - 5.767
     - 5.696
     - 5.735
     - 5.681
     - 5.719
     - 5.687
     - 5.730
   * - region retire
     - 5.690
     - 5.690
     - 5.663
     - 5.663
     - 5.650
     - 5.650
     - 5.656
     - 5.656
   * - issue queues (one a port, paired)
     - 5.595
     - 5.647
     - 5.565
     - 5.618
     - 5.546
     - 5.601
     - 5.551
     - 5.613
   * - all four
     - 5.371
     - 5.442
     - 5.365
     - 5.433
     - 5.353
     - 5.418
     - 5.352
     - 5.427
   * - all four, ST of 24
     -
     - 5.442
     -
     - 5.433
     -
     - 5.418
     -
     - 5.427
   * - all four, three region ends a retire cycle
     -
     - 5.453
     -
     - 5.442
     -
     - 5.426
     -
     - 5.436
   * - all four, both candidates
     -
     - 5.453
     -
     - 5.442
     -
     - 5.426
     -
     - 5.436

The new rules raise the bound with all four limits from 5.371 to 5.442 at
seed 11, and above 5.4 at every seed measured (5.418 to 5.442). The paired
queues cost 0.124 against 0.176 for one queue a port, and three checkpoints
a group cost 0.004 against 0.047 for two. The limits overlap, so their costs
alone add up to more than the drop with all four (0.382 against 0.329 under
the new rules). The checkpoint slots are now the largest cost. The margin
over 5.4 is only 0.018 to 0.042. The rest of the block cost 0.886 at seed 11
(4.556 measured against 5.442) while the issue queues modelled an
unpipelined divider on I3 and F1, which the ideal machine does not model.
On the current block, with the divide units always ready and the result
history in place, it costs 0.257 (5.169 against 5.426).

Every run also prints the slot limit with branches that wait for a slot
against branches that bind, alone, with three checkpoints a group, and with
all four limits of the new rules. At seed 11 the bounds were:

.. list-table::
   :header-rows: 1

   * - Limits of the ideal machine
     - Branch without a slot waits
     - Branch without a slot binds
   * - 33 checkpoint slots
     - 5.596
     - 5.769
   * - three checkpoints a group
     - 5.765
     - 5.769
   * - all four, new rules
     - 5.439
     - 5.594

With all four limits and binding, 1,968 of the 30,804 branches of the
window (6.39%) were bound, 100 of them by the limit of three a group. The
stream has no mispredicts, so a bound branch costs nothing there, and the
slots no longer lower the bound alone. The ideal machines take the stream
over the micro-ops that the block renames in the measured window, so their
bounds move by a few thousandths with the block's own rate. The figures
above come from the RTL in which branches bind. It renamed 4.676 micro-ops
a cycle with 39.1% of sources ready, and bound 2,298 branches for want of a
slot and 144 by the group limit. On the RTL before that change (4.566 a
cycle) the same run gave 5.441 with branches that wait and 5.597 with
branches that bind.

An ST of 24 entries changes no bound at any seed measured, because ST does
not fill. Under the new rules with all four limits at seed 11, it holds at
most 13 entries at the start of a DS cycle, and its waits in DS (364 of 557
DS wait cycles) all come from its limit of two writes a cycle. A third region end a
retire cycle adds about 0.01 at every seed. ``+RATE_DETAIL`` prints the DS
waits and the peak entries of each queue.

The lost rename slots of every measured cycle (six minus the slots RN1
takes) are charged to one reason. When RN1 is held by a stalled RN2 group,
the reason is a bank conflict if AR reports one that cycle, and dispatch
backpressure otherwise. Otherwise the first slot that RN1 does not take
names it, checked in this order: decode queue empty, ROB full, no checkpoint
slot, no free register, no LSQ credit, and other. The test also prints the
average cycles that a retired micro-op spends from RN2 to its issue port,
from issue to its result bus, and from the result bus to its retire slot,
and the issue delay: how many cycles a micro-op issues after the earliest
cycle that the pipeline depth and its producers' issue cycles and stated
latencies allow.
Every run splits the issue delay by micro-op class and by cause, for the
block and for the ideal machine with all four limits and binding branches,
in the same columns. Each lost select cycle, from two cycles before the
earliest issue cycle to the select, is charged to one cause:

.. list-table::
   :header-rows: 1

   * - Column
     - Select cycle lost
   * - RN2-RR
     - before the micro-op's group reached DS
   * - DS
     - while the micro-op waited in DS for room in its queue
   * - steer
     - its own port took another micro-op while a port of another queue that
       executes its class took none (for the ideal machine, a port of
       another queue)
   * - room
     - its port took nothing and the room of its destination bank was below
       the port's rank (never in the ideal machine)
   * - older
     - its port took another micro-op and no other port that executes its
       class was idle (for the ideal machine, every port of its queue that
       executes the class was taken by an older micro-op)
   * - divider
     - divide-ready withheld the divide (never in the ideal machine)
   * - rest
     - any other reason, such as the second pick's choice of its oldest or
       second-oldest request or a reserved result-bus cycle (never in the
       ideal machine)

The block reads its ports' selects and the bank room counts from probes.
The ideal machine charges a cycle behind a taken port only once no younger
micro-op can still take a port in that cycle, so that steer and older see
the final use of every port, as the block's probes do. At seed 11 the block
lost 0.55 cycles a micro-op and the ideal machine 0.48. Older micro-ops
cost both 0.416. The block lost more to steering (0.066 against 0.035, and
0.177 against 0.104 for ALU micro-ops) and to the rest (0.036 against
none), the largest share of the rest going to FP-to-integer micro-ops
(0.226 each).

``+RATE_DETAIL`` adds these times by micro-op class for the block and for the
ideal machine, and the issue delay by the class of the producer that set the
earliest cycle. It also gives the share of selects withheld for room: of the
port cycles in which a queue had a candidate with the room check left out,
those in which the room of its bank held back every candidate. ``make test``
passes no plusargs, so you run ``build/top/sim +TEST=rand_stream +SEED=11
+RATE_DETAIL`` after it.

``+RATE_DETAIL`` also prints an account of the checkpoint slots, built from
probes of the free count, the RN1 group and the commit list. It gives the
histograms of slots in use and of ROB occupancy in the cycles stalled for a
slot, and how many of those cycles had two or more slots in the room (the
free count plus the slots that the commit of that cycle frees), so that the
limit of checkpoints a group stopped the group. It follows every slot
from its take to the commit that frees it, and compares that lifetime with
its bound region, from the take of the first micro-op bound to the slot to
the retire of the region's end. It checks that the free count follows the
commit of the cycle before, counts the cycles in which RN1 is offered the
slots that a commit frees in the same cycle, and counts the slots taken by
each reason (class, ahead of a ``UC_SYS``, region length 32, close request,
idle close) with the slots that each reason holds on average.

The bank-conflict stall rate is the share of the window's cycles in which
``arb_perf_conflict_ar`` reports that a bank conflict holds back at least
one AR slot. A cycle counts once, however many slots are held back.

Retire-loop candidates
~~~~~~~~~~~~~~~~~~~~~~

A change to the retire loop or to the queues is built only if it raises the
bound with all four limits and binding branches by at least 0.03. Every run
prints the candidates below, each on top of that bound and for information:

.. list-table::
   :header-rows: 1

   * - Candidate
     - How the ideal machine applies it
   * - result bus to retire in 2 cycles
     - a region retires two cycles after its last result instead of three
   * - three region ends
     - at most three region ends retire in one cycle
   * - retire eight a cycle
     - up to eight micro-ops retire a cycle, with rename still six wide
   * - regions of 16
     - rename forces a checkpoint when the open region reaches 16 micro-ops
   * - ST written four a cycle
     - DS writes up to four micro-ops a cycle to ST
   * - IA, IB, LD and FP of 48
     - the four paired queues hold 48 entries each
   * - first select a cycle later
     - a micro-op written in DS is selected two cycles later at the
       earliest instead of one. It prices a cycle from RN2 to the port
   * - without region retire
     - every micro-op retires on its own, in order, three cycles after its
       result
   * - without issue queues
     - DS, the paired queues and the issue ports are left out

The last two are not changes that can be built. They show how much region
retire and the issue queues cost with every other limit in place. Run
``make test TEST=rand_stream SEED=<n>`` to print the bounds. They were
measured with that target at seed 11, and at seeds 1, 2 and 3 with
``build/top/sim +TEST=rand_stream +SEED=<n> +verilator+rand+reset+2
+verilator+seed+<n>`` on the same binary. The table gives each candidate as
a gain over the bound with all four limits and binding:

.. list-table::
   :header-rows: 1

   * - Ideal machine bound
     - Seed 11
     - Seed 1
     - Seed 2
     - Seed 3
   * - all four limits, branches bind
     - 5.578
     - 5.572
     - 5.541
     - 5.557
   * - result bus to retire in 2 cycles
     - +0.026
     - +0.029
     - +0.029
     - +0.027
   * - three region ends
     - +0.011
     - +0.010
     - +0.013
     - +0.014
   * - retire eight a cycle
     - +0.010
     - +0.011
     - +0.012
     - +0.013
   * - regions of 16
     - +0.016
     - +0.013
     - +0.013
     - +0.016
   * - ST written four a cycle
     - +0.019
     - +0.022
     - +0.022
     - +0.022
   * - IA, IB, LD and FP of 48
     - +0.000
     - +0.000
     - +0.000
     - +0.000
   * - without region retire
     - +0.050
     - +0.049
     - +0.056
     - +0.055
   * - without issue queues
     - +0.104
     - +0.102
     - +0.111
     - +0.110

No candidate reaches 0.03 at any seed. Retiring a cycle sooner after the
result bus comes closest (0.026 to 0.029), ahead of two DS writes more to
ST (0.019 to 0.022). Shorter regions, a third region end and a wider retire
each add 0.010 to 0.016. Region retire as a whole costs 0.05 and the issue
queues 0.10, so no single change to either limit can recover more than that.
A cycle more from RN2 to the port costs 0.027 at seed 11 (5.551), so the
block's 0.22 cycles over the ideal machine there are worth about 0.006.

The test also prints the average stay of a micro-op that executes in each
stage, for the block and for the ideal machine with all four limits and
binding, and the regions of both. A region's wait is counted from its last
result, and again from the last result of it and every older region, to
the retire of its end. At seed 11 the figures were the following:

.. list-table::
   :header-rows: 1

   * - Cycles on average
     - Block
     - Ideal machine
     - Block over ideal
   * - RN2 entry to the port
     - 9.24
     - 9.03
     - 0.22
   * - port to result bus
     - 1.18
     - 1.18
     - 0.01
   * - result bus to retire slot
     - 30.42
     - 28.19
     - 2.23
   * - a region's last result to the retire of its end
     - 24.46
     - 22.75
     - 1.71
   * - last result of the region and every older one to the retire of its
       end
     - 17.27
     - 16.41
     - 0.86

Both have 8.2 micro-ops a region and take at least 6 cycles from RN2 to the
port and 3 from the result bus to the retire slot. Seeds 1, 2 and 3 give the
same picture, with the block over the ideal machine by 0.23 to 0.26 cycles
from RN2 to the port and 2.34 to 2.42 from the result bus to retire. The
block therefore loses its rate against the ideal machine (5.307 against
5.578 at seed 11) between the result bus and the retire slot. Counted by
region, it retires an end 0.86 cycles later than the ideal machine once
every older result has arrived (0.92 to 1.03 at seeds 1, 2 and 3), and 1.71
cycles later from the region's own last result. You can read the stage times
by class with ``+RATE_DETAIL``.

Region retire by length
~~~~~~~~~~~~~~~~~~~~~~~

``+RATE_DETAIL`` splits both region waits by the region's length in
micro-ops and by what completed last in it: a result bus, a store report,
or a micro-op that completes at DS, which counts from its RN1 cycle as in
the ideal machine. Of two completions in the same cycle the younger one
counts. The block's side uses only the result buses, the store reports, the
retire slots and the region ends that rename marks on its outputs. The
ideal machine is the one with all four limits and binding branches. The
same option prints the share of region ends that retire 3 cycles after the
last result of their own and every older region (the earliest possible),
and the share of retire cycles by the micro-ops retired.

The table below was measured at seed 11 on main at commit 21cfb08, whose
ROB still moves the limit by a scan of eight entries a cycle from the
oldest incomplete entry. Waits are in cycles on average:

.. list-table::
   :header-rows: 1

   * - Length
     - Last completion
     - Regions, block
     - Own last result, block
     - Own last result, ideal
     - Extra
     - Every older result, block
     - Every older result, ideal
     - Extra
   * - 1 to 8
     - all
     - 20,752
     - 26.81
     - 24.92
     - 1.90
     - 17.38
     - 16.50
     - 0.88
   * -
     - store report
     - 838
     - 25.12
     - 23.66
     - 1.46
     - 16.77
     - 16.09
     - 0.68
   * - 9 to 16
     - all
     - 7,618
     - 21.06
     - 19.57
     - 1.49
     - 17.12
     - 16.30
     - 0.82
   * -
     - store report
     - 332
     - 21.21
     - 20.69
     - 0.52
     - 16.00
     - 16.13
     - -0.12
   * - 17 to 24
     - all
     - 2,559
     - 18.93
     - 17.66
     - 1.27
     - 16.82
     - 15.97
     - 0.84
   * -
     - store report
     - 122
     - 18.37
     - 18.85
     - -0.48
     - 16.46
     - 17.11
     - -0.65
   * - 25 to 32
     - all
     - 1,499
     - 18.60
     - 17.43
     - 1.17
     - 17.21
     - 16.35
     - 0.85
   * -
     - store report
     - 57
     - 21.68
     - 20.24
     - 1.44
     - 18.91
     - 17.76
     - 1.16

A result bus completed last in every other region, and no region ended on a
micro-op done at DS. A limit that moves eight entries a cycle would hold a
region of n entries that completes at once about n/8 - 1 cycles, so the
extra delay would grow by about a cycle from one length bin to the next.
It does not. Once every older result has arrived, the block retires a
region end 0.82 to 0.88 cycles later than the ideal machine in every bin,
and from the region's own last result the extra falls from 1.90 for the
shortest regions to 1.17 for the longest. Seeds 1, 2 and 3 show the same
flat profile (0.82 to 1.24 over every older result, in no order of
length). The waits are long in both machines because a full window drains
behind its oldest incomplete micro-op at six a cycle, so a region end waits
mostly for the older backlog to retire. Only 0.5% of the region ends of
1 to 8 micro-ops, and none of the longer ones, retire at the earliest in
either machine. The scan window is therefore not, by region length, the
cause of the block's 2.23 extra cycles from the result bus to the retire
slot.

The loss shows instead in the width of retire cycles. At seed 11 the block
retired six micro-ops in 87.1% of the cycles in which it retired any,
against 95.8% in the ideal machine, and two to five in 12.4% against 3.9%.
It retired nothing in 3,536 of the 50,000 cycles. Retire cycles are cut
short of six as a backlog drains, whatever the length of the regions in it.

Measured rate
~~~~~~~~~~~~~

The table gives the rate that ``make test TEST=rand_stream SEED=<n>``
reports, with the lost rename slots a cycle by reason. Reasons that lost
nothing at any seed (no free register, decode queue empty, no LSQ credit,
other) are left out. The figures were measured on main at commit 21cfb08:

.. list-table::
   :header-rows: 1

   * - Seed
     - Rename
     - Retire
     - Sources ready
     - ROB full
     - Dispatch backpressure
     - Bank conflict
     - No checkpoint slot
     - Ideal machine, all four with binding
   * - 11
     - 5.307
     - 5.307
     - 36.7%
     - 0.576
     - 0.086
     - 0.030
     - 0.001
     - 5.578
   * - 1
     - 5.291
     - 5.291
     - 36.4%
     - 0.597
     - 0.081
     - 0.031
     - 0.000
     - 5.572
   * - 2
     - 5.263
     - 5.263
     - 36.4%
     - 0.619
     - 0.085
     - 0.032
     - 0.000
     - 5.541
   * - 3
     - 5.284
     - 5.284
     - 36.4%
     - 0.597
     - 0.088
     - 0.031
     - 0.001
     - 5.557

No seed meets the target, and at every seed the ready share lies below the
38% to 42% that the target requires, against 39.5% to 39.9% when the ideal
machine renames the same stream at 5.4.

The same runs on the whole-ROB limit (the ``rob`` branch at commit fbd1179,
merged onto main at commit 6bbda53) gave the following:

.. list-table::
   :header-rows: 1

   * - Seed
     - Rename
     - Retire
     - Sources ready
     - ROB full
     - Dispatch backpressure
     - Bank conflict
     - No checkpoint slot
     - Ideal machine, all four with binding
   * - 11
     - 5.327
     - 5.327
     - 36.5%
     - 0.556
     - 0.086
     - 0.030
     - 0.000
     - 5.576
   * - 1
     - 5.316
     - 5.316
     - 36.2%
     - 0.574
     - 0.082
     - 0.028
     - 0.000
     - 5.573
   * - 2
     - 5.290
     - 5.290
     - 36.1%
     - 0.596
     - 0.087
     - 0.026
     - 0.000
     - 5.539
   * - 3
     - 5.311
     - 5.311
     - 36.1%
     - 0.573
     - 0.089
     - 0.026
     - 0.000
     - 5.556

The whole-ROB limit gains 0.020 to 0.027 and leaves every seed short of
5.4. From the result bus to the retire slot the block is now 1.99 to 2.20
cycles over the ideal machine (2.23 to 2.42 before). Once every older
result has arrived it retires a region end 0.51 to 0.60 cycles later than
the ideal machine at seed 11, again flat in region length, and it still
retires six micro-ops in only 87.5% of its retire cycles against 95.8%.
The ROB-full loss falls from 0.576 to 0.556 slots a cycle at seed 11.

Of the remaining candidates, the ideal machine prices a cycle from RN2 to
the port at 0.027 to 0.029, so the block's 0.26 to 0.32 cycles over the
ideal machine there are worth about 0.008. ST written four a cycle gains
0.019 to 0.022. Neither closes the gap of 0.07 to 0.11 to 5.4, and the
retire cycles of two to five micro-ops (12.3% of retire cycles in the
block, 3.9% in the ideal machine) remain the largest difference between
the two.

With ``DEP_SPAN`` calibrated on the block (175), the same target on the
same RTL gave the following. Seeds 1, 2 and 3 were run on the seed-11
binary with ``build/top/sim +TEST=rand_stream +SEED=<n>
+verilator+rand+reset+2 +verilator+seed+<n>``:

.. list-table::
   :header-rows: 1

   * - Seed
     - Rename
     - Retire
     - Sources ready
     - Ideal machine, all four with binding
   * - 11
     - 5.413
     - 5.413
     - 40.1%
     - 5.661
   * - 1
     - 5.381
     - 5.381
     - 39.9%
     - 5.626
   * - 2
     - 5.383
     - 5.383
     - 39.8%
     - 5.646
   * - 3
     - 5.375
     - 5.375
     - 40.0%
     - 5.628

Seed 11 now meets the target with 40.1% of sources ready, by 0.013. Seeds
1, 2 and 3 fall short by 0.017 to 0.025. Rates of runs that differ only in
the span moved by up to 0.03 between neighbouring spans at seed 11 (5.378
at 170 and 5.408 at 173, both with 39.8% ready), so the margin at seed 11
lies within the spread between runs.

The issue delay split of the block and of the ideal machine, printed side
by side on every run, shows where the block loses. At seed 11 a micro-op
waits 0.416 cycles behind older micro-ops for a port in both, so that cost
comes from the port rules and not from the RTL. The block adds 0.031
cycles of steering and 0.036 of other causes, about 0.07 in all, while it
spends about 2 cycles a micro-op more than the ideal machine from the result
bus to the retire slot. Three changes to the RTL were built on copies of
``rtl/`` and measured on the calibrated stream. None was kept, because none
raised the rate beyond the spread of the calibration runs:

.. list-table::
   :header-rows: 1

   * - Change
     - Seed 11 (rate, ready)
     - Seeds 1, 2 and 3
     - Other tests
   * - none
     - 5.413, 40.1%
     - 5.381, 5.383, 5.375
     - every test passes
   * - ALU micro-ops steered against the group's own IA-only and IB-only
       writes
     - 5.406, 40.1%
     - 5.369, 5.371, 5.377
     - ``steer_uneven`` fails, because it checks the present rule
   * - I0 and I1 select branch-class micro-ops ahead of ALU micro-ops
     - 5.411, 39.9%
     - 5.382, 5.378, 5.376
     - ``b2b_alu``, ``load_to_use``, ``pair_f2i``, ``same_reg``,
       ``steer_uneven``, ``pair_pick`` and ``pair_bus`` pass
   * - ``UC_JAL`` also on I2 and I3, steered as an ALU micro-op
     - 5.416, 40.0%
     - 5.377, 5.379, 5.375
     - the same seven tests pass

Age of ready reads
~~~~~~~~~~~~~~~~~~

``rand_stream`` also sorts the ready reads by age, which is the number of
cycles from the result bus of the producer to the first cycle in which the
reader's group is in AR. The testbench rebuilds the AR register from the
probe points as described in the microarchitecture guide. A group counts as
conflicting when ``arb_perf_conflict_ar`` is high in any of its AR cycles.
Each read is counted per source and per register after read sharing. From
the same ages, the test counts the groups that need more than two distinct
registers in one bank, first with every read and then with the reads of
results up to 1, 2, 3 and 4 cycles old left off the banks.

Seed 11 gives the figures below over the 44,773 groups of the measurement
window, 303 of them conflicting. No ready source is younger than three
cycles, because its result must reach the WB registers by the RN1 cycle of
its reader. The history of ``spk_bypass`` holds the reads of ages 3 and 4.

.. list-table::
   :header-rows: 1

   * - Age in AR
     - Ready sources
     - Up to this age
     - Sources in conflicting groups
     - Up to this age
   * - 1 and 2 cycles
     - 0.00%
     - 0.00%
     - 0.00%
     - 0.00%
   * - 3 cycles
     - 7.70%
     - 7.70%
     - 2.70%
     - 2.70%
   * - 4 cycles
     - 6.86%
     - 14.56%
     - 2.65%
     - 5.35%
   * - 5 cycles
     - 6.18%
     - 20.74%
     - 6.86%
     - 12.21%
   * - 6 cycles
     - 5.52%
     - 26.26%
     - 7.69%
     - 19.90%
   * - 7 cycles
     - 4.90%
     - 31.17%
     - 6.49%
     - 26.39%
   * - 8 cycles
     - 4.34%
     - 35.51%
     - 5.35%
     - 31.74%
   * - over 8 cycles, or never written
     - 64.49%
     - 100.00%
     - 68.26%
     - 100.00%

Counted per register after read sharing, 16.60% of the ready reads are at
most 4 cycles old (5.67% in conflicting groups). With every read on the
banks, 496 groups would need more than two distinct registers in one bank,
and with the reads up to 1, 2, 3 and 4 cycles old left off, 496, 496, 390
and 300. The last figure is close to the 303 conflicting groups.

The history depth was chosen from the same measurement on the block before
the history and the divide-ready input were added (4.566 micro-ops a cycle).
There, 6.88% of the ready sources were 3 cycles old and 6.33% 4 cycles old,
and 604 groups conflicted, all of them found by the count with every read.
Leaving the reads up to 3 and 4 cycles old off the banks lowered the count
to 503 and 411.

Invariants
----------

These are checked every cycle by the scoreboard or by a bound checker, in
every test:

* Every physical register is free, mapped, or held as a previous mapping by
  exactly one ROB entry.
* Every issued source equals the value of its youngest older producer.
* No filtered register is ever read.
* No write queue overflows, and no issue port receives a micro-op that it
  could not accept.
* No result bus carries two results in one cycle.
* No divide reaches a busy divider. In every test except ``rand_stream``,
  I3 and F1 each have one unpipelined divider of 20 cycles. It drives
  ``exe_spk_div_ready_is`` low from the cycle a divide is on its port until
  the cycle its result is presented, and it drops a divide that is killed
  or squashed. A divide presented three cycles after a low input fails the
  test, and so does one that reaches the divider while it still holds
  another. Killed and squashed presentations are checked against the input
  only.
* Every valid/ready output holds its payload until it is taken.

Register conservation
~~~~~~~~~~~~~~~~~~~~~

``rtl/check/spk_conserve_chk.sv`` is bound into ``spk_top`` and reaches the
units through their instance names. It checks the first invariant above
every cycle, at full size, for the integer and the FP file. For each
physical register it adds up:

* its bit in the freelist's free vector,
* the entries of the speculative map that name it,
* the RN2 slots whose destination it is (picked in RN1 and not yet written
  to the map),
* the live ROB entries, from the head to the tail, whose previous mapping it
  is.

The sum must be exactly 1 (``a_owned_once``), and every name must be a
register of its file or one of its constants (``a_names_in_range``). A
constant is left out of every sum, because it is never free or allocated. Every quantity is a flop, and
each hand-over happens at one clock edge: the freelist clears a register in
the cycle RN1 takes it, which is the cycle it enters RN2, and frees a
previous mapping in the cycle it retires, which is the cycle the ROB head
passes it. A restore rewrites the map, the free vector, the ROB tail and RN2
at the same edge, so no stage needs an offset. The checker also asserts that
no live checkpoint other than the committed one names a free register
(``a_ckpt_not_free``). The committed checkpoint is left out, because a
region that retires over several cycles frees registers that it still
names, and so are slots that the RN2 group or a pending idle close has taken
but not yet written.

Because the top-level testbench compiles every file of ``rtl/check``, the
checker runs in every top-level test.

Recovery order and resolution deadline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rtl/check/spk_recover_chk.sv`` restates the choice of ``spk_recover`` from
the restore points. For every branch, replay and exception
request of the cycle it takes the distance of the restore slot from the
committed slot (zero for the committed checkpoint) and asserts that no
request has a smaller distance than the winner, or the same distance and an
older micro-op (``a_restore_point_order``). It also asserts that a chosen
branch gives ``RK_BOUND`` exactly when it took no checkpoint, that a flush of
any other kind names no branch, and that every retirement-map restore flushes
from the ROB head.

``rtl/check/spk_resolve_chk.sv`` is bound into ``spk_top`` and asserts that
no resolution is presented after the result of its branch
(``a_resolve_by_result``). It finds an earlier result on the WB registers or
in the ROB's done bit. To show that it sees real resolutions, the check was
once made one cycle stricter, so that it also failed on a result presented
in the same cycle, and ``mispredict_latency`` 1 then failed on it at 795 ns.

Counter port
~~~~~~~~~~~~

``rtl/check/spk_perf_chk.sv`` is bound into ``spk_perf``. It asserts that
every access gets exactly one response two cycles later and that no
response is presented in reset, that writes, idle cycles and unlisted
register numbers return zero, that a read returns the counter as it stood
before the access, and that each counter steps by its increment, holds when
frozen, and takes a written or cleared value plus the events of the same
cycle. It also asserts that ``spk_rat`` gives at most one rename stall
reason. The counts themselves are compared with the testbench's own count
by the top-level counter tests, written from the interface guide.

Planted fault
~~~~~~~~~~~~~

To show that the checker can fail, a fault is planted in a copy of the
tree, never in ``rtl/``. The copy's freelist drops the previous mapping
returned by retire slot 5, so every sixth register of a full retire group
leaks:

.. code-block:: sh

   mkdir -p build/fault
   cp -r Makefile scripts rtl dv build/fault/
   sed -i "s/PREG_W'(p)) retire_free/PREG_W'(p) \&\& k != RET_WIDTH - 1) retire_free/" \
       build/fault/rtl/spk_freelist_file.sv
   cd build/fault && make test TEST=redirect_storm SEED=3

The run stops in the first cycles of traffic (cycle 305 of the test) on
``g_file[0].a_owned_once`` of ``u_conserve_chk``, which reports that
integer register 6 is neither free, mapped, in RN2 nor held by any ROB
entry. No other checker or scoreboard check had failed by then. The same
three top-level tests pass with the checker on the unmodified RTL:
``make test TEST=redirect_storm SEED=3``, ``make test TEST=rand_stream
SEED=11`` and ``make test TEST=precise_trap_state SEED=1``.

Filtered reads
~~~~~~~~~~~~~~

The filtered-read check is made by the testbench (``dv/top/spk_tb_filter.svh``)
from probe points. Every result in the result registers that names a
destination marks its register as filtered when its bit of
``live_prf_int_keep_wb`` or ``live_prf_fp_keep_wb`` is low, and as written
when it is high. A bank read port of ``arb_prf_int_read_rr`` or
``arb_prf_fp_read_rr`` that reads a marked register fails the test with
``filtered register read``, the register, and the cycle and ROB id of the
filtered write. Reset clears every mark. Each test prints the number of bank
reads it checked, and a test that saw no bank read fails.

``python3 scripts/filter_fault.py`` shows that the check can fail. It copies
``rtl/`` to ``build/filter_fault``, plants a filter in the copy of
``spk_top`` that also drops every integer write on result bus 0 to a
register of bank 5, which a map still names, and runs ``rand_stream``
(``SEED=1``, 3,000 cycles) on the copy. The script passes only when the test
fails with a filtered register read. On the current design the test fails at
cycle 105 with a read of integer register p45, whose write was filtered at
cycle 92, four cycles before the scoreboard sees the wrong operand.

Event counters
--------------

The testbench keeps its own copy of every counter of the interface guide
(``dv/top/spk_tb_perf.svh``). Each cycle it counts the events from the ports
and the probe points named in the counter's definition, and it classifies
a lost rename cycle by the six reasons in their order from
``dq_rat_head_rn1``, ``rat_dq_take_rn1``, ``rcv_all_restore_rs``,
``rat_all_group_rn2``, ``arb_rat_stall_rn2``, ``rob_rat_free_rn1``,
``fl_rat_avail_rn1``, ``dsp_rat_lq_free_rn1``, ``dsp_rat_sq_free_rn1``,
``rat_rob_close_rn2``, and its own counts of free checkpoint slots and of
the open region. The slot count
follows the slots that RN2 groups and region closes take, the restores and
``rat_rcv_committed_rt``. The free slots are handed to slots 0 to n-1 in
order, and a branch that finds none binds and leaves the region open.
Slot n counts as a checkpoint stall only when it is a taker that must wait
and no slot is left for it: a ``UC_SYS``, a micro-op followed by a
``UC_SYS`` in the decode-queue head, the 32nd micro-op of a region, or any
slot while a close request is pending.
``perf_bound_lsq`` builds the one case in which the two rules differ. The
load-store model holds back every LQ credit while 64 loads retire, and 32
branches that read the result of a held divide take every slot. The group
[BEQ, LD] is then offered alone, after a gap that empties the decode queue,
so RN1 takes the branch, which binds, and leaves the load, which has no
credit. In that cycle the testbench's reason must be the LQ or SQ credits,
and so must the reason that ``rat_perf_stall_rn2`` gives in the next cycle.
A read of ``STALL_LSQ`` (even rounds) or ``STALL_CKPT`` (odd rounds) is
presented in every cycle, so the reads of that cycle and the next must
differ by 1 and by 0. Every read is also checked against the copy. The test
fails if a round never reaches the group. With a scratch copy of the
testbench whose counter model counts the checkpoints that slots 0 to n need,
as the decode section once said, ``perf_bound_lsq`` failed at seed 1 on the
reason of the cycle and on every read around it.

An earlier version of this case ran at the end of ``perf_counters`` and never
reached the group. It offered [BEQ, LD] right behind the branches that took
the slots, with no gap, so RN1 took the group's branch together with older
branches still in the decode queue and left the load alone at the head. Run
on its own in a scratch copy at seed 5, it missed the group again while the
1,467 cycles were counted as LQ stalls. Its branches also resolved
at once, so at the mispredict rate of ``perf_counters`` a mispredict could
restore and free slots.

``perf_counters`` fails when a lost cycle has none of the six reasons. An
access presented in
cycle t is applied to the copy before the events of cycle t, and its
response must arrive in cycle t+2 with the copy's value. Any other response,
or a response while reset is asserted, fails the test. Where the stall reason
of ``rat_perf_stall_rn2`` differs from the testbench's, the first ten cycles
are printed to explain a mismatch, but the reason is never used as an
expected value.

``rand_stream`` clears the counters through ``CTRL`` in the first cycle of
its measurement window and freezes them in the first cycle after it. At the
end of the run it reads them through the register port, prints micro-ops
per cycle, the bank-conflict stall rate and the share of filtered writes
from them (the lines starting with ``RESULT counters``), and fails when a
counter differs from the testbench's count of the same window.

Cover points
------------

The cover points below must each be hit at least once over the suite:

* a full decode queue in a restore cycle,
* exactly two and exactly three checkpoints taken in one group, and a group
  stalled for a checkpoint slot,
* a bank conflict that holds back a younger slot, and a three-read slot in
  one bank,
* a source forwarded from the result history, and one held in RR by DS for
  more cycles than the history depth,
* a write queue at 8 entries with three new results for its bank,
* a load-miss cancel with a dependent in each stage from RN1 to DS,
* a filtered write and a write kept only by a checkpoint of the same cycle,
* each recovery kind winning against each other kind in one cycle,
* precise mode entered and left,
* an interrupt held off by a serializing micro-op,
* a divide on I3 or F1 withheld by divide ready alone, outside the two
  cycles after a divide select,
* an FP-to-integer micro-op selected on I3 in the cycle after a booking kept
  it off,
* a restore whose flush id is a whole ROB ahead of the head, alone, with a
  result of the head in its restore cycle and with one in its flush cycle,
* each of the five constants renamed, a constant source in RR, a constant
  previous mapping retired and a restore to a checkpoint whose map names a
  constant.

Each is written as one or more ``cover property`` statements in bound
checkers, so that Verilator counts its hits in the coverage data:

* ``rtl/check/spk_cover_chk.sv`` is bound into ``spk_top`` and holds all
  but two of them,
* ``rtl/check/spk_prf_bank_cover_chk.sv`` is bound into every
  ``spk_prf_bank`` and counts the full write queue. The ``spk_prf_bank``
  unit testbench and ``wq_full_burst`` reach it,
* ``rtl/check/spk_live_cover_chk.sv`` is bound into every
  ``spk_live_file`` and counts a kept write whose register, from the next
  cycle on, only the checkpoint taken in its cycle names.

``dv/coverage/cover_points.txt`` lists the properties with the case that
each stands for. A load-miss cancel is matched to the load issued on the
same port two cycles earlier with the same ROB id, and a dependent is a
micro-op in the stage with a source that names the load's destination. The
recovery kinds are those of the restore command, and the offer of a load
marked by a precise report counts as an exception. The pairs are those that the
choice order allows: a serializing micro-op wins over every kind, then an
interrupt, then a trap or an exception, and a replay and a mispredict win
over each other by age. A trap and an exception never meet, because a trap
needs precise mode and an exception needs it off.

Two listed pairs can never be hit. They are marked with ``!`` in the list,
with their reason, and ``make coverage`` fails if either is ever hit. A
serializing micro-op never meets a trap (``c_serial_over_trap``) or an
exception (``c_serial_over_exc``). The ROB registers its exception report,
and holds it invalid from the cycle in which a serializing micro-op
retires, so the report is invalid in the next cycle, when the serializing
request is presented. The exception pair was hit only by the immediate
restore of a violation report with ``precise`` set, which now marks its
load and reaches recovery through the same exception report.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench
again with ``--coverage-line --coverage-user`` into ``build/cov``, runs
every unit test and every line of ``dv/top/tests.txt`` on the seeds of
``make test`` (``scripts/run_tests.py --coverage``), and merges the data
files with ``verilator_coverage``. ``scripts/coverage.py`` reads the merged
lcov file and reports line and branch coverage of each file of
``rtl/spk.f``, and the hit count of every cover point. The testbench and
``rtl/check`` are left out of the instrumentation by
``dv/coverage/coverage.vlt``, but the cover properties are still counted.
Lines are the ``DA`` records of the lcov file and branches its ``BRDA``
records. Verilator keeps a branch point for each hierarchy, so a condition
on a parameter counts in every instance, and a branch that the top level
takes still counts as missed in a unit testbench that never takes it.

The target fails when line or branch coverage of the design is under 90%
after exclusions, when a cover point is at zero or missing from the data,
when a run leaves no data file, or when a test fails. A known failure stops
on its ``$fatal`` before Verilator writes its data, so a run that the test
runner counted as a known failure (its verdict file beside the log reads
``KNOWN``) is reported and left out, and any other run without data fails
the target. The functions of ``rtl/spk_pkg.sv`` are counted
in that file, wherever they are called. To see the uncovered lines, run
``verilator_coverage --annotate build/cov/annotate build/cov/merged.dat``
after the target.

``dv/coverage/exclusions.txt`` holds every exclusion as a file, a line
range, a piece of text that must be on the first line of the range, and the
reason. An exclusion whose text no longer matches, or which excludes
nothing, fails the target. The exclusions are of three kinds:

* functions that only compute a ``localparam``, so they run at elaboration
  and never in simulation,
* branches whose only statement is a ``return``, which Verilator 5.052 never
  counts (a case arm that only returns reads zero even in a function that
  runs every cycle),
* conditions on parameters that are constant in ``CFG_SERVER``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - design lines covered
     - 90%
     - 99.2% (2,610 of 2,630)
   * - design branches covered
     - 90%
     - 96.8% (11,231 of 11,606)
   * - cover points hit
     - all 36, or a stated reason
     - 35, and ``c_serial_over_trap`` is never hit, as its reason states
   * - wall-clock time of ``make coverage``
     - (CI as a whole aims at 30 minutes)
     - not measured in one piece, because the top-level coverage build alone
       took about 52 minutes with ``JOBS=2 BUILD_JOBS=2`` on the shared 8-core
       machine at a load average near 40

The figures are those of the coverage builds of ``make coverage`` on the
design of commit 7f903df, before the ROB stopped using the restore to
find its retire prefix, with the 36 exclusions of ``dv/coverage/exclusions.txt``, which take
out 137 lines and 991 branch points. The top-level build ran past the
1,800 s build time-out of ``scripts/run_tests.py``, so it was finished by
its own make, and the top-level tests, the rest of the unit tests and
``scripts/coverage.py`` were then run on it. Five top-level runs
(``rand_stream`` 11, ``perf_counters`` 5, ``nonrep_random`` 1 and
``slot_reuse`` 1 and 2) and the ``spk_recover`` and ``spk_rob`` unit tests
failed and left no data, so the figures are without them. The two lines
that are never reached are those of ``port_queue`` in ``rtl/spk_pkg.sv``,
which nothing calls. The lowest branch figure is that of
``rtl/spk_ram_2r2w.sv`` (64 of 72, 88.9%). The banks in the ``spk_arb``
unit testbench are never written on port 1, and those in the
``spk_prf_bank`` unit testbench never read past the last row. The top level
takes both branches, and they are not excluded. Without any exclusion the
suite covers 95.2% of the lines and 89.4% of the branches.

The 148 branch points of ``rtl/spk_iq.sv`` that are never taken (of 3,960)
lie in queues whose classes can never take them, because Verilator counts a
branch point in every instance. The one exception is an FP capture that the
IA queue of the unit testbench never sees. ST has one pick, so its second-pick logic and
``exactly_one`` never run. Only IA and IB hold one-cycle classes, so only
they broadcast at select. IA holds no class with a longer fixed latency, so
it never reserves a result bus or delays a broadcast, and ST never does
either. Only the divider picks of IB and FP open and close a divide window. Every line and
branch of ``rtl/spk_dispatch.sv`` is covered.

``redirect_storm`` also runs on seeds 1, 5 and 9, which reached three rare
pairs of recovery kinds (``c_serial_over_exc``, which is now unreachable,
``c_irq_over_replay`` and ``c_irq_over_trap``) that seeds 3 and 7 miss. After checkpoint slots and ROB
entries could be taken again in the cycle that frees them, none of these
seeds reached ``c_irq_over_trap`` or ``c_irq_over_exc`` any longer. Of seeds
10 to 25, about one in four reaches each of them, so seeds 10, 11 and 18
run as well (18 reaches both). After bound branches restarted from their
resolution, none of these seeds reached ``c_irq_over_trap``. Of seeds 19 to
42, seeds 25, 26, 32, 33 and 35 reach it, so seed 25 runs as well. Seed 36
of that sweep failed on a fault of the testbench (see Seed sweep) and runs
as well. These pairs are reached by the seeds chosen for them,
not by the way the storm schedules its events.

Measured figures
----------------

The figures that these tests and targets measure are kept in one place, the
Results table of the README, with the make target that measured each.

Static checks
-------------

``make lint`` runs Verilator ``--lint-only -Wall`` and slang (warnings as
errors) on ``rtl/spk.f`` with ``spk_top`` as top, first alone and then with
every checker of ``rtl/check``. Waivers are kept in ``rtl/lint/verilator.vlt``,
each with its reason.

``make elab`` elaborates ``spk_top`` with ``CFG_SERVER`` in Yosys through
``read_slang``, runs ``hierarchy -check`` and ``proc``, and fails on any latch
cell or ``proc_dlatch`` latch, on any net that nothing drives, and on
``check -assert`` (combinational loops, multiply driven nets). The design is
elaborated flat, so these checks cross unit boundaries. Note that
``read_slang`` turns an incomplete ``always_comb`` into a feedback path, so
that case is reported as a combinational loop.

Formal proofs
-------------

Four properties are checked with SymbiYosys on harnesses in ``dv/formal``
that instantiate the units at ``CFG_FORMAL`` (16 integer and 16 FP registers,
8 logical registers per class, 5 checkpoint slots, which are 4 checkpoints
plus the committed one, and a 16-entry ROB). A rename group takes up to
three checkpoints (``MAX_CKPT_PER_GROUP`` in ``spk_pkg``), and ``spk_rat``
lets a group take as many as there are free slots, so with four checkpoints
free a group of six can take three. The cover point ``c_three_ckpts`` shows
that the harnesses reach it. A branch that finds no slot binds, and the
harness models its mispredict as restore kind 3 of its environment: the
slot that the branch is bound to is restored and every ROB entry after that
slot's micro-op is flushed. When the bound slot has already committed, the
committed checkpoint is restored instead, or the retirement map in precise
mode. The environment also asserts that every such branch in its ROB is
bound to the nearest older checkpoint (``a_env_bound_near``). Every property is written once, as a clocked
``assert property`` of one expression, which SymbiYosys proves and Verilator
runs as a concurrent assertion. Cover points are written the same way as
``cover property``.

A fifth property, ``room_equiv``, is an equivalence proof. It shows that
``spk_prf_room`` computes the same next state and output as its earlier
form, which is kept as ``spk_prf_room_ref`` in
``dv/formal/spk_prf_room_ref.sv``, with the parameters that ``spk_prf``
passes for the integer and the FP file at ``CFG_SERVER``. Its harness
``dv/formal/fv_room_equiv.sv`` drives both forms from the same inputs and
reads their registers and internal counts by hierarchical name.

A sixth property, ``rob_age``, proves the flush test of the interface guide
(Redirect) on ``spk_pkg`` alone, for the 224-entry ROB of ``CFG_SERVER``. The
harness ``dv/formal/fv_rob_age.sv`` takes a free head id, an occupancy N of 0
to 224, a flush point k entries past the head (k at most N) and micro-ops in
flight at j and j2 entries past it (below N), all placed with ``rob_add``.
``a_flush_age`` requires ``rob_at_or_after`` to hold exactly when j >= k, and
``a_order`` requires ``rob_older`` of the two micro-ops to hold exactly when
j < j2. One combinational step covers every case. ``c_full_head_kept``
reaches a full ROB flushed past its youngest micro-op (N = 224, k = 224,
j = 0), the one case that the old test ``!rob_older(id, flush.rob)`` fails.
A clocked assertion is checked one step after its inputs, which a one-step
proof never reaches, so these properties are immediate assertions under
``FORMAL`` and concurrent assertions in the random run.

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make formal``
     - the random run of all harnesses in Verilator, then every proof and
       cover task
   * - ``make formal PROP=reg_conserve``
     - the random run, then the tasks of one property (``reg_conserve``,
       ``filter_safe``, ``arb_order``, ``fl_conserve``, ``room_equiv`` or
       ``rob_age``)
   * - ``FORMAL_JOBS=3 make formal``
     - the same with at most three tasks at once

The random run and the proof tasks share one pool of processes. Its size is
the number of cores, or ``FORMAL_JOBS``, and never more than the free memory
in GB. Each task prints the steps it has checked, and then a line
``formal: <task> PASS`` or ``formal: <task> FAIL`` that names the kind of
task, its depth, its engine, the covers reached and its time in seconds. A
property ends with ``formal: <property> PASS`` only when all of its tasks
passed, and a closing line gives the number of tasks that passed and failed
and the wall time. A failed proof, a counterexample, an unreached cover, a
solver error, an unknown result or a run past ``FORMAL_TIMEOUT`` (600 s by
default) is a FAIL, and so is a random run that does not reach
``TEST PASSED``. The target fails on any FAIL. Each task works in
``build/formal/<task>``, where a counterexample or cover trace is left as
``engine_0/trace*.vcd``.

The decode stimulus of the rename harnesses puts a mark on any micro-op of a
class that takes no checkpoint: none, a constant with any index, or a move.
Source 0 of a move can be x0, an integer or FP register, or a register that
an older move of the same group writes, so copies of x0, FP moves and move
chains all reach rename. ``a_elim_as_marked`` expects, from the decode
fields alone, which RN2 slots are eliminated, the constant each constant
mark names, and for an eliminated move the tag that its source 0 has at its
slot (the speculative map or an older slot of the group). It also requires
the move bit on every eliminated move that names a register and on no slot
without a move mark. A move that takes a constant may carry either value.
``a_group_as_map`` requires every previous mapping in RN2 to be the map entry
that the slot replaces. ``a_names_in_range`` accepts a register or a
constant of its file in every map, checkpoint and previous mapping, an RN2
destination that is not eliminated must be a register, and
``a_counts_mapped`` requires each bank's mapped count to equal the number of
speculative map entries that name a register of that bank, so a shared
register counts once for each name and no constant is counted. In
``fl_conserve`` the solver can drive constant destinations and previous
mappings on the RN2 group. The cover tasks must also reach a constant
renamed in each file, a copy of x0 renamed, a move of each file eliminated,
a move that executes under the group rule, a constant previous mapping
retired and a restore to a checkpoint that names a constant.

Results
~~~~~~~

The two rename properties run as three bounded tasks each, which trade
group width for depth. The ``wide`` task lets decode offer full groups of
six and checks 5 steps from reset (reset and 4 cycles). The ``narrow`` task
offers at most two micro-ops a group (``HEAD_SLOTS=2``) and checks 6 steps.
Groups of two include single micro-ops, so ``narrow`` also covers what a
task with one micro-op a group would reach at the same depth. The
``triple`` task offers at most three micro-ops a group (``HEAD_SLOTS=3``),
the narrowest group that can take three checkpoints, and checks 6 steps, so
the state restored from a checkpoint of such a group is checked. All three
use ``smtbmc bitwuzla``, which finished the wide step 4 in under 2 minutes
on a loaded machine where ``yices`` had not finished it in 20.

Each bounded task has a cover task (``wide_cover``, ``narrow_cover``,
``triple_cover``) with the same group width and depth, which must reach
every cover point listed for it below. A cover that is not reached means
that the depth proves too little.

.. list-table::
   :header-rows: 1

   * - Cover point
     - State reached
     - ``wide`` (depth 5)
     - ``narrow`` (depth 6)
     - ``triple`` (depth 6)
   * - ``c_ckpt_all_used``
     - all four checkpoints in use
     - step 4
     - step 4
     - step 4
   * - ``c_restore_all_used``
     - a restore to a checkpoint while all four are in use
     - step 4
     - step 4
     - step 4
   * - ``c_restore_retire_map``
     - a restore to the retirement map
     - step 3
     - step 3
     - step 3
   * - ``c_bound_restore``
     - a branch without a checkpoint restores the live slot it is bound to
     - step 4
     - left out (step 6)
     - step 5
   * - ``c_bound_restore_committed``
     - a branch without a checkpoint restores its bound slot after that slot
       has become the committed checkpoint
     - left out
     - left out
     - left out (``deep_cover``)
   * - ``c_three_ckpts``
     - a group that fires with three checkpoints
     - step 3
     - left out (groups of two)
     - step 3
   * - ``c_three_ckpts_restored``
     - the cycle after a restore to a checkpoint that a group with three
       checkpoints took
     - left out
     - left out (groups of two)
     - step 5
   * - ``c_retired_reg_reused``
     - a register freed after retire and handed out again in RN1
     - left out
     - left out (``deep_cover``)
     - left out (``deep_cover``)
   * - ``c_int_free_empty``, ``c_fp_free_empty``
     - the integer or FP freelist empty
     - step 4
     - left out (step 6)
     - step 5
   * - ``c_int_move_renamed``, ``c_fp_move_renamed``, ``c_move_exec``
     - an eliminated move of each file fires, and a move whose source 0 an
       older move-marked slot writes fires as an executed micro-op
     - step 3
     - step 3
     - step 3
   * - ``c_share_two``
     - a share count of two, so three retired names of one register
     - left out
     - step 5
     - step 5
   * - ``c_shared_freed``
     - the pending free of a register that an eliminated move named
     - left out
     - step 5
     - step 5
   * - ``c_pending_restore_ckpt``
     - a pending free in the cycle of a checkpoint restore, the retire of the
       previous cycle having freed it
     - left out
     - step 5
     - step 5
   * - ``c_pending_restore_map``
     - a pending free in the cycle of a retirement-map restore
     - left out
     - left out (``deep_cover``)
     - left out (``deep_cover``)
   * - ``c_write_dropped_at_ckpt`` (``filter_safe``)
     - a write dropped by the filter while the firing group takes a
       checkpoint
     - step 3
     - step 3
     - step 3
   * - ``c_write_shared_overwritten`` (``filter_safe``)
     - a write to a register that the speculative map names while a live
       ROB entry holds it as its previous mapping
     - not run
     - step 4
     - not run
   * - ``c_write_named_by_ckpt`` (``filter_safe``)
     - a write to a register that only the checkpoint taken in that cycle
       keeps named, because a younger slot of the group remaps it
     - step 3
     - step 3
     - step 3

A cover point left out of a task is excluded from its cover run by a define
(``FORMAL_WIDE``, ``FORMAL_NARROW``, ``FORMAL_TRIPLE``). The step in
parentheses is where a cover run at a larger depth first reached it. Full
groups retire no earlier than step 4, so the wide task reaches no pending
free. A register freed in step t is applied by the freelist in t+1 and
offered from t+2, so a retired register comes back no earlier than step 6,
one step past the narrow and triple depth. The same holds for a restore of
the retirement map after a retire, because precise mode must be entered by
a restore of the committed checkpoint first, and for a restore of a bound
slot that has committed, because nothing retires in a restore cycle.

These three covers run in ``reg_conserve_deep_cover`` (``FORMAL_DEEP``,
groups of three, depth 8), which must reach every one of them and also
reaches every cover point of the triple task. No bounded task checks the
properties in those states, so a retire followed in the next cycle by a
restore of the retirement map is checked only by the random run. A restore
of a checkpoint after a retire is checked by the narrow and triple tasks.
With groups of two the 8 free registers of a file last until step 6.

The cover traces show the three-checkpoint cases. In ``c_three_ckpts`` of
``reg_conserve_wide_cover`` (``engine_0/trace0.vcd``) the first group after
reset fires with three checkpoint takers on slots 1, 2 and 3, the other
micro-ops are bound to the nearest older checkpoint, one slot stays free,
and ``spk_rat`` writes all three copies in that cycle (``ckpt_write_rn2``
is ``111``). In ``c_three_ckpts_restored`` of ``reg_conserve_triple_cover``
(``engine_0/trace5.vcd``) a group of three takes slots 1, 2 and 3, the next
cycle restores slot 1, and the ring's youngest slot is 1 in the cycle that
the cover marks, where the properties are checked.

``fl_conserve`` is the core of ``reg_conserve`` on ``spk_freelist_file``
alone, and it is proved for all time by k-induction. It runs as two tasks,
``int`` and ``fp``, one for each register file at ``CFG_FORMAL`` size (16
registers, 5 checkpoint slots). The three pick slots of a group
(``pick_valid_rn2``, ``pick_slot_rn2``, ``pick_index_rn2``) are free
inputs. The induction closes at depth 2 and fails at depth 1.

The cover tasks ``int_cover`` and ``fp_cover`` run the same harness from
reset to depth 6, and each must reach three cover points:

.. list-table::
   :header-rows: 1

   * - Cover point
     - State reached
     - Step
   * - ``c_free_at_map_restore``
     - a pending free of a register that the retirement column still names,
       applied with a retirement-map restore
     - 2
   * - ``c_three_vectors_opened``
     - RN1 grants registers bound to three slots whose allocation vectors
       were empty, and in the next cycle the group fires with three picks
       on exactly those slots
     - 3
   * - ``c_three_vectors_restored``
     - the cycle after a restore to one of the three, while all three still
       held registers and no checkpoint committed, in which the restored
       slot's vector is empty and an older one of the three still holds its
       registers
     - 5

Because the proof holds in every state, these covers do not set a depth.
They show that the harness allows the case from reset. In the trace of
``c_three_vectors_restored`` in ``fl_conserve_int_cover``
(``engine_0/trace1.vcd``) slots 0, 1 and 2 open with slot 2 committed, and
the restore to slot 0 returns the vectors of slots 0 and 1 and keeps slot 2.

``room_equiv`` runs four steps for each file (tasks ``int_excess`` to
``fp_next``). The registers of both forms have no initial value and are
assumed equal out of reset, so the base case at step 0 already checks every
register value with every input, which is a complete combinational
equivalence of the next-state functions. With the equal reset values that
are asserted in reset, the two forms therefore agree in every cycle. One
task over the whole miter had not finished after 10 minutes with
``bitwuzla``, ``yices`` or ``boolector``, so the count of selects past their
ports is split at two cut points, and each step assumes only steps that
another task proves.

.. list-table::
   :header-rows: 1

   * - Step
     - Asserted
     - Assumed
   * - ``excess``
     - for every latency L, the selects of latency L that the new form marks
       as over their ports number max(0, ``select_due[L]`` -
       ``free_early[L+1]``) of the earlier form
     - equal registers
   * - ``sum``
     - the new form's ``select_need`` is the sum of those counts
     - equal registers
   * - ``need``
     - ``select_need`` is the same in both forms
     - equal registers, ``excess`` and ``sum``
   * - ``next``
     - ``arrive_d``, ``room_d`` and ``room_prf_count_wb`` are the same in
       both forms
     - equal registers and ``need``

``arb_order`` is bounded at 4 steps (``bmc``), and its cover task reaches
three or more reads of one bank in a group (``c_bank_three_reads``), three
distinct registers of one bank (``c_bank_three_regs``), a partial advance
(``c_partial_advance``) and a split read of the oldest slot
(``c_split_read``), all in step 3.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness and units
     - Proof
     - Result
   * - ``reg_conserve``
     - ``fv_reg_conserve``: ``spk_rat``, ``spk_freelist`` and ``spk_share``
     - bounded with ``smtbmc bitwuzla``: ``wide`` to depth 4, ``narrow`` to
       6 and ``triple`` to 5, the cover tasks at 5, 6 and 6
     - every task passes with move marks. With the restated invariant,
       ``wide`` at depth 5 and ``triple`` at depth 6 had not finished after
       40 and 38 minutes on a loaded machine, so their bounds were lowered
       by one step, in 76 s and 141 s
   * - ``filter_safe``
     - ``fv_filter_safe``: ``spk_rat``, ``spk_freelist``, ``spk_share``
       and ``spk_live``
     - bounded with ``smtbmc bitwuzla``: ``wide`` to depth 5, ``narrow``
       and ``triple`` to 6
     - every task passes with move marks, ``wide`` in 732 s and its cover
       task in 130 s on a loaded machine
   * - ``arb_order``
     - ``fv_arb_order``: ``spk_arb``
     - bounded with ``smtbmc yices``, depth 4
     - pass
   * - ``fl_conserve``
     - ``fv_fl_conserve``: ``spk_freelist_file``
     - unbounded, k-induction with ``smtbmc bitwuzla`` at depth 2, tasks
       ``int`` and ``fp``
     - pass
   * - ``room_equiv``
     - ``fv_room_equiv``: ``spk_prf_room`` and ``spk_prf_room_ref``
     - unbounded, combinational from free registers, ``smtbmc bitwuzla``,
       four steps for each of the integer and the FP file
     - pass
   * - ``rob_age``
     - ``fv_rob_age``: ``rob_at_or_after``, ``rob_older`` and ``rob_add``
       of ``spk_pkg``
     - unbounded, combinational from free inputs, ``smtbmc bitwuzla``, and
       a cover task
     - pass, the proof and the cover task in 1 s each. The random run of
       ``FORMAL_JOBS=2 make formal PROP=rob_age`` took 150 s, nearly all of
       it the Verilator build

Move elimination runs
~~~~~~~~~~~~~~~~~~~~~

The figures of this section come from the harnesses with move marks, on
the merged move-elimination RTL. Each task was run alone with ``sby`` on one
core, with two tasks at once, on a shared machine with a load of about 12
on 8 cores, and its wall time is given. The cover tasks marked below ran
before the covers that need more steps moved to ``deep_cover``, and failed
only on those covers, which ``deep_cover`` then reached.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind, depth and engine
     - Result
     - Time (s)
   * - ``reg_conserve_narrow``
     - bounded, 6, ``smtbmc bitwuzla``
     - pass
     - 1258
   * - ``reg_conserve_narrow_cover``
     - cover, 6, ``smtbmc yices``
     - 16 reached, then unreached ``c_pending_restore_map`` and
       ``c_retired_reg_reused``
     - 363
   * - ``reg_conserve_triple_cover``
     - cover, 6, ``smtbmc yices``
     - 19 reached, then unreached ``c_bound_restore_committed``,
       ``c_pending_restore_map`` and ``c_retired_reg_reused``
     - 216
   * - ``reg_conserve_deep_cover``
     - cover, 8, ``smtbmc yices``
     - pass, 22 of 22, the three deep covers in step 6
     - 236
   * - ``filter_safe_narrow``
     - bounded, 6, ``smtbmc bitwuzla``
     - pass
     - 66
   * - ``filter_safe_triple``
     - bounded, 6, ``smtbmc bitwuzla``
     - pass
     - 487
   * - ``filter_safe_narrow_cover``
     - cover, 6, ``smtbmc yices``
     - pass, 18 of 18
     - 95
   * - ``fl_conserve_int``
     - unbounded, induction at 2, ``smtbmc bitwuzla``
     - pass
     - 126
   * - ``fl_conserve_fp``
     - unbounded, induction at 2, ``smtbmc bitwuzla``
     - pass
     - 131
   * - ``fl_conserve_int_cover``
     - cover, 6, ``smtbmc bitwuzla``
     - pass, 3 of 3
     - 37
   * - ``fl_conserve_fp_cover``
     - cover, 6, ``smtbmc bitwuzla``
     - pass, 3 of 3
     - 51

``reg_conserve_wide``, ``reg_conserve_triple``, ``reg_conserve_wide_cover``
and ``filter_safe_wide`` and the wide and triple cover tasks of
``filter_safe`` have not been run to the
end on these harnesses. ``reg_conserve_wide`` had not finished step 4 after
30 minutes. ``reg_conserve_narrow`` took about nine times the 134 seconds
that it took on the constant-register RTL on the same machine, because of
the name counts, so the formal lane must be timed again before you rely on
its earlier total.
The random run (``SEED=1``, 20,000 cycles) passes on these harnesses. It
eliminates 300 integer and 548 FP moves, executes 8 moves under the group
rule, sees 76 cycles with a share count of two, frees 742 registers that a
move shared, meets 85 checkpoint restores and one retirement-map restore
with a pending free, and sees 422 writes of a shared register after one of
its names was overwritten.

The figures below are from four runs, one property each, of
``FORMAL_JOBS=2 FORMAL_TIMEOUT=1800 make formal PROP=<property>`` on a
shared machine with a load of about 20 on 8 cores. Every task passed and
every listed cover was reached. The random run took 192 seconds in the
first target, nearly all of it the Verilator build after a harness change,
and 4 to 5 seconds in the others, which found the build up to date. The
``reg_conserve`` and ``filter_safe`` figures come from later runs of the
same command, after bound branches and their restores were added to the
harness, with a load of about 15 to 18. Their random runs took 115 and 235
seconds, most of it the build. The ``fl_conserve`` figures come from a later run of
``FORMAL_JOBS=2 make formal PROP=fl_conserve``, after its cover tasks were
added, with a load of about 10. Its random run took 89 seconds, again
nearly all of it the build.
The ``room_equiv`` figures come from one run of
``FORMAL_JOBS=4 make formal PROP=room_equiv`` on the same shared machine.
Its random run took 223 seconds, nearly all of it the build, and the two
``need`` tasks took about 300 seconds each, half the default
``FORMAL_TIMEOUT``, so you may need a longer timeout on a busier machine.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
     - Wall time (s)
   * - ``make formal PROP=reg_conserve``
     - pass, 6 of 6 tasks, random run pass
     - 321
   * - ``make formal PROP=filter_safe``
     - pass, 6 of 6 tasks, random run pass
     - 613
   * - ``make formal PROP=fl_conserve``
     - pass, 4 of 4 tasks, random run pass
     - 198
   * - ``make formal PROP=arb_order``
     - pass, 2 of 2 tasks, random run pass
     - 35
   * - ``FORMAL_JOBS=4 make formal PROP=room_equiv``
     - pass, 8 of 8 tasks, random run pass
     - 325

.. list-table::
   :header-rows: 1

   * - Task
     - Kind, depth and engine
     - Covers reached
     - Time (s)
   * - ``reg_conserve_wide``
     - bounded, 5, ``smtbmc bitwuzla``
     -
     - 110
   * - ``reg_conserve_narrow``
     - bounded, 6, ``smtbmc bitwuzla``
     -
     - 71
   * - ``reg_conserve_triple``
     - bounded, 6, ``smtbmc bitwuzla``
     -
     - 202
   * - ``reg_conserve_wide_cover``
     - cover, 5, ``smtbmc yices``
     - 7 of 7
     - 35
   * - ``reg_conserve_narrow_cover``
     - cover, 6, ``smtbmc yices``
     - 4 of 4
     - 34
   * - ``reg_conserve_triple_cover``
     - cover, 6, ``smtbmc yices``
     - 10 of 10
     - 69
   * - ``filter_safe_wide``
     - bounded, 5, ``smtbmc bitwuzla``
     -
     - 307
   * - ``filter_safe_narrow``
     - bounded, 6, ``smtbmc bitwuzla``
     -
     - 153
   * - ``filter_safe_triple``
     - bounded, 6, ``smtbmc bitwuzla``
     -
     - 272
   * - ``filter_safe_wide_cover``
     - cover, 5, ``smtbmc yices``
     - 9 of 9
     - 77
   * - ``filter_safe_narrow_cover``
     - cover, 6, ``smtbmc yices``
     - 6 of 6
     - 59
   * - ``filter_safe_triple_cover``
     - cover, 6, ``smtbmc yices``
     - 12 of 12
     - 85
   * - ``arb_order_bmc``
     - bounded, 4, ``smtbmc yices``
     -
     - 34
   * - ``arb_order_cover``
     - cover, 4, ``smtbmc yices``
     - 4 of 4
     - 24
   * - ``fl_conserve_int``
     - unbounded, induction at 2, ``smtbmc bitwuzla``
     -
     - 108
   * - ``fl_conserve_fp``
     - unbounded, induction at 2, ``smtbmc bitwuzla``
     -
     - 108
   * - ``fl_conserve_int_cover``
     - cover, 6, ``smtbmc bitwuzla``
     - 2 of 2
     - 16
   * - ``fl_conserve_fp_cover``
     - cover, 6, ``smtbmc bitwuzla``
     - 2 of 2
     - 16
   * - ``room_equiv_int_excess``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 9
   * - ``room_equiv_int_sum``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 44
   * - ``room_equiv_int_need``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 310
   * - ``room_equiv_int_next``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 13
   * - ``room_equiv_fp_excess``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 11
   * - ``room_equiv_fp_sum``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 45
   * - ``room_equiv_fp_need``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 279
   * - ``room_equiv_fp_next``
     - unbounded, induction at 1, ``smtbmc bitwuzla``
     -
     - 18

What the bounded proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rename proofs see at most 4 cycles after reset with full groups and 5
with groups of two or three. They reach every cover point above, but no
state that needs more cycles to build up, such as a freelist that empties
and then refills from retire, or a second group with three checkpoints
after a restore to the first. The random run of the harnesses covers such
long traces with the same assertions. The next step did not finish in the
time tried: the wide step 5 in 20 minutes (``bitwuzla``) and the narrow
step 6 in 9 minutes (``bitwuzla``), with other jobs loading the machine.

k-induction was tried on ``arb_order`` and did not close. At depth 1 it
fails on an unreachable state of the reference, and at depth 2 and 3 it had
not finished after 5 minutes with ``yices`` or ``bitwuzla``. ``abc pdr`` had
not finished after 15 minutes. The three arbiter checks that count distinct
registers per bank, and the check that the early-read marks match the
reference, run only in the random run of the harness. The rename proofs are
not inductive as they stand. Their state joins the RAT, the checkpoint
copies, the freelist and the ROB model, and no helper invariants relating
them have been written.

Environment
~~~~~~~~~~~

``dv/formal/spk_formal_env.sv`` stands in for decode, the ROB and recovery
in the two rename harnesses. Both harnesses instantiate it, ``spk_rat``,
``spk_freelist`` and ``spk_share`` through one module,
``dv/formal/spk_formal_rename.sv``, which is also the only place that reads
state inside the units (the maps, the checkpoint copies, the slot ring, the
free vectors and the share counts) and which holds
the shared cover points. Each of its inputs is a free choice that it
turns into a legal one, so the harnesses need no assumption other than
reset in the first cycle, and the same harness runs under random stimulus.
That one assumption is held in ``dv/formal/spk_formal_reset.sv``, which
every harness instantiates.
It follows the rules of the interface guide and the microarchitecture
guide:

* The decode head is a prefix of valid slots with any class and
  destination. Only source 0 is driven, because a move copies it. The other
  sources are unused, because neither property depends on them.
* Nothing retires in a restore cycle, as in ``spk_rob``.
* The ROB takes the group in the cycle it fires and keeps each micro-op's
  destination, previous mapping and checkpoint. ``rob_rat_free_rn1`` counts
  the RN2 group as allocated.
* Retire takes up to six micro-ops in order, only whole regions, with at
  most two region ends a cycle. In precise mode the harness retires one
  micro-op a cycle, which is fewer than the block can.
  A checkpoint commits when its micro-op retires.
* A restore goes to the checkpoint of a live micro-op that does not retire
  in that cycle, to the committed checkpoint for an interrupt or an
  exception (which turns precise mode on), or, in precise mode, to the
  retirement map. The ROB drops the
  younger micro-ops in the same cycle.
* The close request is never raised in precise mode or after a cycle that
  retired, and no micro-op retires while a close is requested or arriving.
  The close marks the youngest micro-op as a region end. A close that finds
  the ROB empty is ignored, as ``spk_rob`` does, which happens when a
  ``UC_SYS`` waits on a region that precise mode has already retired.
* The retirement map is kept by the environment from the retire stream. The
  freelist receives the registers that it names together with the pending
  frees of ``spk_share``, which is what the retirement column of
  ``spk_live`` holds. Each retire slot carries the move bit of its ROB
  entry.

The environment also reports two faults of the units under proof as
assertions: a group that fires into a full ROB (``a_env_rob_room``) and a
close of a youngest micro-op that already ends a region
(``a_env_close_open``). LSQ credits
are always available, and bank-read stalls come from a free input.

The freelist harness ``dv/formal/fv_fl_conserve.sv`` has no rename unit and
no ROB. Every input of ``spk_freelist_file`` is a free choice, and only slot
numbers are folded into the ring of 5 slots, so it also covers sequences
that the rename unit never sends, such as freeing a register that is
already free. The pending frees (``shr_all_free_rt``) are free choices
within the file, except integer register 0, and so are the per-bank names
of the retirement map. The retire slots are driven idle, because the
freelist no longer reads them. The harness keeps its own record of the registers held
outside the freelist, updated from the interface alone:

* A register that RN1 is granted (requested, offered, taken, and no restore
  in that cycle) becomes held, and young with the checkpoint slot it is
  bound to.
* A pending free releases its register and drops it from every allocation
  vector.
* A commit makes the young registers of the committed slot, and of the
  first committed checkpoint when two commit, no longer young.
* A restore to a checkpoint releases the young registers whose slot lies
  outside the range from the committed slot up to the restored slot.
* A restore to the retirement map leaves exactly the registers that the
  retirement column names, less the pending frees of that cycle, held, and
  none young. ``c_free_at_map_restore`` must reach such a restore with a
  pending free of a register that the column still names.

What is proved
~~~~~~~~~~~~~~

``reg_conserve`` checks the conservation invariant of the microarchitecture
guide (see Shared marks) for each file and each physical register. A name
is an entry of the speculative map or the previous mapping of a live ROB
entry, and the destination of an RN2 slot also counts as one. The checks
are:

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_names_once``
     - the speculative map and the previous mappings of the live ROB entries
       hold as many names of the register as the retirement map and the
       destinations of the live ROB entries, because each entry moves one
       name from the map into its previous mapping. A wrong previous
       mapping breaks the count at once
   * - ``a_free_unnamed``
     - the register is free exactly when it has no name and no pending free
   * - ``a_pending_unnamed``
     - a register whose free is pending has no name, so a free decided
       while a name is left fails here
   * - ``a_share_count``
     - the share count is the number of retirement-map names less one, or
       zero when the retirement map does not name the register
   * - ``a_ckpt_not_free``
     - no checkpoint slot after the committed one, other than slots still to
       be written by RN2 or an idle close, names a free register or one
       whose free is pending
   * - ``a_names_in_range``
     - every name is a register or a constant of its file

Together these cover allocation, elimination, the free decision at retire
and its application in the next cycle, and a one-cycle restore of any live
checkpoint, because every restore is followed by a cycle in which the
properties are checked again.

``fl_conserve`` checks, for every cycle after reset with no bound on the
number of cycles, that the free vector of the file is exactly the
complement of the held record (``a_free_exact``), so no register is lost or
owned twice. It also checks that every register offered in RN1 is inside the
file and not held (``a_offer_free``) and that no two slots are offered the
same register (``a_offer_distinct``). The induction rests on four lemmas,
which are asserted and proved like the properties: each allocation vector
holds exactly the young registers bound to its slot (``a_alloc_young``), a
young register is held, bound to a slot inside the ring and never integer
register 0 (``a_young_tag``), each bank's pick is its lowest free row
(``a_pick_lowest``), and the bank order is a permutation (``a_order_perm``).

``filter_safe`` checks that every result on the six integer and four FP
result registers is kept when its register is named by the speculative map,
the retirement map, a checkpoint in the ring from the committed slot to the
youngest, or any of the up to three checkpoints that the RN2 group takes in
that cycle. The names come from ``spk_rat``, and each checkpoint of the
firing group is built in the harness from the map and the group up to its
own slot. Results never name a
register that the RN2 group is allocating, because such a register was
free until RN1, but they can name the register of an eliminated move in
RN2. The committed checkpoint is left out of the names, because at a region
boundary it equals the retirement map, and inside a region it can no longer
be restored, so a pending free clears its column in ``spk_live``. With move
marks in the groups this checks that the write of a shared register is
kept while any map names it, also when a younger slot of the move's own
group overwrites another of its names. ``c_write_shared_overwritten`` must
reach a write to a register that the speculative map names while a live
ROB entry holds it as its previous mapping.

``arb_order`` presents groups with any ready, x0 and class pattern, with
registers drawn from banks 0 and 1 and four rows per bank, so that three
distinct registers can meet in one bank. The arbiter has no size parameter
beyond the register count that sets where the constant tags begin, so the
harness gives each file 32 registers and no tag it presents is a constant.
The other banks use the same logic. The proof checks that:

* a slot advances only while it is valid and RR takes the group, and never
  while an older valid slot stays (``a_adv_prefix``),
* the RN2 stall is raised exactly when an AR slot stays
  (``a_stall_younger``),
* every source that needs a read in an advancing slot has a route
  (``a_routes_present``),
* each bank port that reads serves at least one routed source, and the two
  ports of a bank never read the same row (``a_ports_shared``),
* an oldest slot held back in one cycle advances in the next cycle that RR
  takes the group (``a_oldest_progress``).

It also checks that the AR register holds the valid bits and sources of a
reference AR register in the harness, which the group loads when it fires
and the advance empties, and that only the oldest slot has its early reads
done (``a_early_oldest``).

What is not proved
~~~~~~~~~~~~~~~~~~

* ``filter_safe`` is proved only to 5 steps from reset with full groups and
  6 steps with groups of two or three, ``reg_conserve`` to 4 steps with full
  groups, 6 with groups of two and 5 with groups of three, and
  ``arb_order`` to 4 steps.
* ``room_equiv`` covers only the two parameter sets that ``spk_prf`` passes
  at ``CFG_SERVER``. Other sets, such as those of the ``spk_prf_bank`` unit
  testbench, are checked only by simulation.
* ``fl_conserve`` is unbounded but covers the freelist alone. That the
  speculative map, the RN2 group and the ROB together hold exactly the
  registers that the freelist counts as held is proved only within the
  bounds of ``reg_conserve``. The pick order by mapped count is not checked,
  only that it is a permutation, and nothing checks that a free register is
  offered when one is left.
* The full invariant across ``spk_rat``, ``spk_freelist`` and the real
  ``spk_rob`` is not proved. The harness ROB is the environment's model, and
  the real ROB is covered by ``a_owned_once`` of ``spk_conserve_chk`` in the
  top-level tests.
* ``arb_order`` does not prove that a slot is held back only when it needs
  a third distinct register in a bank together with its older slots, that
  the grants equal a reference, or that each granted source reads its own
  row. These rest on counting distinct registers per bank, which the
  solvers did not close at step 3 within 5 minutes. The harness keeps them
  as ``a_adv_order``, ``a_routes_ref``, ``a_routes`` and ``a_state_early``
  (the early reads against the reference) for the random run only (left
  out under ``FORMAL``), and ``spk_arb_chk`` checks the routes in every
  test.
* Idle closes, precise-mode retire and restores of the retirement map are
  reached in the random run but may need more than 4 steps in the proof.
* The ready state that a reader takes through an eliminated move
  (``rat_rdy_inherit_rn1`` and the RN2 snoop of ``spk_ready``) is outside
  every harness. The rename harnesses leave the output open, and the unit
  and top-level tests check it.
* A share count is checked only up to the names that the depths allow (two
  extra names). Saturation at 31 is never reached.

Idle close in precise mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

A longer random run used to fail ``a_ckpt_not_free`` of ``reg_conserve``
at cycle 95,823 of ``SEED=12 CYCLES=200000 make formal PROP=reg_conserve``
(``+TRACE_FROM=<cycle>`` on ``build/formal/sim/sim`` prints the rename state
from a cycle on). In precise mode the last micro-op in the ROB retired in
the cycle a ``UC_SYS`` reached the decode-queue head, and ``spk_rat`` took
an idle close on the region it still counted as open. The close reached an
empty ROB and marked no entry, so its slot never committed. The harness
offers a new decode head in every cycle, so other micro-ops were bound to
the slot and freed registers that it still named. At the top level the
UC_SYS stays at the head and is the one micro-op bound to the slot. The
committed checkpoint later jumps over the slot without dropping its
allocation vector, which still names the UC_SYS's destination. Before the
fix, ``precise_sys_close`` reached the case in round 17, and ``a_close_idle``
of ``spk_rob_chk`` stopped the run.

``spk_rat`` now skips the idle close in a cycle that retires the last
micro-op in the ROB, and the UC_SYS is renamed in the next cycle without a
close. The formal environment reports a close on an empty ROB as an
environment fault (``env_close_bad``), as ``spk_rob_chk`` does. The random
run at seed 12 over 200,000 cycles and ``precise_sys_close`` pass.

Random run of the harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/tb_formal.sv`` drives every choice input of the harnesses
with ``$urandom`` for 20,000 cycles (``CYCLES`` and ``SEED`` change it) and
runs every assertion of the harnesses as a concurrent assertion in
Verilator, including the ones left out of the proofs. The room
equivalence harness is not part of it. The freelist harness
runs twice, once for each file. The run fails when a kind of event is never
reached. With seed 1 it fires 12,799 groups, retires 44,102 micro-ops,
makes 190 restores (152 of the committed checkpoint and 4 of the retirement
map) and 111 idle closes, and sees 3,733 arbiter stalls, 95 split reads,
44,290 kept and 24,547 filtered integer writes, 28,880 freelist grants and
1,081 restores that return registers to the integer freelist. It also
counts the states of the cover points and fails when one is never reached.
With seed 1 it sees 5,521 cycles with all four checkpoints in use and 66
restores in them, 10,108 registers handed out again after retire, 668
groups that fire with three checkpoints and 29 restores to a slot that such
a group took, 37 cycles with the integer freelist
empty, 558 writes named only by a new checkpoint and 5,832 writes dropped
while a checkpoint is taken, 7,712 groups with three reads of one bank and
3,638 partial advances. ``make formal`` runs it
in the same pool as the proofs.

Planted faults
~~~~~~~~~~~~~~

Each proof was shown to fail on a fault planted in a copy of ``rtl/`` under
``build/formal``, never in ``rtl/``, by running ``sby`` on the copy with
the same ``.sby`` file. The first four rows used the earlier tasks of the
rename proofs (``wide`` to depth 4, ``narrow`` to 5 and ``single``, one
micro-op a group, to 6) and have not been repeated at the current depths.
The next two rows drop the third checkpoint of a group and were run with
the ``wide`` task at depth 5 and with the random run (``SEED=1``, 20,000
cycles) on the copy. The ``room_equiv`` rows were run on the tasks named in
them.

.. list-table::
   :header-rows: 1

   * - Property
     - Fault planted in the copy
     - Result
   * - ``reg_conserve``
     - ``spk_freelist_file`` leaves an allocated register in the free vector
       (``free_d = free_keep;``)
     - every task fails ``a_owned_once`` at step 3
   * - ``filter_safe``
     - ``spk_live_file`` leaves the checkpoint columns out of the named
       vector (``named_d = named_d;``)
     - ``narrow`` fails ``a_int_kept`` at step 4 and ``single`` fails
       ``a_fp_kept`` at step 5. ``wide`` passes, because the first write
       that only a checkpoint names comes at step 4
   * - ``arb_order``
     - ``spk_arb`` checks only the slot itself for a bank conflict, not its
       older slots (loop ``older = slot`` instead of ``older = 0``)
     - fails ``a_adv_prefix`` and ``a_ports_shared`` at step 3
   * - ``fl_conserve``
     - ``spk_freelist_file`` keeps the allocation vector of the first
       checkpoint when two checkpoints commit in one cycle (second term of
       ``commit_slot_free`` set to ``1'b0``)
     - the induction of ``int`` fails on ``a_alloc_young``. The base case
       at depth 2 cannot reach the fault, so the task ends UNKNOWN, which
       is a FAIL. The same harness in ``bmc`` mode to depth 6 fails
       ``a_alloc_young`` from reset at step 4
   * - ``reg_conserve``
     - ``spk_rat`` never writes the third checkpoint copy of a group
       (``&& k < 2`` added to ``ckpt_write_rn2[k]``)
     - ``wide`` fails ``a_ckpt_not_free`` (integer file) at step 4, where
       the unwritten slot 3 names free registers. The random run fails the
       same assertion at cycle 60
   * - ``filter_safe``
     - ``spk_live_file`` never writes the third checkpoint column of a group
       (``&& k < 2`` added to ``copy_hit[k]``)
     - ``wide`` fails ``a_fp_kept`` at step 4. The random run fails the
       same assertion at cycle 261
   * - ``room_equiv``
     - ``spk_prf_room`` marks a late count as fitting only below the slack
       (``<`` for ``<=`` in ``count_fits``)
     - ``int_next`` and ``fp_next`` fail ``a_room_next`` at step 0
   * - ``room_equiv``
     - ``spk_prf_room`` counts a select over its port behind one earlier
       select of its latency only when two are ahead
       (``over = ahead_two`` for a free count of 1)
     - ``int_excess`` fails ``a_excess`` at step 0

The random run also fails on the ``filter_safe`` fault, at cycle 36 with
seed 1 (``a_fp_kept``).

The faults below were planted for move elimination in copies of the
repository outside it and run with the task named in each row. A fault in a
copy of the harness is named as such.

.. list-table::
   :header-rows: 1

   * - Property
     - Fault planted in the copy
     - Result
   * - ``reg_conserve``
     - ``spk_share`` also frees a register whose sum is zero after a loss
       (``|| (int_sum[p] == '0 && |losses)``)
     - ``narrow`` fails ``a_pending_unnamed`` (integer file) at step 5
   * - ``reg_conserve``
     - ``spk_share`` never counts a retiring move (``gains[k] = 1'b0``)
     - ``narrow`` fails ``a_share_count``, ``a_pending_unnamed`` and
       ``a_ckpt_not_free`` at step 5
   * - ``reg_conserve``
     - ``spk_rat`` ignores the group rule and eliminates a move whose source
       an older move-marked slot writes (``move_rn1 = move_copy_rn1``)
     - ``narrow`` fails ``a_elim_as_marked`` at step 3
   * - ``reg_conserve``
     - ``spk_rat`` takes a previous mapping without resolving it through an
       eliminated move (``prev_flat_rn1[s] = prev_direct_rn1[s]``)
     - ``narrow`` fails ``a_group_as_map`` at step 3. With
       ``a_group_as_map`` left out of a harness copy it fails
       ``a_names_once`` and ``a_counts_mapped`` at step 4
   * - ``reg_conserve``
     - ``spk_freelist_file`` leaves an allocated register in the free vector
       (``free_d = free_keep;``)
     - ``narrow`` fails ``a_free_unnamed`` at step 3
   * - ``fl_conserve``
     - ``spk_freelist_file`` keeps the pending frees held at a
       retirement-map restore (``| pending_free`` left out of
       ``retire_map_free``)
     - the induction of ``int`` fails on ``a_free_exact`` and the task ends
       UNKNOWN. The same harness in ``bmc`` mode to depth 5 fails
       ``a_free_exact`` from reset at step 3
   * - ``filter_safe``
     - ``spk_live_file`` keeps a previous-mapping bit only for registers
       marked shared before the group (``~shared_q`` for ``~mark`` in
       ``clear_kept``)
     - ``narrow`` fails ``a_int_kept`` at step 4

Mutation testing
----------------

``dv/mutants/table.tsv`` holds one-line faults drawn once by
``scripts/draw_mutants.py`` with ``shuf`` and the seed in
``dv/mutants/seed``. Half of the lines drive valid, ready, enable, state,
pointer or count signals. Each line's fault is one of: flipped comparison,
inverted condition, off-by-one constant, dropped enable, swapped ``&`` and
``|`` operands, and stuck-at on a control bit. Each row names the test that
must catch it, the unit's own testbench or a top-level test. After a change,
``scripts/draw_mutants.py --since <commit> --count N`` draws the new rows
from the lines added or changed since that commit only, so the new logic
gets its own faults.

Rows m42 to m53 cover the logic changed since commit ``f7c64a2``: the
whole-ROB retire limit, the restart and bound points of rename, the order of
recovery requests, the decode queue rule, and divide ready and bound points
in the issue queues and dispatch. One draw of 12 over every unit gave the
decode queue no row, the issue queues one, and ``spk_perf`` a row that only a
top-level test can catch. The rows were therefore drawn unit by unit, two
each, by giving the script each unit's files in this order:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since f7c64a2 --count 2 rtl/spk_rob.sv
   python3 scripts/draw_mutants.py --since f7c64a2 --count 2 rtl/spk_rat.sv rtl/spk_rat_ckpt.sv
   python3 scripts/draw_mutants.py --since f7c64a2 --count 2 rtl/spk_recover.sv
   python3 scripts/draw_mutants.py --since f7c64a2 --count 2 rtl/spk_decode_queue.sv
   python3 scripts/draw_mutants.py --since f7c64a2 --count 2 rtl/spk_iq.sv
   python3 scripts/draw_mutants.py --since f7c64a2 --count 2 rtl/spk_dispatch.sv

Each draw seeds ``shuf`` with the number of rows already in the table, so you
get the same rows only by repeating the draws in this order.

When they were drawn, each of m42 to m53 was built and run against its
unit test, two builds at a time, in 531 s, and 11 were killed. m53 survived
because the dispatch unit test presented no restore point, and it is killed
since that test gives every micro-op one and expects it kept only on a branch
or ``JALR`` without a checkpoint. A full ``make mutants`` (53 builds, two at a
time with ``-j 2``, C++ at ``-O0``) could not finish on this 8-core machine
while synthesis, layout and top-level tests of other work held the load
between 15 and 25. It was stopped after 51 minutes and 14 builds, with the
ten unmutated tests passing and m01, m02, m04 and m05 killed. The other 27
older rows were last run in full before the RTL changes since ``f7c64a2``,
so they still need a complete run.

Rows m54 and m55 cover the precise report mark in ``spk_recover``, drawn with
``python3 scripts/draw_mutants.py --since 02a6b9f --count 2
rtl/spk_recover.sv``. Each was applied to a copy and run against the
``spk_recover`` unit test with seed 1, and both were killed: m54 by
``a_mark_kind`` at cycle 35, m55 by a flush that the model did not expect at
cycle 1. The unmutated test passes with seeds 1 to 5. Row m01 now points at
line 441, where its text moved.

Rows m56 to m63 cover the constant registers, drawn from their lines in
``spk_rat``, ``spk_freelist``, ``spk_dispatch`` and ``spk_ready``. m59 and
m60 lie in ``spk_ready``, which has no testbench of its own, so
``rand_stream`` at seed 11 is their test. Row m59 now carries the operand
line of ``spk_ready`` without its constant test, which was taken out because
``spk_rat`` sets a constant source ready itself.

The table now holds 51 rows. The full ``make mutants`` of a clean-clone CI
run on the RTL of this tree killed 48 of them, m40 survived, waived as
equivalent with the reason that its row of ``dv/mutants/table.tsv`` gives,
and m44, m62 and m63 did not run because their lines had moved or gone. m44
and m63 were re-pointed and killed alone against the ``spk_rat`` unit test.

``make mutants`` runs the rows of every unit listed in
``dv/mutants/units_passing.txt``. It first checks that each named test passes
on the unmodified RTL, then applies each mutant to a copy of ``rtl/`` in
``build/mutants/<id>`` and runs the test there. A mutant is killed when the
test fails (``TEST FAILED``, an assertion or the cycle watchdog). A build
error, a wall-clock timeout or a line that is gone is not a kill, and fails
the target until the row is dealt with. A survivor fails the target unless
the table's waiver column gives its reason, for at most two rows. The run
ends with ``N killed, N survived, N not run``.

A row whose text no longer stands at its line is pointed at the line where
that text now stands, if it stands at exactly one place with the same
meaning. Otherwise the row leaves the table, its id is not used again, and it
is listed below. ``make mutants`` follows a moved line by itself only while
its text is unique in the file. A row whose text also stands elsewhere (m06,
m07 and m44) runs only at its recorded line, so you must re-point it by hand
when that line moves.

.. list-table:: Departed mutant rows
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - File
     - Reason
   * - m03
     - ``rtl/spk_dispatch.sv``
     - line gone: the steering rewrite removed the ready default of an
       operand that needs no wakeup
   * - m13
     - ``rtl/spk_live_file.sv``
     - line gone: the pick of a group's checkpoints moved into
       ``rtl/spk_ckpt_pick.sv``
   * - m14
     - ``rtl/spk_freelist_file.sv``
     - line gone: the six-slot chain that counted a group's mapped registers
       was replaced by per-bank population counts
   * - m15
     - ``rtl/spk_freelist_file.sv``
     - line gone: the pick of a group's checkpoints moved into
       ``rtl/spk_ckpt_pick.sv``
   * - m23
     - ``rtl/spk_decode_queue.sv``
     - line gone: a bound resolution now keeps the restore-cycle group as a
       mispredict does, and the line reads ``rcv_resolution_rs``
   * - m30
     - ``rtl/spk_iq.sv``
     - line gone: the captured bit of a new entry is taken from its write
       port ``k`` in a loop over the queue's write ports
   * - m32
     - ``rtl/spk_iq.sv``
     - line gone: ``exe_ready_q`` is one bit a pick and resets to ``'0``
   * - m34
     - ``rtl/spk_iq.sv``
     - line gone: ``entry_info_q`` is written from each write port under
       ``write_hot_is[k][i]``. The old text still stands twice, at the age
       matrix row and at the source tag write, neither of which is the
       faulted write
   * - m35
     - ``rtl/spk_iq.sv``
     - line gone: ``ordered_is`` was removed, and the hold of a load under
       ordered replay is part of the eligibility term
   * - m29
     - ``rtl/spk_rat.sv``
     - line gone: the dependence of an RN1 source also excludes a constant
       source, and the line was rewritten with the constant registers
   * - m37
     - ``rtl/spk_rob.sv``
     - line gone: ``close_hold`` now reads the close request of RN2 without
       the restore, because the retire prefix is found before the restore
       and cleared by it afterwards
   * - m62
     - ``rtl/spk_rat.sv``
     - line gone: a move mark is taken as constant 0 only when no source
       names a register, so the copy of source 0 was removed
   * - m63
     - ``rtl/spk_rat.sv``
     - line gone: the offer pick of a rename lookup leaves out eliminated
       moves as well as constants, and is formed inside the lookup function
       (m72 to m75 cover the new lookup lines)
