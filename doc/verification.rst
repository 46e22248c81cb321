Spantik-PRF verification plan
=============================

Spantik-PRF is verified by self-checking SystemVerilog testbenches in
Verilator, with every bound checker of ``rtl/check`` compiled in. Expected
values come from one transaction-level reference model of rename, dataflow
and retire, written from the interface guide, never from the RTL. Stimulus
is random on fixed seeds (``$urandom``) with directed cases on top, and every
run starts from random initial state (``+verilator+rand+reset+2``). Every
test ends with ``TEST PASSED`` or ``TEST FAILED: <reason>`` and stops on a
cycle watchdog rather than hanging.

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
   * - ``make lint``, ``make elab``, ``make mutants``
     - the static checks and the mutation run described below

Each unit testbench builds once into ``build/unit_<unit>`` and the top-level
testbench once into ``build/top``, and the top-level tests are chosen with
``+TEST=<name> +SEED=<n>``. A test that does not build, fails, or runs past
its wall-clock limit (``TEST_TIMEOUT``, 600 s by default) counts as failed.
A test listed in ``dv/known_failures.txt`` with its reason still runs and is
reported on a line of its own, but it is counted neither as passed nor as
failed. Every line that a test prints starting with ``RESULT`` (a measured
figure) is repeated in the ``make test`` output.

Unit testbenches
----------------

Only the hardest units get a testbench of their own. The others are covered
at the top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Checks
   * - ``spk_rat``
     - intra-group and RN1-against-RN2 dependences, x0, two checkpoints per
       group, one-cycle restore of any slot, the retirement map
   * - ``spk_freelist``
     - bank-balanced pick, allocation vectors returned by a restore, freeing
       at retire, no register lost or handed out twice
   * - ``spk_arb``
     - oldest-first grants, read sharing, partial advance, the
       three-reads-in-one-bank case over two cycles
   * - ``spk_prf_bank``
     - write order with a full queue, youngest-match forwarding, the room
       count, three or more writes to one bank while its queue is full
   * - ``spk_iq``
     - wakeup-select in consecutive cycles, speculative load wakeup and
       cancel, select withheld by bank room and port ready
   * - ``spk_rob``
     - region retire, exception priority, fflags accumulation, previous
       mappings freed at retire, commit backpressure
   * - ``spk_live``
     - reference masks, the write filter, a checkpoint copied in the cycle of
       the write
   * - ``spk_dispatch``
     - steering by queue rank, prefix advance, LSQ indices and credits
   * - ``spk_recover``
     - request priority, precise mode entry and exit, interrupt acceptance

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``rand_stream``
     - random micro-op groups at full width, mixed integer and FP, 40% of
       sources ready at rename, one branch per eight micro-ops, no
       mispredicts, execution models always ready
   * - ``redirect_storm``
     - mispredicts, memory-order replays (plain ones bound to a live
       checkpoint or to the committed checkpoint, and precise ones),
       exceptions, traps in precise mode, interrupts and serializing
       micro-ops together over 30,000 cycles, with random port backpressure,
       commit backpressure and LSQ credit holds. Loads return in 3 to 5
       cycles, or in 12 to 40 cycles for one load in ten, as variable-latency
       results without a load-miss cancel. The test prints the restores won
       by each event kind and fails when a kind or a kind of backpressure is
       missing
   * - ``cosim``
     - a program built with ``gcc-riscv64-unknown-elf``, replayed from an
       ISA simulator's commit log with random wrong paths (``PROG=``)
   * - ``same_reg``
     - every slot reads one register (no bank-conflict stall allowed)
   * - ``redirect_replay``, ``redirect_exc``, ``redirect_irq``
     - one recovery kind at a time under traffic
   * - ``b2b_alu``, ``late_consumer``
     - dependent single-cycle micro-ops, and consumers selected one and two
       cycles after the earliest
   * - ``steer_uneven``
     - steering with uneven queue occupancy
   * - ``mispredict_latency``
     - mispredicts with a full decode queue and 200 micro-ops in flight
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
       ``filter_ckpt``, ``wq_full_burst``
     - the corner cases below

Reset is asserted alone, in mid-traffic, and followed by a decode group in
the first cycle after it ends.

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
     - Writers of one bank, renamed one a group, wait on a held load and wake
       together, while held loads and divides of the same bank write as soon
       as the room allows their ranks. The queue of each bank is modelled from
       the kept writes in WB. Three or more writes must fill a queue to 8 entries in one cycle.
       A cycle that would leave more than 8 entries, or a room output above
       the entries left, fails the test.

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
* Every valid/ready output holds its payload until it is taken.

Cover points
------------

The cover points below must each be hit at least once over the suite:

* a full decode queue in a restore cycle,
* two checkpoints taken in one group, and a group stalled for a checkpoint
  slot,
* a bank conflict that holds back a younger slot, and a three-read slot in
  one bank,
* a write queue at 8 entries with three new results for its bank,
* a load-miss cancel with a dependent in each stage from RN1 to DS,
* a filtered write and a write kept only by a checkpoint of the same cycle,
* each recovery kind winning against each other kind in one cycle,
* precise mode entered and left,
* an interrupt held off by a serializing micro-op.

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured by
     - Result
   * - micro-ops per cycle through rename and retire, 50,000 cycles
     - at least 5.4
     - ``make test TEST=rand_stream SEED=11``
     - not measured yet
   * - rename cycles with a bank-conflict stall
     - under 1%, and 0 when every slot reads one register
     - ``make test TEST=rand_stream SEED=11``
     - not measured yet
   * - share of filtered writes
     - printed for information
     - ``make test TEST=rand_stream SEED=11``
     - not measured yet
   * - cycles from a mispredict to the first correct-path micro-op in RN1,
       with 200 micro-ops in flight
     - 2
     - ``make test TEST=mispredict_latency SEED=1``
     - not measured yet
   * - dependent single-cycle micro-ops issued in consecutive cycles
     - yes
     - ``make test TEST=rand_stream SEED=11``
     - not measured yet
   * - mutants killed
     - 30 drawn, at most two waived survivors
     - ``make mutants``
     - not measured yet
   * - worst setup slack of the whole block at 333 MHz, slow corner
     - 0 ps or more
     - ``make synth`` (outside CI)
     - not measured yet
   * - routed unit: unrouted nets, router DRC, setup and hold slack at both
       corners
     - none, none, 0 ps or more
     - ``make pnr UNIT=spk_prf_bank`` (outside CI)
     - not measured yet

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

Mutation testing
----------------

``dv/mutants/table.tsv`` holds one-line faults drawn once by
``scripts/draw_mutants.py`` with ``shuf`` and the seed in
``dv/mutants/seed``. Half of the lines drive valid, ready, enable, state,
pointer or count signals. Each line's fault is one of: flipped comparison,
inverted condition, off-by-one constant, dropped enable, swapped ``&`` and
``|`` operands, and stuck-at on a control bit. Each row names the test that
must catch it, the unit's own testbench or a top-level test.

``make mutants`` runs the rows of every unit listed in
``dv/mutants/units_passing.txt``. It first checks that each named test passes
on the unmodified RTL, then applies each mutant to a copy of ``rtl/`` in
``build/mutants/<id>`` and runs the test there. A mutant is killed when the
test fails (``TEST FAILED``, an assertion or the cycle watchdog). A build
error, a wall-clock timeout or a line that is gone is not a kill, and fails
the target until the row is dealt with. A survivor fails the target unless
the table's waiver column gives its reason, for at most two rows. The run
ends with ``N killed, N survived, N not run``.
