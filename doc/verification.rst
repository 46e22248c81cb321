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
     - wakeup-select in consecutive cycles, load wakeup at the hit latency, a
       cancel of a source woken but not selected and of one woken before its
       queue write, a kill in the load shadow also through a child's
       wakeup, reissue after a kill, a cancel in a restore cycle and one for
       a squashed load, select withheld by bank room and port ready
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
     - mispredicts, memory-order replays, exceptions and interrupts under
       traffic and backpressure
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

The corner cases of the requirements are each a directed case: a producer
writing back while its consumer is in AR or RR, a mispredict in the cycle of
a checkpoint allocation and a bank stall, a replay bound to the committed
checkpoint, a filtered write to a register named by a checkpoint taken that
cycle, and three or more writes to one bank with its queue full. Reset is
asserted alone, in mid-traffic, and followed by a decode group in the first
cycle after it ends.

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
     - ``make test TEST=redirect_storm SEED=3``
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
