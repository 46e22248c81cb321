Spantik-PRF interface
=====================

Spantik-PRF sits between decode and the execution clusters of one core. You
instantiate it as ``spk_top #(.CFG(spk_pkg::CFG_SERVER))``, the one
configuration shipped. Every port group is a packed struct of ``spk_pkg``.
One clock (``clk``, 333 MHz) and one active-low asynchronous reset
(``rst_n``) serve the whole block.

Timing conventions
------------------

Every input except the result buses is registered at the block boundary, and
every output comes from a flop. The result buses arrive late in their cycle
and only feed the result registers and the late-forward mux of the issue
registers. The load-miss cancel is registered too, and also passes one gate
level into the kill flops. In the tables below, *cycle t* is the cycle in which a value is
presented on the port.

A micro-op is identified by its ROB id (``rob_id_t``), a ROB index of 0 to 223
with a wrap bit that toggles each time the index wraps. Of two ids in flight,
the older is the one ``spk_pkg::rob_older()`` returns true for. That order
holds only for ids fewer than 224 apart. A flush id can be 224 ahead of the
ROB head, so it is compared by the rule given under Redirect.

Reset
-----

``rst_n`` can fall at any time. It must rise synchronously with ``clk``,
from your reset synchronizer and with the input timing of the other ports,
because the block has no synchronizer of its own.

While ``rst_n`` is low, no port accepts a transfer: ``spk_dec_ready_dq`` is
low, no issue port is valid, the commit port is not valid, and the flush and
trap outputs are idle. Result buses, reports, resolutions, credits and the
interrupt input are ignored. Reset maps logical register i of each class to
physical register i and marks those registers ready. It frees every other
register, empties the decode queue, the pipeline, the issue queues and the
ROB, and makes the committed checkpoint and the retirement map equal to the
reset map. The LQ and SQ credit counts return to 64 and 48. Register values
are undefined after reset, so a program must write a register before it reads
it. Decode may offer a group in the first cycle after ``rst_n`` rises, and
the block accepts it.

The execution units and the load-store unit must be reset with the block.
After ``rst_n`` rises, no result, report, cancel, resolution or
variable-latency result may be presented for a micro-op that was on an issue
port before reset, because the room count and the queues start empty and
count none of them.

Decode
------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``dec_spk_valid_dq``
     - in
     - logic
     - a group is offered
   * - ``dec_spk_group_dq``
     - in
     - ``dec_group_t``
     - up to six micro-ops and the new-stream mark
   * - ``spk_dec_ready_dq``
     - out
     - logic
     - the group is taken in this cycle

A group transfers when valid and ready are both high. The valid slots of a
group must form a prefix (slot 0 first, in program order). Ready is high when
at least six of the 18 decode-queue entries are free.

.. list-table:: ``dec_uop_t`` fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - slot holds a micro-op
   * - ``uclass``
     - class (``uclass_e``), which selects the port and the latency
   * - ``func``
     - function code, passed through to the port
   * - ``src[0..2]``
     - source registers (class ``RC_NONE``, ``RC_INT`` or ``RC_FP``, index 0 to
       31). Integer index 0 reads zero and is never renamed
   * - ``dst``
     - destination register. An integer index 0 allocates nothing
   * - ``imm``
     - immediate, passed through
   * - ``ftag``
     - fetch tag, passed through and returned by the trap output. It holds
       the index of the fetch-target queue entry (``FTQ_W``, 6 bits, high
       part) and the halfword offset of the instruction in that entry's
       fetch block (``FOFS_W``, 5 bits, low part). Decode keeps the map to
       full addresses
   * - ``exc_valid``, ``exc_cause``
     - decode-time exception. The micro-op does not execute and traps when
       its region is the oldest. Its destination is never written, so its
       readers wait until the exception's restore flushes them
   * - ``idiom``
     - idiom mark (``idiom_t``): ``kind`` is ``ID_NONE``, ``ID_CONST`` or
       ``ID_MOVE``, and ``const_idx`` names the constant of an ``ID_CONST``
       mark (see Idiom marks)

Classes and ports:

.. list-table::
   :header-rows: 1

   * - Class
     - Ports
     - Result bus
     - Latency
   * - ``UC_ALU``
     - I0, I1, I2, I3
     - int 0 to 3
     - 1
   * - ``UC_BRANCH``, ``UC_JAL``, ``UC_JALR``
     - I0, I1
     - int 0, 1
     - 1
   * - ``UC_SYS`` (CSR, FENCE, FENCE.I, SFENCE.VMA, AMO, LR, SC, MRET, SRET, WFI)
     - I0
     - int 0
     - 1
   * - ``UC_MUL``
     - I3
     - int 3
     - 3
   * - ``UC_DIV``
     - I3
     - int 3
     - variable
   * - ``UC_F2I`` (FP compare, classify, move and convert to integer)
     - I3
     - int 3
     - 2
   * - ``UC_LOAD``
     - L0, L1
     - int 4, 5 (integer destination) or FP 2, 3 (FP destination)
     - ``lat_load`` (3) on a hit, variable on a miss
   * - ``UC_STORE``
     - S0
     - none (completes by report)
     - variable
   * - ``UC_FPU`` (FP arithmetic and integer-to-FP)
     - F0, F1
     - FP 0, 1
     - 4
   * - ``UC_FDIV``
     - F1
     - FP 1
     - variable
   * - ``UC_NOP``
     - none
     - none
     - completes when renamed

A ``UC_SYS`` micro-op always takes a rename checkpoint. A conditional branch
(``UC_BRANCH``) or ``UC_JALR`` takes one only while a slot is free and its
group has taken fewer than three. Otherwise it goes on without one and is
issued with ``bound`` set (see Branch resolution). A ``UC_SYS`` micro-op sits alone in its region and issues only
when it is the oldest micro-op in the ROB. At its retire, every younger
micro-op is flushed (kind ``RK_SERIAL``) and decode restarts after it.

Decoding RV64GC
~~~~~~~~~~~~~~~

Decode turns every RV64GC instruction into exactly one micro-op. No
instruction needs more than three sources and one destination, so none is
split. A compressed instruction is decoded as its 32-bit expansion. The
immediate field holds the instruction's sign-extended immediate, the U-type
immediate in bits 31 to 12, or the CSR number. The function code is chosen
by decode and passed through to the port.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Class
     - Sources 0, 1, 2
     - Destination
   * - LUI, AUIPC
     - ``UC_ALU``
     - none
     - x rd
   * - integer immediate and register operations, W forms included
     - ``UC_ALU``
     - x rs1, x rs2 (register forms)
     - x rd
   * - any of the two rows above with rd = x0 (NOP and hints)
     - ``UC_NOP``
     - none
     - none
   * - MUL, MULH, MULHSU, MULHU, MULW
     - ``UC_MUL``
     - x rs1, x rs2
     - x rd
   * - DIV, DIVU, REM, REMU and their W forms
     - ``UC_DIV``
     - x rs1, x rs2
     - x rd
   * - JAL
     - ``UC_JAL``
     - none
     - x rd
   * - JALR
     - ``UC_JALR``
     - x rs1
     - x rd
   * - conditional branches
     - ``UC_BRANCH``
     - x rs1, x rs2
     - none
   * - integer and FP loads
     - ``UC_LOAD``
     - x rs1
     - x rd or f rd
   * - integer and FP stores
     - ``UC_STORE``
     - x rs1 (base), x rs2 or f rs2 (data)
     - none
   * - FMADD, FMSUB, FNMADD, FNMSUB
     - ``UC_FPU``
     - f rs1, f rs2, f rs3
     - f rd
   * - FADD, FSUB, FMUL, FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX, FCVT between FP
       formats
     - ``UC_FPU``
     - f rs1, f rs2 (two-operand forms)
     - f rd
   * - FCVT from an integer, FMV to an FP register
     - ``UC_FPU``
     - x rs1
     - f rd
   * - FDIV, FSQRT
     - ``UC_FDIV``
     - f rs1, f rs2 (FDIV)
     - f rd
   * - FEQ, FLT, FLE, FCLASS, FMV to an integer register, FCVT to an integer
     - ``UC_F2I``
     - f rs1, f rs2 (compares)
     - x rd
   * - CSR accesses
     - ``UC_SYS``
     - x rs1 (register forms)
     - x rd
   * - AMO, LR, SC
     - ``UC_SYS``
     - x rs1, x rs2 (not LR)
     - x rd
   * - ECALL, EBREAK, FENCE, FENCE.I, SFENCE.VMA, MRET, SRET, WFI
     - ``UC_SYS``
     - none
     - none

An unused source has class ``RC_NONE``. An FP micro-op returns the flags it
raised with its result, and the commit port ORs the flags of the micro-ops
that retire.

Idiom marks
~~~~~~~~~~~

Decode can mark a micro-op that rename may complete without executing it.
A marked micro-op keeps its class, function, sources and destination, so it
is still correct if it executes. A mark is a promise that the destination
receives exactly the constant (``ID_CONST``) or exactly source 0, bit for bit
(``ID_MOVE``), that the instruction would write. Decode never marks a
micro-op with a decode-time exception, one of a class that takes a
checkpoint, or one that can raise anything when it executes. An assertion
checks the first two at the decode port.

Each file has a table of constants, one entry for each ``const_idx``:

.. list-table::
   :header-rows: 1

   * - File
     - ``const_idx``
     - Value
   * - integer
     - 0, 1, 2
     - 0, 1, -1
   * - FP
     - 0, 1
     - +0.0 (``0x0000000000000000``), single-precision +0.0 NaN-boxed
       (``0xFFFFFFFF00000000``)

For RV64GC decode marks these instructions:

.. list-table::
   :header-rows: 1

   * - Instructions
     - Mark
   * - XOR, SUB or SUBW of a register with itself, ADDI or ORI of x0 with 0,
       ADD, OR or ADDW of x0 with x0, ADDIW of x0 with 0
     - ``ID_CONST``, integer 0
   * - ADDI or ADDIW of x0 with 1, and with -1
     - ``ID_CONST``, integer 1 and 2
   * - FMV.D.X from x0
     - ``ID_CONST``, FP 0
   * - FMV.W.X from x0
     - ``ID_CONST``, FP 1
   * - ADDI of a register other than x0 with 0, ADD or OR of such a register
       with x0
     - ``ID_MOVE``
   * - FSGNJ.D with equal sources
     - ``ID_MOVE``

Decode puts the copied register of a move in source 0. For ADD or OR with
rs1 = x0 (C.MV among them) that means rs2 in source 0 and x0 in source 1,
the reverse of the decoding table above. A copy of x0 is always a constant,
never a move. FCVT from x0 is never
marked, because an invalid dynamic rounding mode must still trap, and
neither is FSGNJ.S, because an input that is not properly NaN-boxed gives
the canonical NaN.

Rename completes a ``UC_ALU`` or ``UC_FPU`` micro-op with an ``ID_CONST``
mark and a renamed destination (not x0) whose ``const_idx`` is in its file's
table: the destination is renamed to that constant, and the micro-op
allocates no register, reads none of its sources and takes no bank port,
issue-queue entry, port or result bus. It still takes
a ROB entry, retires in order and counts in ``retired`` of the commit port.
Any later reader of the destination receives the constant's value on its
issue port, exactly as if the micro-op had executed. Rename ignores a mark
on a micro-op of another class or without a renamed destination, and an
index that its file's table does not hold, and such a micro-op executes as
its class.

A micro-op with an ``ID_MOVE`` mark whose source 0 is x0 and whose other
sources are x0 or unused is completed as a constant 0 of its destination's
file, under the same conditions as an ``ID_CONST`` mark. A move mark whose
source 0 is x0 and whose source 1 names another register is ignored, so that
a copy decoded with the sources in their table order still executes
correctly.

Rename eliminates a ``UC_ALU`` or ``UC_FPU`` micro-op with an ``ID_MOVE``
mark, a renamed destination and a source 0 of the destination's file other
than x0, unless an older micro-op of the same rename group carries a move
mark and has that source 0 as its destination. The destination then names
the register that source 0 names, and the micro-op completes at rename as a
constant does. A move of a register that holds a constant takes the
constant. A move that follows another move of its group executes, which the
mark allows, so you can count on elimination only for a move whose source
was written outside its group or by an unmarked micro-op. Any reader of the
destination, and every later reader of source 0, receives the same value
on its issue port as if the move had executed.

Recovery and the decode queue
-----------------------------

A restore happens in the cycle after the winning request was presented (the
*restore cycle*), and the flush output is valid in the cycle after that (the
*flush cycle*). In the restore cycle the decode queue drops what it holds.

Decode follows branch resolutions itself, by the rule in Recovery requests
in one cycle, and offers the restart of the resolution it follows from the
next cycle on, as the first group of a new stream (``new_stream`` set). The
restart of a branch with its own checkpoint is the branch's correct
successor. The restart of a branch without one (``bound`` set) is the
micro-op after the fetch tag ``bound_pt.ftag`` of its resolution. From there
decode fetches the correct path again, and at the branch (``ftag`` of the
resolution) it follows the target that the branch unit resolved. The decode
queue treats both kinds alike:

* When a resolution wins the restore (kind ``RK_MISPREDICT`` or
  ``RK_BOUND``), the group offered in the restore cycle is taken if it has
  ``new_stream`` set, and its first micro-op enters rename (RN1) two cycles
  after the resolution was presented. Until a group with ``new_stream`` set
  is taken, every group without it is discarded.
* After any other restore (a replay, an exception, an interrupt, a trap or a
  serializing retire), the groups offered in the restore cycle and in the
  flush cycle are discarded, because they belong to a resolution that lost.
  Decode restarts at ``flush.rob`` and offers it from the cycle after the
  flush cycle. Every group is discarded until one with ``new_stream`` set is
  offered from that cycle on. A flush cycle that is also the restore cycle of
  a followed resolution follows the first bullet instead, so a group with
  ``new_stream`` set that is offered in it is taken.
* The flush of a resolution (kind ``RK_MISPREDICT`` or ``RK_BOUND``) is never
  a restart. It names the oldest squashed micro-op for the execution units,
  and for ``RK_BOUND`` also the branch.

A flush of another kind is not a restart either when decode follows, in the
flush cycle or in the cycle before it, a resolution whose branch is older
than ``flush.rob``. That resolution restores after the flush's own restore,
so its restart stands. A resolution that decode followed and whose branch is
at or younger than ``flush.rob`` is void: its restart is discarded, and it no
longer limits the resolutions of the next cycle.

While groups are discarded, ``spk_dec_ready_dq`` is high, so decode sees them
taken. Outside a recovery, ``new_stream`` is ignored.

Issue ports
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``spk_exe_valid_ex[p]``
     - out
     - logic
     - a micro-op is presented on port p
   * - ``spk_exe_uop_ex[p]``
     - out
     - ``iss_uop_t``
     - class, function, immediate, fetch tag, ROB id, destination tag, LQ and
       SQ index, ``bound`` (a branch without a checkpoint of its own), and the
       three operand values
   * - ``exe_spk_ready_is[p]``
     - in
     - logic
     - port p may be selected
   * - ``exe_spk_div_ready_is[p]``
     - in
     - logic
     - the divide unit of port p can take a divide (read for I3 and F1 only)

Ports are numbered as ``port_e``: I0 to I3 are 0 to 3, L0 and L1 are 4 and 5,
S0 is 6, F0 and F1 are 7 and 8. A port must take every micro-op presented to
it, because it is selected two cycles before. When ``exe_spk_ready_is[p]`` is
low in cycle t, no micro-op is presented on p in cycle t+3. Micro-ops already
selected may still arrive in cycles t+1 and t+2.

Operand ``opnd[i]`` carries the value of source i. A source of class
``RC_NONE`` or integer register 0 reads zero. ``dst`` names the physical
destination (``rclass`` and index) that the result must carry. ``lq`` is
valid for loads and ``sq`` for stores.

Dependent single-cycle micro-ops issue in consecutive cycles: a consumer of
an ALU micro-op on any port can be presented in the cycle after its producer.

The divide units on I3 (``UC_DIV``) and F1 (``UC_FDIV``) belong to the
execution cluster, and the block assumes nothing about them (one unpipelined
divider, several, or a pipelined one). Each tells the block through
``exe_spk_div_ready_is[p]`` whether it can take a divide. The input has the
timing of the port ready: high in cycle t allows a divide to be presented on
p in cycle t+3. Because the input is registered, the block cannot see the
effect of its own divide in time, so after a divide is selected it withholds
divides on that port for two cycles, whatever becomes of that divide. The
unit must drive the input low from the cycle in which a divide is presented
on its port until it can take another.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Block
     - Divide unit
   * - s
     - selects divide D1 on p
     -
   * - s+1
     - selects no divide on p
     -
   * - s+2
     - selects no divide on p, presents D1
     - takes D1 and drives the input low
   * - s+3 and later
     - selects a divide on p only if the input was high in the cycle before
     - drives the input high in cycle r when it can take the next divide,
       which is presented in r+3 at the earliest

A divide that is killed or flushed after its select never reaches the unit.
The unit then sees nothing and keeps its input high, and from s+3 the block
again follows the input alone. The unit must drop a flushed or killed
divide. ALU, multiply and FP-to-integer micro-ops on I3, and FP arithmetic
on F1, keep issuing while a divide is in the unit. No bus cycle is reserved
for the divide result, which follows the rule for variable-latency results
in Bank room.

Result buses
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``exe_spk_int_result_ex[6]``
     - in
     - ``result_t``
     - integer result buses 0 to 5
   * - ``exe_spk_fp_result_ex[4]``
     - in
     - ``result_t``
     - FP result buses 0 to 3

Each bus belongs to one port (see the class table). A result carries the
ROB id, the destination tag from the issued micro-op (class ``RC_NONE`` when
there is none), the 64-bit value and fflags. Every executed micro-op except a
store presents exactly one result, also when it has no destination, and that
result completes it. A fixed-latency micro-op presented on its port in cycle
t presents its result in cycle t + latency - 1. A variable-latency result
(divide, FP divide and square root, load miss) may come at any later cycle, but
only while the room count of its destination bank is at least the bus's rank
(see Bank room). A result arriving in the cycle the flush output is valid, or
later, must not belong to a flushed micro-op.

Two results never name the same destination register in one cycle.

Load-miss cancel and kill
-------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``lsu_spk_cancel_ex[2]``
     - in
     - ``cancel_t``
     - the load on L0 (index 0) or L1 (index 1) missed
   * - ``spk_exe_kill_ex[p]``
     - out
     - logic
     - the micro-op presented on port p in this cycle is cancelled

Loads are scheduled for a hit. A load presented on L0 or L1 in cycle t
either hits, and presents its result in cycle t + ``lat_load`` - 1 (cycle t+2
with ``CFG_SERVER``), or misses, and then asserts the cancel of its port in
cycle t+2 with its ROB id instead of a result. Every load that is presented
and not killed does exactly one of the two. The data of a missing load comes
later, at the earliest in cycle t+3, as a variable-latency result under the
bank-room rule.

A load broadcasts its wakeup in the cycle it is presented, so a dependent
single-cycle micro-op reaches its port three cycles after the load and takes
the load's data from the bus through the late forward:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Load
     - Dependent
   * - t-2
     - selected
     -
   * - t
     - presented on L0 or L1
     -
   * - t+1
     -
     - selected
   * - t+2
     - result on its bus, or cancel
     - payload read and late forward
   * - t+3
     -
     - presented on its port (killed if the load missed)

A micro-op selected before the block can act on the cancel (in cycle t+1 or
t+2 for a load presented in t) depends on the hit, directly or through other
micro-ops that the load's wakeup reached. When the load misses, such a
micro-op is presented in cycle t+3 or t+4 with ``spk_exe_kill_ex[p]`` high,
and micro-ops selected later wait for the data. The kill is high only
together with ``spk_exe_valid_ex[p]``.

The execution unit must drop a killed micro-op as if it had not been
presented. It presents no result, branch resolution or report for it, and a
killed load or store makes no memory access and asserts no cancel. The block
presents the micro-op again once its operands are valid, at the earliest in
the second cycle after the miss data is presented. Stores, branches and FP
micro-ops follow the same rule as integer ones.

Bank room
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``spk_exe_int_room_wb[8]``
     - out
     - 4 bits each
     - room count of integer banks 0 to 7
   * - ``spk_exe_fp_room_wb[8]``
     - out
     - 4 bits each
     - room count of FP banks 0 to 7

Physical register p is in bank p mod 8. Each result bus has a fixed rank:
integer buses 0 to 5 are ranks 1 to 6, FP buses 0 to 3 are ranks 1 to 4. A
variable-latency result for bank b may be presented on a bus of rank r in
cycle t only if the room count of bank b in cycle t is at least r. The count
is 0 to 8. It is 8 after reset and whenever the bank has nothing queued or
due, and it is never more than 8 minus the entries that the bank's write
queue holds at the start of the cycle in which you see it. The count is
registered, so a result presented under it is written however many other
writers of the bank are active in the same cycle. Every result that is
presented and not filtered is written. Results are written in the order of
the cycles in which they are presented, and in rank order within a cycle.

A variable-latency result is presented only in a cycle in which its bus
carries no fixed-latency result, because the bus belongs to its port and the
port's fixed-latency results arrive at a fixed cycle. The execution unit
holds the result until such a cycle, as it does while the count is below
the bus's rank.

When more writers want a bank than its room lets through, the lower ranks go
first. A variable-latency result of a rank above the count must wait on its
bus, and the issue ports of a rank above the count hold back their micro-ops
for that bank, while they can still issue micro-ops for other banks. A writer
can wait as long as lower ranks keep the count below its rank, and the count
returns to 8 once the bank has nothing queued or due. The wait is bounded in
the core, because a waiting result holds back the retire of its micro-op, so
the registers of the bank that new micro-ops can take run out and the lower
ranks stop writing the bank. How the count is formed is described in the
microarchitecture guide (Write queue room).

Branch resolution
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``bru_spk_resolve_ex[2]``
     - in
     - ``resolve_t``
     - resolutions from I0 and I1

A resolution names the branch's ROB id and fetch tag (``ftag``, as
presented on the issue port) and whether it mispredicted. It also returns
``bound`` and ``bound_pt`` as the issue port presented them. Every
``UC_BRANCH`` and ``UC_JALR`` presents exactly one resolution, in the same
cycle as its result or earlier. A branch without a checkpoint shares its
region with its own wrong path, and that region can retire in the cycle
after the branch completes, so a later resolution could restore a state that
has already retired. The block asserts this rule.

A mispredicting resolution is decided in the next cycle. If the branch took
a checkpoint at rename, its checkpoint is restored and every younger
micro-op is flushed (kind ``RK_MISPREDICT``). If it took none (``bound`` set),
its bound checkpoint is restored and every micro-op after that checkpoint is
flushed, the branch included (kind ``RK_BOUND``). The bound checkpoint is the
nearest older live checkpoint. Rename records it in ``bound_pt``
(``bound_pt_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``committed``
     - always clear, because rename never binds a branch to the committed
       checkpoint. The block asserts this
   * - ``rob``
     - ROB id of the micro-op that took the bound checkpoint
   * - ``at``
     - always clear
   * - ``ftag``
     - fetch tag of the micro-op that took the bound checkpoint

For a bound branch the flush starts at the micro-op after ``bound_pt.rob``.
The *restore point* of a resolution, which orders the resolutions of one
cycle, is the branch itself for a branch with its own checkpoint, and
``bound_pt`` for a bound branch.

Memory-order violation
----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``lsu_spk_violation_ex``
     - in
     - ``violation_t``
     - a load must be replayed

The report names the load. It restores the load's bound checkpoint (the
nearest older checkpoint, or the committed checkpoint) and flushes every
micro-op after that checkpoint, the load included. A violation must be
reported no later than the completion report of the store that detects it.

With ``precise`` set the report asks for precise mode, and outside precise
mode it restores nothing at once. The block marks the load's ROB entry
(``rcv_rob_mark_rs``) whatever checkpoint the load is bound to, and the ROB
treats the marked entry as one holding an exception, so the load's region
cannot retire. The ROB offers the marked entry as it offers an exception,
once its region is the oldest and every older micro-op has completed, with
``rob_exc_t.replay`` set. The block then restores the committed checkpoint
(flush kind ``RK_EXCEPTION``), flushes every micro-op from the ROB head and
starts precise mode, and decode restarts at the oldest flushed micro-op. No
trap is presented, and the load runs again in precise mode. In precise mode
a micro-op retires once it and every older micro-op have completed without
an exception, up to six a cycle, and a retire group ends at the first region
end. A load that must wait for an older store of its own region to drain
must ask this way, because the store can only drain after it retires, and
outside precise mode its region cannot retire before the load completes.

``spk_lsu_precise_rt`` is high while precise mode is on. It rises in the
flush cycle of the restore that starts precise mode. It falls in the flush
cycle of a trap or interrupt restore, and otherwise in the cycle after the
retire that commits the first checkpoint taken after precise mode began. A
serializing restore leaves it high.

A report with ``precise`` set must arrive no later than the cycle in which
the load's result or completion report is presented, or, when an older store
detects the violation, no later than that store's completion report.
Otherwise the load's region can retire before the mark is seen. The block
asserts that every mark is seen before retire can pass its load. A mark for
a load that is no longer in the ROB is ignored, and so is a mark for a load
that a restore of the same cycle flushes (an older mispredict, an
exception, an interrupt or a serializing retire).
An exception reported for the load before the mark arrives wins, with the
same restore. A marked load that is older than an exception entry of its
region is offered first, also with the same restore. A mark made outside
precise mode never reaches precise mode, because precise mode begins only
with a restore that flushes every micro-op.

The ROB offers a marked load only once every older micro-op has completed.
You must therefore report every load that you hold for precise mode, each
with its own report, because an older held load without a report never
completes and the offer would wait for it for ever. In precise mode, never
set ``precise`` on a report that names the oldest micro-op. Its mark would
be replayed at the head, and the same report after each replay would
repeat this without end. The block asserts this rule.

In precise mode a violation on a load bound to the committed checkpoint,
with or without ``precise`` set, also marks the load's ROB entry, the load
cannot retire, and the micro-ops older than the load go on retiring. The
mark reaches the ROB before the load can reach a retire slot because the
violation comes no later than the completion report of the older store. When
the load is at the ROB head and everything older has retired, the ROB offers
it with ``rob_exc_t.replay`` set. In precise mode this restores the
retirement map and flushes every micro-op from the load on (kind
``RK_REPLAY``, ``flush.rob`` names the load), so decode restarts at the
load. Precise mode stays on. Such a restore does not put loads in order,
because the store that found the violation is older than the load and has
retired. A violation on a load bound to a live checkpoint is replayed at
once in precise mode.

A plain replay (flush kind ``RK_REPLAY``) also puts loads in order, because
the replayed load and the store that found the violation run again with the
same timing, and the load could otherwise run ahead of the store for ever.
A load that the block selects from the cycle after the restore on is
presented only once every older micro-op has completed without an exception.
Other classes are not held.

The ordering lasts until the checkpoint that ends the replayed load's region
retires. No restore, precise-mode entry or precise-mode exit ends it earlier.
The block counts checkpoints for this, so after a later restore to an older
point the ordering lasts until as many checkpoints have retired since the
replay as there were, at the replay, after the committed checkpoint up to and
including the one that ends the load's region.

A report with ``precise`` set does not start the ordering, because it is
not a plain replay. The load of such a report runs again in precise mode,
where the load-store unit performs it only at the ROB head, so no younger
store can find a violation on it during the access. The ordering that an
earlier plain replay started can still be on at that point, and it holds
younger loads as described above.

Exception and completion reports
--------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``exe_spk_report_ex[4]``
     - in
     - ``report_t``
     - reports from L0, L1, S0 and the integer cluster

A report with ``complete`` set completes the named micro-op (stores complete
this way). A store's completion report may come in the cycle in which the
store is presented on S0, or later. A report with ``exc_valid`` set marks an
exception with ``exc_cause``. An exception must be reported no later than
the micro-op's completion.

Load and store queue credits
----------------------------

``lsu_spk_credit_rt`` (``credit_t``) returns freed LQ and SQ entries, up to 6
of each a cycle. The block starts with 64 LQ and 48 SQ credits, takes one for
each load or store it renames, and gets back the entries of flushed
micro-ops by itself. The load-store unit returns an entry only after the
commit port has named it. LQ and SQ indices are handed out in program order,
modulo 64 and 48.

Commit
------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``spk_lsu_commit_valid_rt``
     - out
     - logic
     - micro-ops retired
   * - ``spk_lsu_commit_rt``
     - out
     - ``commit_t``
     - number retired, loads and stores among them, OR of their fflags
   * - ``lsu_spk_commit_ready_rt``
     - in
     - logic
     - the record is taken

A commit record is made for every cycle in which micro-ops retire, and it is
presented from the next cycle on. Records are presented in order, and each
holds until taken. Up to two records wait in the block, and retire stalls
while two are waiting, so retire runs at most one record ahead of a port
that stops taking them. Loads and stores retire in program order, so the
counts name the oldest entries of the LQ and SQ.

Redirect
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``spk_fe_flush_rs``
     - out
     - ``flush_t``
     - one-cycle flush: kind, oldest flushed ROB id, new LQ and SQ tails, and
       for kind ``RK_BOUND`` the ROB id and fetch tag of the branch
   * - ``spk_fe_trap_rs``
     - out
     - ``trap_t``
     - one-cycle trap: cause, interrupt flag, fetch tag of the trapping
       micro-op. Valid in the flush cycle of an ``RK_TRAP`` or
       ``RK_INTERRUPT`` flush, together with the flush
   * - ``spk_lsu_precise_rt``
     - out
     - logic
     - precise mode is on

The flush output is valid in the cycle after the restore cycle. From that
cycle on, execution units and the load-store unit must drop every micro-op
whose ROB id is at or younger than ``flush.rob`` and present no result,
resolution or report for it. Results that arrive in the restore cycle for
flushed micro-ops are dropped by the block.

A micro-op with ROB id ``id`` is at or younger than ``flush.rob`` exactly when
``id == flush.rob || rob_older(flush.rob, id)``, which is
``spk_pkg::rob_at_or_after(id, flush.rob)``. The test ``!rob_older(id,
flush.rob)`` must not be used. When the ROB is full and its youngest
micro-op mispredicts, ``flush.rob`` has the index of the ROB head and the
other wrap bit, 224 entries ahead of the head. ``rob_older()`` then holds in
neither order, so that test would drop the head, which must stay.

.. list-table:: Flush kinds
   :header-rows: 1

   * - Kind
     - Request
     - Oldest flushed micro-op (``flush.rob``)
     - Restart
   * - ``RK_MISPREDICT``
     - mispredict of a branch with its own checkpoint
     - the micro-op after the branch
     - none, decode restarted from the resolution at the branch's correct
       successor
   * - ``RK_BOUND``
     - mispredict of a branch without a checkpoint
     - the micro-op after ``bound_pt.rob``
     - none, decode restarted from the resolution at ``bound_pt``, with the
       branch (``branch_rob``, ``branch_ftag``) steered to its resolved
       target
   * - ``RK_REPLAY``
     - memory-order violation, or in precise mode a marked load at the ROB
       head
     - the micro-op after the load's bound checkpoint, or the ROB head when
       the load is bound to the committed checkpoint (the load itself for a
       marked load)
     - ``flush.rob``
   * - ``RK_EXCEPTION``
     - exception, or outside precise mode a load marked by a violation with
       ``precise`` set
     - the ROB head
     - ``flush.rob``, in precise mode
   * - ``RK_TRAP``
     - exception in precise mode, at the ROB head
     - the ROB head
     - the trap handler
   * - ``RK_INTERRUPT``
     - interrupt
     - the ROB head
     - the trap handler, which returns to ``flush.rob``
   * - ``RK_SERIAL``
     - retire of a ``UC_SYS`` micro-op
     - the micro-op after it
     - ``flush.rob``

``branch_rob`` and ``branch_ftag`` are zero in a flush of any other kind.

Interrupt and non-repeatable accesses
-------------------------------------

``irq_spk_pending`` is a level. The block takes the interrupt at the next
point where the ROB is not empty, no region is part-way through retire and no
``UC_SYS`` micro-op has issued without retiring. In precise mode the region
condition does not apply, because the retirement map is complete after every
micro-op. The block restores the committed checkpoint (the retirement map in
precise mode), flushes everything and presents a trap with ``interrupt`` set,
``cause`` zero and the fetch tag of the oldest flushed micro-op. The interrupt
controller supplies the cause.

A load that must happen exactly once (a device read) asks for precise mode
with a violation report that has ``precise`` set, no later than its own
completion. The report marks the load, so its region cannot start to retire,
and an interrupt that arrives before the restore is taken at a region
boundary as usual. Start the access only while ``spk_lsu_precise_rt`` is
high and the load is the oldest micro-op. A load that you reported while
precise mode was off is always flushed by the restore that starts precise
mode, so never perform it. In the flush cycle of that restore, apply the
flush before you look for the oldest micro-op. The block asserts that
``lsu_spk_nonrep_rt`` rises only in precise mode.

From the cycle the load-store unit starts such an access until the commit
port names the load, it holds ``lsu_spk_nonrep_rt`` high, and the block
takes no interrupt. A restore that flushes every micro-op (a trap, an
interrupt, or a restore of the committed checkpoint) leaves no region
part-way through retire, and after a trap in precise mode the committed
checkpoint equals the retirement map. Once the access has started at the
head, no request of a younger micro-op can flush it: a younger violation on
a load bound to the committed checkpoint only marks that load (see
Memory-order violation), and every other request restores a checkpoint
younger than the head. The load-store unit can therefore report every
violation as soon as it finds it.

On the second run a branch ahead of the load can take a checkpoint that it
did not take on the first, and precise mode ends when that checkpoint
retires. Precise mode can therefore end before the load is the oldest
micro-op. If ``spk_lsu_precise_rt`` falls while you hold such a load that
has not started, report it again with ``precise`` set.

Event counters
--------------

The block counts its events in 23 counters of 64 bits, which software reads,
clears and presets through one register port. At 333 MHz and ten events a
cycle, the most that any counter takes, a counter wraps only after 170
years, so software need not handle a wrap.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``csr_spk_perf_req``
     - in
     - ``perf_req_t``
     - one register access: valid, write, address, write data
   * - ``spk_csr_perf_rsp``
     - out
     - ``perf_rsp_t``
     - the response to the access presented two cycles earlier

Register access
~~~~~~~~~~~~~~~

An access is presented for one cycle with ``valid`` high and is always
taken, so you can present one access in every cycle. ``addr`` is a register
number (0 to 255), not a byte address, and every register is 64 bits wide.
Every access presented in cycle t gets exactly one response, in cycle t+2,
with ``valid`` high for that cycle only. A read returns the register in
``rdata``. A write returns zero in ``rdata``. Responses keep the order of the
accesses.

A counter reads and writes as one 64-bit value. A register number that the
map below does not list reads as zero and ignores writes, and still gets its
response.

While ``rst_n`` is low no access is taken and no response is presented.
Reset sets every counter to zero and clears ``CTRL``. An access presented in
the first cycle after ``rst_n`` rises is taken.

Register map
~~~~~~~~~~~~

The register numbers and field masks are also defined for software in
``sw/include/spk_perf.h``. Besides the ports, the table names internal
signals of ``spk_top`` (listed in the microarchitecture guide), which a
testbench can probe to count the same events. Each event is counted in the
cycle in which the named signal shows it.

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Access
     - Counts
   * - 0x00
     - ``CTRL``
     - read/write
     - control, see below
   * - 0x10
     - ``CYCLES``
     - read/write
     - every cycle
   * - 0x11
     - ``UOPS_RENAMED``
     - read/write
     - micro-ops that RN1 takes from the decode queue, so that they enter RN2
       at the end of the cycle (``rat_dq_take_rn1``, 0 to 6). Wrong-path
       micro-ops count
   * - 0x12
     - ``UOPS_RETIRED``
     - read/write
     - micro-ops retired (valid slots of ``rob_all_retire_rt``, 0 to 6). Over
       a run this equals the sum of ``retired`` over all commit records,
       because the record of a retire cycle is made in that cycle
   * - 0x13
     - ``BANK_CONFLICT``
     - read/write
     - cycles in which a bank conflict holds back at least one AR slot
       (``arb_perf_conflict_ar``)
   * - 0x14
     - ``DST_WRITES``
     - read/write
     - results in the result registers that name a destination: valid
       entries of ``byp_all_int_wb`` and ``byp_all_fp_wb`` whose ``dst``
       class is not ``RC_NONE`` (0 to 10), in the cycle after the result was
       on its bus. A result is not counted when the restore of its bus cycle
       flushes its micro-op, and a restore in the cycle after does not
       remove it
   * - 0x15
     - ``FILTERED_WRITES``
     - read/write
     - the writes of ``DST_WRITES`` that are filtered: the matching bit of
       ``live_prf_int_keep_wb`` or ``live_prf_fp_keep_wb`` is low (0 to 10)
   * - 0x16
     - ``STALL_RN2_HELD``
     - read/write
     - lost rename cycles whose reason is the RN2 group being held
   * - 0x17
     - ``STALL_ROB``
     - read/write
     - lost rename cycles whose reason is a full ROB
   * - 0x18
     - ``STALL_PREG``
     - read/write
     - lost rename cycles whose reason is no free register
   * - 0x19
     - ``STALL_CKPT``
     - read/write
     - lost rename cycles whose reason is no free checkpoint slot
   * - 0x1A
     - ``MISPREDICT``
     - read/write
     - cycles in which ``spk_fe_flush_rs`` is valid with kind ``RK_MISPREDICT``
       or ``RK_BOUND``
   * - 0x1B
     - ``REPLAY``
     - read/write
     - cycles in which ``spk_fe_flush_rs`` is valid with kind ``RK_REPLAY``
   * - 0x1C
     - ``EXCEPTION``
     - read/write
     - cycles in which ``spk_fe_flush_rs`` is valid with kind
       ``RK_EXCEPTION`` (an exception, or the offer of a load marked by a
       report with ``precise`` set, restoring the committed checkpoint and
       starting precise mode)
   * - 0x1D
     - ``TRAP``
     - read/write
     - cycles in which ``spk_fe_flush_rs`` is valid with kind ``RK_TRAP`` (an
       exception taken in precise mode, presented on ``spk_fe_trap_rs``)
   * - 0x1E
     - ``INTERRUPT``
     - read/write
     - cycles in which ``spk_fe_flush_rs`` is valid with kind ``RK_INTERRUPT``
   * - 0x1F
     - ``SERIAL``
     - read/write
     - cycles in which ``spk_fe_flush_rs`` is valid with kind ``RK_SERIAL``
   * - 0x20
     - ``LOAD_CANCEL``
     - read/write
     - entries of ``lsu_spk_cancel_ex`` with ``valid`` high, as presented,
       whether or not the load was flushed (0 to 2)
   * - 0x21
     - ``PRECISE_CYCLES``
     - read/write
     - cycles in which ``spk_lsu_precise_rt`` is high
   * - 0x22
     - ``STALL_LSQ``
     - read/write
     - lost rename cycles whose reason is too few LQ or SQ credits
   * - 0x23
     - ``STALL_SERIAL``
     - read/write
     - lost rename cycles whose reason is a ``UC_SYS`` micro-op waiting for
       its open region to close
   * - 0x24
     - ``ELIM_CONST``
     - read/write
     - micro-ops that RN1 takes and renames to a constant by an ``ID_CONST``
       mark or as a move of x0, as counted in ``UOPS_RENAMED``
       (``rat_perf_const_rn1``, 0 to 6). Wrong-path micro-ops count
   * - 0x25
     - ``ELIM_MOVE``
     - read/write
     - move-marked micro-ops that RN1 takes and renames to the register or
       constant of their source 0 (``rat_perf_move_rn1``, 0 to 6). A move
       whose source names a constant counts here and not in ``ELIM_CONST``.
       Wrong-path micro-ops count
   * - 0x26
     - ``MOVE_EXEC``
     - read/write
     - move-marked micro-ops that RN1 takes and that execute because an
       older move-marked micro-op of their group writes their source 0
       (``rat_perf_move_exec_rn1``, 0 to 5). Wrong-path micro-ops count

.. list-table:: ``CTRL`` fields
   :header-rows: 1

   * - Bit
     - Name
     - Access
     - Meaning
   * - 0
     - ``FREEZE``
     - read/write
     - no counter counts while it is set. Counters can still be read and
       written
   * - 1
     - ``CLEAR``
     - write 1
     - sets every counter to zero. It always reads as zero
   * - 63 to 2
     - none
     - none
     - read as zero, writes ignored

A write of ``CTRL`` with both bits set clears and freezes in one access.

Lost rename cycles
~~~~~~~~~~~~~~~~~~

A rename cycle is lost when, in a cycle without a restore
(``rcv_all_restore_rs.valid`` low), the decode queue offers a micro-op in RN1
that RN1 does not take. With n = ``rat_dq_take_rn1``, that is when n is below
6 and ``dq_rat_head_rn1[n].valid`` is high. A lost cycle counts in exactly
one of the six stall counters, chosen by the first of these reasons that
holds, in this order:

.. list-table::
   :header-rows: 1

   * - Priority
     - Counter
     - Reason
   * - 1
     - ``STALL_RN2_HELD``
     - RN2 holds a group that AR does not take: a valid slot in
       ``rat_all_group_rn2`` and ``arb_rat_stall_rn2`` high. This covers
       bank conflicts and dispatch backpressure alike
   * - 2
     - ``STALL_ROB``
     - the ROB has no entry for slot n: ``rob_rat_free_rn1`` plus the
       micro-ops retiring this cycle is at most n
   * - 3
     - ``STALL_PREG``
     - no free register for slot n: ``fl_rat_avail_rn1[n]`` is low
   * - 4
     - ``STALL_CKPT``
     - slot n is a taker that must wait and no checkpoint slot is left for
       it, counting the slots that the commit of the same cycle frees (at
       most three a group). A taker that must wait is a ``UC_SYS``, the
       micro-op ahead of a ``UC_SYS``, the micro-op that fills a region to
       32 (a forced close, or a branch), or any slot while a close request
       is pending. A branch that finds no slot binds and does not wait
   * - 5
     - ``STALL_LSQ``
     - slots 0 to n hold more ``UC_LOAD`` micro-ops than
       ``dsp_rat_lq_free_rn1`` or more ``UC_STORE`` micro-ops than
       ``dsp_rat_sq_free_rn1``
   * - 6
     - ``STALL_SERIAL``
     - n is 0, slot 0 holds a ``UC_SYS`` micro-op, and the open region is
       not empty. The open region holds the micro-ops renamed since the last
       checkpoint was taken or restored. It counts as empty when RN2 holds no
       valid slot and ``rob_rat_free_rn1`` equals the ROB size, and in the
       cycle after a close (``rat_rob_close_rn2.valid``)

No other lost cycle can occur, so the six counters add up to the lost
cycles. All six reasons are also given by ``rat_perf_stall_rn2``, an output
of ``spk_rat`` that holds, one bit per reason and at most one bit set, the
decision for the RN1 cycle before.

Events and accesses in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For counting, an access presented in cycle t acts between cycles t-1 and t:

* A read of a counter presented in cycle t returns the events of every cycle
  before t, since reset or the last clear or write of that counter, that were
  counted.
* A write of a counter presented in cycle t sets it to the written value, and
  the events of cycle t and later are added to it. Events of cycles before t
  are discarded.
* A ``CLEAR`` presented in cycle t acts as a write of zero to every counter
  in cycle t.
* ``FREEZE`` applies to the events of cycle t and later when it is written
  in cycle t. The events of a cycle count only if ``FREEZE`` is clear for
  that cycle.
* A read of ``CTRL`` presented in cycle t returns ``FREEZE`` as written
  before cycle t.

So a write of value v presented in cycle t, followed by a read of the same
counter in cycle t+1, returns v plus the events of cycle t. ``CYCLES`` read
in cycle t, with no clear, freeze or write since reset, returns t, where
cycle 0 is the cycle that ends with the first rising clock edge at which
``rst_n`` is high.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two or more recovery requests in one cycle
     - one wins, see Recovery requests in one cycle
   * - request for a micro-op flushed earlier or in the same cycle
     - ignored
   * - two results for one register in a cycle
     - not allowed
   * - restore in the cycle a group is offered
     - see Recovery and the decode queue
   * - commit not ready while a region is complete
     - retire waits. Nothing else stalls until the ROB or a queue fills
   * - load-miss cancel in a restore cycle
     - the restore flushes as usual, and the cancel applies to every
       micro-op the restore keeps. The kills it causes, in the next two
       cycles, name only micro-ops that the restore keeps
   * - kill of a micro-op presented in a restore cycle that squashes it
     - the execution unit drops the micro-op, for either reason
   * - cancel for a load that a restore squashed after it was presented
     - allowed but not needed. The load-store unit may assert the cancel or
       leave it low, and the block ends in the same state, because every
       micro-op that the load woke is younger than the load and squashed too
   * - cancel for a killed load, or miss data in the cycle of its cancel
     - not allowed

Recovery requests in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block restores once a cycle. The restore of cycle t+1 chooses among the
requests presented in cycle t, after dropping every request whose micro-op
the restore of cycle t squashes (at or younger than its ``flush.rob``). A
losing request is squashed by the winning flush, so it is dropped and is not
presented again.

Mispredicting resolutions follow one rule, which decode applies as well (see
Recovery and the decode queue):

1. Among the resolutions of one cycle, the one with the oldest restore point
   (see Branch resolution) wins. Of two with the same restore point, the
   older branch wins.
2. A resolution presented in the cycle after a followed one is followed only
   if its branch is older than the oldest micro-op that the followed one
   squashes. That micro-op is the one after the branch, or after
   ``bound_pt.rob``.

An older branch never has a younger restore point, so rule 1 picks the older
branch. A ``bound_pt.rob`` whose micro-op has retired is one behind the ROB
head. When the ROB is full, that point is 224 entries behind the youngest
micro-op, at its index with the other wrap bit, and ``rob_older()`` holds in
neither order. The retired point is then the older restore point, because
no other point can lie that far back.

A serializing retire wins over every other request, and an interrupt over
every request except that one, because both act ahead of the oldest micro-op
in flight. A request of the micro-op at the ROB head in precise mode (a trap,
or the replay of a marked load) comes next. The remaining requests are
ordered by restore point. The committed checkpoint is older than every live
checkpoint, and an exception restores it whatever its micro-op is bound to.
Outside precise mode the ROB's offer of a marked load is an exception
request like any other. A violation that marks its load is not a restore
request. The load is marked unless a request presented for the same restore
flushes it: a serializing retire, an interrupt, an exception, a request at
the head, a branch older than the load, or a branch without a checkpoint
whose restore point is older than the load.

The table gives the outcome for every pair. A branch with a checkpoint is one
that took a checkpoint at rename, a replay is a violation handled as a plain
replay, an exception includes the offer of a marked load outside precise
mode, and a head replay is the replay of a marked load at the ROB head.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - serializing retire and any other request
     - the serializing retire wins
   * - interrupt and any request except a serializing retire
     - the interrupt wins
   * - trap or head replay and a replay or a branch of either kind
     - the trap or head replay wins, because its micro-op is at the ROB head
   * - trap and head replay
     - cannot meet, because the ROB offers one micro-op at its head
   * - trap or head replay and an exception
     - cannot meet, because the first two are taken only in precise mode and
       the exception only outside it
   * - exception and replay
     - the replay wins if its load is bound to the committed checkpoint and
       is older than the faulting micro-op, otherwise the exception wins
   * - exception and a branch of either kind
     - the exception wins
   * - replay and branch with a checkpoint
     - the older micro-op wins. When the load is bound to the branch's
       checkpoint, the branch wins
   * - replay and branch without a checkpoint
     - the older micro-op wins, also when both are bound to the same
       checkpoint
   * - two branches with a checkpoint
     - the older branch wins
   * - branch with a checkpoint and branch without one
     - the older restore point wins, on either resolution input. A
       checkpoint's own branch has the same restore point as a younger
       branch bound to that checkpoint and wins as the older branch
   * - two branches without a checkpoint
     - the older restore point wins, and of two on the same checkpoint the
       older branch
