Spantik-PRF microarchitecture
=============================

This guide describes how the units of Spantik-PRF work together. The ports of
the block are in the interface guide. The register organization follows the
paper "Decoupled State-Execute Architecture" (Sections 3, 3.1 and 3.2): the
physical file is read right after rename, only for sources already computed,
and every other operand is captured from the result buses into the issue
queue payload.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - DQ
     - ``spk_decode_queue``
     - 18-entry queue write
   * - RN1
     - ``spk_rat``, ``spk_freelist``, ``spk_ready``
     - prefix decision and dequeue, map read, compare within the group and
       with the group in RN2, ready lookup, register pick, checkpoint slot
       assignment
   * - RN2
     - ``spk_rat``, ``spk_live``, ``spk_freelist``, ``spk_rob``,
       ``spk_dispatch``
     - map write, checkpoint copies, ROB and LSQ allocation
   * - AR
     - ``spk_arb``
     - bank arbitration of ready sources that the result history does not
       hold, prefix advance
   * - RR
     - ``spk_arb``, ``spk_prf``, ``spk_bypass``, ``spk_dispatch``
     - bank read with write-queue forwarding, history forward, operand
       register load
   * - DS
     - ``spk_dispatch``, ``spk_ready``
     - steering, queue write, prefix advance
   * - IS
     - ``spk_iq``
     - wakeup and select
   * - PL
     - ``spk_iq``, ``spk_bypass``
     - payload read, late forward, issue register load
   * - EX
     - outside
     - execution
   * - WB
     - ``spk_bypass``, ``spk_prf``, ``spk_live``, ``spk_ready``, ``spk_iq``,
       ``spk_rob``
     - result registers, bank write or write queue, filter, ready set,
       payload capture, completion

A micro-op keeps its slot position (0 to 5) from RN1 to DS. Stages do not
compact a group: when AR or DS passes a prefix of its slots on, the rest stay
in place and the next stage receives a group with empty slots. A stage takes
a new group only when it is empty or passes its whole group on in the same
cycle. Age inside a stage follows the slot position.

Internal signals
----------------

Names follow ``source_destination_meaning_stage``. ``all`` as destination
means a broadcast. A restore (``rcv_all_restore_rs.valid``) empties DQ, RN1,
RN2, AR, RR and DS in the restore cycle, because every micro-op in those
stages is younger than any restore point.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``dq_rat_head_rn1``
     - the oldest six decode-queue entries, with ``valid`` for those present
   * - ``rat_dq_take_rn1``
     - number of head entries that enter RN2 at the end of the cycle
   * - ``rat_fl_req_rn1[s]``
     - class of the destination register that slot s needs (``RC_NONE`` for
       none or x0)
   * - ``fl_rat_preg_rn1[s]``, ``fl_rat_avail_rn1[s]``
     - register offered to slot s. ``avail`` is high when slot s can have its
       register together with every older requesting slot. Slots that request
       nothing have ``avail`` high
   * - ``rat_fl_take_rn1[s]``
     - slot s enters RN2 at the end of the cycle (a prefix). The freelist
       allocates the offered register of every taken slot that requested one
   * - ``rat_fl_bound_rn1[s]``
     - checkpoint slot that the taken micro-op in slot s is bound to (its
       allocation vector)
   * - ``rat_rdy_src_rn1``, ``rdy_rat_ready_rn1``
     - renamed source tags of RN1 and their ready bits. The lookup includes
       registers set ready by the result registers in the same cycle. A
       constant tag matches no ready bit and reads low
   * - ``rob_rat_free_rn1``, ``dsp_rat_lq_free_rn1``, ``dsp_rat_sq_free_rn1``
     - free ROB, LQ and SQ entries, counting the group in RN2 as allocated.
       RN1 adds the micro-ops that retire in the same cycle to the ROB count,
       so an entry can be taken again in the cycle that it retires
   * - ``rat_all_group_rn2``
     - the RN2 register. ``rob``, ``lq`` and ``sq`` are not filled in
   * - ``arb_rat_stall_rn2``
     - the AR register cannot take the RN2 group. The group *fires* (leaves
       RN2) in a cycle with a valid slot, no stall and no restore. Every unit
       that allocates at RN2 does so exactly once, in the cycle the group
       fires
   * - ``rob_arb_id_rn2``, ``dsp_arb_lq_rn2``, ``dsp_arb_sq_rn2``
     - ROB id and LQ and SQ indices of each RN2 slot, valid in the firing
       cycle
   * - ``rat_rob_close_rn2``
     - a checkpoint taken on the youngest micro-op already in the ROB, while
       RN1 takes nothing and RN2 is empty. The ROB marks its youngest entry as
       the end of the region, and the freelist and the reference masks copy
       their current counts and column into the slot. Rename also takes it
       for a ``UC_SYS`` micro-op waiting in the decode-queue head, but never
       in a cycle that retires the last micro-op in the ROB, because the ROB
       would then have no entry to mark
   * - ``rob_rat_close_req_rt``
     - retire waits on the open region (registered). Rename places a
       checkpoint on the youngest micro-op it takes, or takes
       ``rat_rob_close_rn2`` when idle. The request is never raised in precise
       mode, nor after a cycle that retired, so the youngest entry is still in
       the ROB when the close arrives
   * - ``arb_all_adv_ar[s]``
     - slot s of AR moves to RR at the end of the cycle
   * - ``arb_prf_int_read_rr``, ``arb_prf_fp_read_rr``
     - row read on each bank port in RR
   * - ``byp_arb_hist_rn2[k][b]``
     - tag of the result that bus b wrote back k + 1 cycles ago, for the
       history compare of the RN2 sources
   * - ``arb_prf_route_rr[s][i]``
     - bank and port that deliver source i of slot s, valid only in the first
       RR cycle of the source
   * - ``arb_byp_route_rr[s][i]``
     - history level and bus that deliver source i of slot s, valid only in
       the first RR cycle of the source
   * - ``arb_dsp_load_rr[s][i]``
     - source i of slot s takes its operand this cycle, from a bank or from
       the history
   * - ``prf_dsp_int_value_rr``, ``prf_dsp_fp_value_rr``
     - value of each routed source, from the bank or its write queue, zero
       where no route of the file is valid
   * - ``byp_dsp_value_rr``
     - value of each source routed to the history, zero elsewhere
   * - ``arb_dsp_group_rr``, ``dsp_arb_stall_rr``
     - the RR register, and DS not taking it this cycle
   * - ``rdy_dsp_opnd_ds[s][i]``
     - snoop state of source i of DS slot s, including the broadcasts and
       result registers of this cycle. Sources that were ready at rename are
       filled by dispatch from the RR operand register
   * - ``dsp_all_adv_ds[s]``
     - slot s of DS is written to a queue this cycle
   * - ``dsp_iq_write_ds[q][k]``
     - writes into queue q this cycle, up to four (ST two), older in k = 0
   * - ``iq_dsp_count_ds[q]``
     - registered occupancy of queue q (0 to 32, ST 0 to 16)
   * - ``iq_all_wake_is[b]``
     - tag broadcast for bus b: valid in cycle w means the result arrives on
       bus b in cycle w+2 (for a load, if it hits). Single-cycle producers
       broadcast in their select cycle, loads in the cycle they are on their
       port. ``ldep`` is the load dependence that a woken source takes
   * - ``byp_all_cancel_is[l]``
     - the cancel of load port l, registered: the load presented on port l
       three cycles before missed
   * - ``iq_prf_select_is[p]``
     - a fixed-latency micro-op with a destination was selected on port p
       (destination and latency), for the room count
   * - ``iq_byp_uop_pl[p]``
     - the micro-op selected in the previous cycle, with its payload. No
       micro-op flushed by an earlier restore appears here
   * - ``byp_all_int_wb``, ``byp_all_fp_wb``
     - the result registers (bus of the previous cycle), with results of
       micro-ops flushed by a restore in this or the previous cycle removed
   * - ``live_prf_int_keep_wb``, ``live_prf_fp_keep_wb``
     - the result in this result register must be written (not filtered)
   * - ``rob_all_head_rt``
     - registered ROB head id
   * - ``rob_all_retire_rt[k]``
     - micro-ops retiring this cycle, a prefix in program order
   * - ``rob_all_commit_rt``
     - checkpoint slots that become committed this cycle, older first. The
       last valid one is the new committed checkpoint. The old committed slot
       and any earlier slot in this list are freed, and RN1 can allocate them
       in the same cycle
   * - ``rat_rcv_committed_rt``
     - the committed checkpoint slot
   * - ``rcv_rob_lookup_rs``, ``rob_rcv_slot_rs``
     - for the two resolutions, the checkpoint slot the branch took at
       rename, or its bound slot if it took none. For the violation, the
       load's bound slot
   * - ``rob_rcv_bound_rs[b]``
     - the branch of resolution b took no checkpoint at rename
   * - ``rob_rcv_slot_rob_rs[c]``
     - ROB id of the micro-op that took checkpoint c
   * - ``rcv_all_restore_rs``
     - restore command of this cycle, applied by every unit at the end of the
       cycle: the checkpoint slot (or the retirement map) and the oldest
       flushed ROB id. Nothing retires in a restore cycle, so the restore is
       decided from registered state only
   * - ``rcv_all_precise_rt``
     - precise mode is on: no write is filtered, and micro-ops retire as they
       complete, not by whole regions
   * - ``rat_perf_stall_rn2``
     - why RN1 left an offered micro-op behind in the previous cycle
       (registered, at most one reason set), for the event counters
   * - ``arb_perf_conflict_ar``
     - a bank conflict holds back at least one AR slot this cycle
   * - ``rat_perf_const_rn1[s]``
     - slot s is taken by RN1 this cycle and renamed to a constant
   * - ``rat_perf_move_rn1[s]``, ``rat_perf_move_exec_rn1[s]``
     - slot s is taken by RN1 this cycle and is an eliminated move, or a
       move that executes under the group rule
   * - ``rat_rdy_inherit_rn1[s][i]``
     - one-hot RN2 slot holding the eliminated move through which source i
       of RN1 slot s takes its register. The RN2 snoop loads the source with
       that slot's source-0 state. Zero for every other source
   * - ``rat_fl_int_names_rt[b]``, ``rat_fl_fp_names_rt[b]``
     - names that the retirement map holds in bank b of each file (0 to 32),
       from the registered map, for the recount of a retirement-map restore
   * - ``shr_all_int_free_rt``, ``shr_all_fp_free_rt``
     - registers freed by the retire of the previous cycle (registered), which
       the freelist and the reference masks apply in this cycle

Testbench probe points
----------------------

The top-level testbench reads these internal signals of ``spk_top`` and
never drives them: ``arb_perf_conflict_ar``, ``byp_all_int_wb``,
``byp_all_fp_wb``, ``live_prf_int_keep_wb``, ``live_prf_fp_keep_wb``,
``rat_all_group_rn2``, ``arb_rat_stall_rn2``, ``rat_rob_close_rn2``,
``rob_all_retire_rt``, ``rcv_all_precise_rt``, ``arb_prf_int_read_rr``,
``arb_prf_fp_read_rr``, ``dq_rat_head_rn1``, ``rat_dq_take_rn1``,
``rob_rat_free_rn1``, ``fl_rat_avail_rn1``, ``rat_rcv_committed_rt``,
``rob_rat_close_req_rt``, ``rcv_all_restore_rs``, ``rcv_rob_mark_rs`` and
``rat_perf_stall_rn2``. A change to one of them must keep its meaning in the
table above.

Event counters
--------------

``spk_perf`` registers its event inputs and the register access at the
block boundary, so both reach the counters one cycle after they were
presented and are applied there together. Each counter then loads the
written value, or zero on a clear, and adds the events of the same cycle
unless the freeze applies to it. The read data is selected from the counters
as they stand before that update and registered, which gives a read latency
of two cycles. The rename stall reason already arrives registered from
``spk_rat`` and joins the event register stage without another flop. The
freeze is taken from the registered access itself when it writes ``CTRL``,
so that a freeze applies to the events of its own cycle.

Testbench probe points
----------------------

The top-level testbench reads the signals below through read-only probe
points of its interface (``probe_*`` in ``dv/top/spk_tb_if.sv``), each
assigned in ``dv/top/tb_top.sv`` from the net of the same name in
``spk_top``. Only signals of the table above are probed, so a change to one of
them must keep its meaning here.

.. list-table::
   :header-rows: 1

   * - Probe point
     - Signal
     - Used for
   * - ``probe_head_rn1``, ``probe_take_rn1``
     - ``dq_rat_head_rn1``, ``rat_dq_take_rn1``
     - micro-ops that enter RN2 at the end of the cycle
   * - ``probe_group_rn2``, ``probe_stall_rn2``
     - ``rat_all_group_rn2``, ``arb_rat_stall_rn2``
     - rename timing, checkpoints taken, RN2 firing
   * - ``probe_close_rn2``
     - ``rat_rob_close_rn2``
     - region ends taken while rename is idle
   * - ``probe_conflict_ar``, ``probe_adv_ar``
     - ``arb_perf_conflict_ar``, ``arb_all_adv_ar``
     - bank-conflict stalls, AR advance
   * - ``probe_group_rr``
     - ``arb_dsp_group_rr``
     - micro-ops in RR
   * - ``probe_int_wb``, ``probe_fp_wb``, ``probe_int_keep_wb``,
       ``probe_fp_keep_wb``
     - ``byp_all_int_wb``, ``byp_all_fp_wb``, ``live_prf_int_keep_wb``,
       ``live_prf_fp_keep_wb``
     - results in WB and the filter decision
   * - ``probe_retire_rt``, ``probe_precise_rt``
     - ``rob_all_retire_rt``, ``rcv_all_precise_rt``
     - retire slots and precise mode
   * - ``probe_restore_rs``, ``probe_committed_rt``
     - ``rcv_all_restore_rs``, ``rat_rcv_committed_rt``
     - restore point, committed checkpoint slot
   * - ``probe_mark_rs``
     - ``rcv_rob_mark_rs``
     - the violation mark of a load, which ``bound_point_full`` requires to
       stay clear
   * - ``probe_select_is``
     - ``select_is`` of each pick inside each issue queue
       (``g_iq[q].u_iq``), indexed by port
     - the split of the issue delay in ``rand_stream``

The AR register is not a net of ``spk_top``, so the testbench rebuilds it. A
group that fires from RN2 in cycle t is in AR in cycle t+1. Slot s leaves AR
at the end of a cycle in which ``arb_all_adv_ar[s]`` is high, and is in the RR
register in the next cycle. A restore empties AR.

Checkpoints
-----------

Checkpoint slots form a circular queue of 33 in program order. The oldest
allocated slot is the committed checkpoint. A slot holds the integer and FP
maps, the per-bank mapped counts and a live-mask column as they stand after
its micro-op, and its micro-op's allocation vector groups every register
allocated by micro-ops bound to the slot. A micro-op that takes a checkpoint
is bound to the previous one. A restore to slot c writes the speculative map,
the counts and the speculative live column from slot c, returns the
allocation vectors of c and every younger slot, and frees every younger slot.

A rename group takes up to three checkpoints (``MAX_CKPT_PER_GROUP``), at any
slot positions. RN1 gives the k-th taker of the group the k-th free slot
after the youngest one. What a taker does when no slot is left for it
depends on its kind.

.. list-table::
   :header-rows: 1

   * - Taker
     - No free slot, or three taken by its group
   * - conditional branch (``UC_BRANCH``) or ``JALR``
     - takes no checkpoint, binds, and rename goes on
   * - ``UC_SYS`` micro-op, and the micro-op ahead of it
     - waits
   * - forced close (the micro-op that brings the open region to 32)
     - waits
   * - every micro-op of a group that a close request from retire would end
     - waits

A branch without a checkpoint leaves RN2 with ``ckpt_valid`` clear and
``bound`` naming the nearest older checkpoint, exactly as a load does. That
checkpoint can be the third one of its own group, or the youngest slot of an
older group when no slot was free. From RN2 on the branch is an ordinary
member of its region. It retires with the region of the bound slot, its
register joins that slot's allocation vector, and its mispredict restores
that slot, so the correct-path micro-ops between the slot and the branch
run again. The
first branches of a group take the free slots, so a ``UC_SYS`` or a forced
close later in the same group can find none left and wait. A branch right
ahead of a ``UC_SYS``, or one that brings the open region to 32, closes a
region and waits like the other takers. Bound branches count toward the
open region, so a long run of them ends in a forced close that waits for a
slot.

RN1 stops the group before the first waiting taker, and that taker and
every younger micro-op stay in the decode queue. The slot decision is kept
off the path from the ROB room to the take count. RN1 judges every slot
against each commit count that the cycle can bring (none, one or two region
ends), and the late commit list only selects among the answers. No
checkpoint logic sits behind the ROB room, and the commit list passes one
select on its way to the take count.

In RN2 each of the three copies is built from the speculative state and
the group's slots up to and including its own micro-op, so a checkpoint inside the group holds the map, the counts and the live column
as they stand after its micro-op and before the younger slots of the same
group. The three copies are written in the same cycle through three write
ports of the map store, and the live masks and the count store take three
column writes. The live masks write the speculative column in the same
cycle. A copy can therefore name only a register that the speculative column
named at the start of the cycle, or one that the group allocates and that no
result can carry yet, so the filter of that cycle, which reads the masks as
they stood at its start, never drops a write to a register that a copy
names.

Every micro-op that takes no checkpoint is bound to the nearest older
checkpoint, which can be one taken earlier in its own group. The register of a
micro-op joins the allocation vector of its bound slot in RN1, so a restore to
the first, second or third checkpoint of a group returns exactly the registers
of the slots after that checkpoint's micro-op, together with every younger
vector.

Rename allocates slots at the tail of the queue and never past the committed
slot. A slot is freed when the region bound to it
retires. In that cycle the commit list names the new committed slot, and the
old committed slot and any earlier slot in the list are freed. The room that
RN1 compares against is the free count plus the slots that the commit list of
the same cycle frees, so a slot can be allocated again in the cycle that frees
it. The free count drops by the takers of a group at the end of the RN1
cycle that assigns their slots, so a group in RN2 is already counted when the
next group is sized. The idle close uses the same room, and is never taken in
a cycle that applies a restore. The freelist drops the allocation vector of a freed slot at
the end of that cycle, and an allocation bound to the slot in the same cycle
is kept, because the allocation vector takes the new bit over the drop. A
live-mask column is never cleared when its slot is freed. The slot only leaves
the named set, which merges the columns of the slots from the committed one to
the tail, so a column written in the cycle that frees its slot stands. A group
copies its column when it fires from RN2, and the idle close writes its column
from the speculative column in the cycle it is taken. The slot of an idle
close joins the named set when the first group bound to it fires, and until
then the speculative column names its registers.

Restart points
~~~~~~~~~~~~~~

Every checkpoint has a restart point and a position. Rename writes those of
the bound checkpoint into ``ren_uop_t.bound_pt``, and for a branch without a
checkpoint of its own they travel to the branch unit and back in the
resolution, so decode can restart from the resolution. A slot's restart point
is fixed when the slot is taken: decode restarts after the micro-op that took
it (``at`` clear, ``ftag`` of that micro-op), and the slot's position is that
micro-op's ROB index. The checkpoint store keeps both beside the maps. An
idle close takes the youngest micro-op in the ROB, which is the last one that
left RN2.

The committed checkpoint is named by its mark (``committed`` set, ``rob``
zero). Rename holds its restart point apart from the checkpoint store and
rewrites it together with the committed checkpoint.

.. list-table::
   :header-rows: 1

   * - Event
     - Committed restart point
   * - a region end retires
     - the restart point of the slot that became the committed checkpoint
   * - reset, a restore of kind ``RK_TRAP`` or ``RK_INTERRUPT``, or a
       restore with ``retire_map`` set
     - the first micro-op of the next group that fires from RN2 (``at`` set,
       ``ftag`` of its slot 0)
   * - any other restore
     - unchanged, because decode restarts after the committed checkpoint

Until the first group after such an event fires, the committed restart point
is read from slot 0 of the RN2 group, so a micro-op of that same group that
is bound to the committed checkpoint receives it.

RN2 forms ``bound_pt`` from registered state, and the RN1 take path is
unchanged. A micro-op with an older taker in its own group gets that taker's
point, with the ROB tail plus the taker's slot position as its ROB index.
Every other micro-op of the group is bound to the slot that slot 0 names in
``bound``, and gets the committed point when that slot is the committed
checkpoint, or else the point of the youngest checkpoint taken before the
group. Rename follows the ROB tail for this: the tail advances by the group
size when a group fires and is set to ``flush_rob`` by a restore. Rename
fills ``bound_pt`` for every micro-op, and dispatch keeps it only for a
conditional branch or ``JALR`` that took no checkpoint.

A branch never leaves RN2 bound to the committed checkpoint. It goes without
a checkpoint only when the older takers of its group used up the room, and
it then binds to one of them, or when no slot is free, in which case every
slot is live and the youngest one is not the committed checkpoint. The rename
checker asserts this in every mode, and a second checker asserts from
``rcv_all_precise_rt`` that no branch is bound to the committed checkpoint in
precise mode. A branch bound to a live slot can still resolve after that slot
has become the committed checkpoint. Its restart point is still correct,
because retire copied the slot's point into the committed one, but its
position names the ROB index of a micro-op that has retired.

Regions
-------

A region runs from the micro-op after one checkpoint to the next checkpoint's
micro-op. Rename closes the open region when it reaches 32 micro-ops, before
a ``UC_SYS`` micro-op, and on the youngest micro-op when retire waits on the
open region. A region retires, up to six micro-ops a cycle across at most two
region ends, only when every micro-op in it has completed without an
exception. Micro-ops without execution (``UC_NOP`` and those with a
decode-time exception) are marked complete when the ROB allocates them.

Every entry keeps its done and exception bits in flops. Each cycle the ROB
searches the whole ring from the head for the first entry that stops retire:
an entry that is not done or holds an exception, the tail, or the entry after
a completed serializing micro-op. The scan pointer is set at that entry, and
the retire limit just after the last region end ahead of it. Both are
registered as distances from the head (0 to 224), so a full ROB of completed
regions retires. Retire runs up to the limit, or up to the scan pointer in
precise mode.

.. list-table::
   :header-rows: 1

   * - Last completion
     - Found
     - Retire from
   * - result bus or completion report in cycle w
     - w+2
     - w+3

A region is found whole whatever its length, because the search does not walk
the ROB. It starts at the entry flops and ends at the pointer flops. Its steps
are prefix ORs and OR trees of logarithmic depth over the 224 entries, split
at the head, followed by one subtraction for each distance. The retire of the
same cycle is subtracted from both distances as they are registered. A close
of a completed open region moves the limit to the tail at once, so the closed
region retires in the next cycle.

A completed serializing micro-op stops the search, so a younger region that
completed first never retires in its cycle, and a retire group ends after it.
Its restore to its own checkpoint is applied in a later cycle, and nothing
retires until then. In precise mode a retire group also ends at the first
region end, because the commit of that region can end precise mode, and
micro-ops of the next region retired in the same cycle would be left
part-way retired under a committed checkpoint that still names the registers
they freed.

In a restore cycle the limit and the scan pointer found from the old state are
cut back to the restore point. A region flushed by an interrupt, a trap, a
serializing restore or a retirement-map restore therefore never retires in
the next cycle, and retire never passes the tail (both are asserted).

The exception report to recovery names the entry at the scan pointer when it
holds an exception and no region end lies ahead of it, and in precise mode
only when it is at the head. Recovery can mark a load with
``rcv_rob_mark_rs``, which sets the entry's exception bit at the end of that
cycle as a report would. The ROB treats a marked entry exactly as an
exception entry, in precise mode and outside it, so the marked load's region
does not retire and the entry is offered at the scan pointer under the same
conditions. The report for a marked entry has ``replay`` set instead of a
cause. A mark for an entry outside the ROB is ignored, and an exception
reported for the entry before the mark arrived wins. Allocation writes the
exception bit of every entry it fills, so a mark that lands on an entry
flushed in the same cycle is overwritten before the entry is used again.

Whether ``spk_recover`` restores in a cycle gates retire in that cycle, so it
takes nothing from the ROB head id, which fans out to every retire read in the
ROB. An interrupt request is dropped in the cycle after a restore that flushed
the head, and that flag is compared and registered in the restore cycle itself.
This gives the same answer as a compare in the next cycle, because nothing
retires in a restore cycle and the head of the flush cycle is therefore the
head of the restore cycle. The empty flag that the interrupt request also
waits on comes from the ROB's free count, which equals the ROB size exactly
when the ROB is empty. No request is decided in a different cycle than
before, so retire still stops in every restore cycle and a mispredict still
reaches RN1 two cycles after it is resolved.

Recovery
--------

``spk_recover`` chooses one request a cycle and drives
``rcv_all_restore_rs``, which every unit applies at the end of that cycle.
Nothing retires in a restore cycle. A region can retire whole in one cycle,
so an interrupt that restored the committed checkpoint in that cycle would
otherwise run the region and its stores again.

Request choice
~~~~~~~~~~~~~~

Resolutions and violations are registered at the boundary. A resolution
carries its branch's ``bound`` flag and restore point (``bound_pt``), as rename
wrote them, so the choice among branches, the kind and the flush id of a
branch come from these flops. In the restore cycle the ROB ids also look up
the ROB, which returns for each branch the slot it took at rename or its
bound slot, and for the load its bound slot. The lookup reads the flag that
rename wrote at allocation, not the region mark, because a close can put a
mark on a branch without a checkpoint. The branch lookups feed only the
restored slot. ``spk_recover_chk`` checks that the lookup's own-checkpoint
flag (``rob_rcv_bound_rs``) agrees with the carried ``bound``, and that the
owner of the looked-up slot (``rob_rcv_slot_rob_rs``) is ``bound_pt.rob``, or
that the slot is the committed one when ``bound_pt.committed`` is set.

The order of the interface guide is built in two steps:

1. The two branches are compared by the restore points they carry (the
   committed mark, then the ROB id of the checkpoint's owner, then the
   branch's age), as decode compares them. The plain replay is compared with
   the branches by age alone. Every micro-op restores its own checkpoint or
   the nearest older one, so an older micro-op never has a younger restore
   point, and this needs only the registered ids.
2. An exception restores the committed checkpoint. It loses only to the
   winner of step 1 when that winner is bound to the committed checkpoint
   (for the load, its slot equals ``rat_rcv_committed_rt``, and for a
   branch, ``bound_pt.committed`` is set) and is older than the faulting
   micro-op. Outside precise mode the exception request is any offer of the
   ROB, including the offer of a marked load with ``replay`` set. The load's
   slot compare is the one place where a lookup reaches the choice.

A serializing retire, an interrupt and a request at the ROB head in precise
mode (a trap, or the replay of a marked load) win over both groups.

``rcv_all_restore_rs.valid`` is the OR of the requests, which always equals
the OR of the one-hot choice, so the valid bit with its large fan-out stays
off most of the lookup path. Only the plain replay request waits on the
load's slot compare, and only in precise mode, where a load bound to the
committed checkpoint marks instead of restoring. Outside precise mode the
replay request depends on the registered ``precise`` bit alone. The only lookup that reaches the flush
id, and through it the occupancy counts of the queues, is the load's, through
the slot compare and the flush-id mux. The branch lookups reach neither the
choice, the kind nor the flush id.

``spk_recover_chk`` checks that every losing request's micro-op is at or
younger than the winning flush id, and that of two branches the winner has
the older carried restore point, or the same one and the older branch.

A chosen branch without a checkpoint gives kind ``RK_BOUND``, and its ROB id
and fetch tag are registered with the flush. Units that take the saved LSQ
tails of a live slot treat ``RK_BOUND`` as they treat ``RK_MISPREDICT``, and
the ``MISPREDICT`` counter counts both kinds. The decode queue keeps a
``new_stream`` group offered in the restore cycle after both kinds, because
decode restarts from the resolution. After any other kind it discards the
groups of the restore and flush cycles, which belong to the restart of a
resolution that lost.

Precise-mode mark
~~~~~~~~~~~~~~~~~

A violation report is not a restore request when it marks its load. Outside
precise mode this is every report with ``precise`` set, whatever the load is
bound to. In precise mode it is every report on a load bound to the
committed checkpoint. ``spk_recover`` drives ``rcv_rob_mark_rs`` with the
load's ROB id in the restore stage, and ``spk_rob`` sets the entry's
exception bit, so the load's region does not retire.

Outside precise mode the ROB offers the marked entry at the scan pointer once
no region end lies ahead of it, with ``replay`` set, and recovery takes the
offer as it takes any exception. It restores the committed checkpoint with
kind ``RK_EXCEPTION``, flushes from the ROB head and starts precise mode. No
trap is presented, and the load ordering of a plain replay is not started.
The mark therefore never survives into precise mode.

In precise mode the ROB offers the marked entry only at its head. Recovery
then restores the retirement map with kind ``RK_REPLAY`` and the load as the
oldest flushed micro-op, and precise mode stays on. This restore does not
start the load ordering either, because the store that found the violation
has retired.

The mark is dropped when a request presented for the same restore cycle
flushes the load. A serializing retire, an interrupt, an exception and a
request at the head flush from the ROB head. A branch with its own
checkpoint flushes the load when it is older than the load, and a branch
without one when its carried restore point is older than the load or is the
committed checkpoint. These tests use only the registered ids and the
request bits, so the mark does not wait on the flush id or on a lookup. The
winner's restore point is never younger than that of any other request, so
the load is flushed exactly when one of these requests is presented.

A mark made in the cycle after its report sets the exception bit in time for
the retire-limit search that first sees the load's done bit, or the done bit
of the older store that detected the violation. The search of the mark cycle
sets the retire bound of the next cycle, so ``spk_rob_chk`` asserts that this
search stops at the marked entry or before it. A report that meets the
deadline of the interface guide always passes this check.

Retirement-map restore
~~~~~~~~~~~~~~~~~~~~~~

Outside precise mode a request restores a checkpoint slot, as described in
Checkpoints. In precise mode a serializing retire, an interrupt, a trap and
the replay of a marked load restore the retirement map instead, and so would
a bound branch on the committed checkpoint, which rename never issues in
precise mode. That restore differs from a slot restore in three ways:

- The speculative map and the speculative live column take the retirement
  map.
- The freelist frees every register whose bit in the retirement-map live
  column is clear, and every register whose free is pending (see Share
  counts), drops every allocation vector and recounts the mapped names of
  each bank from the retirement map itself, which ``spk_rat`` counts. Returning the committed slot's
  allocation vector would be wrong, because a micro-op renamed and retired
  in precise mode after the committed checkpoint has its register in that
  vector, and the retirement map still names it.
- The oldest flushed micro-op is the ROB head (after a serializing retire,
  the micro-op after the serializing one, which is then the head). Micro-ops
  after the committed checkpoint can have retired, so a restart after the
  checkpoint would run them again.

The same restore also rewrites the committed slot from the retirement map.
``spk_rat`` writes the map into it, ``spk_live`` writes the retirement-map
column into it, and ``spk_freelist`` saves the recounted per-bank counts for
it and leaves its allocation vector empty. ``spk_dispatch`` saves the LSQ
tails for it when the first group after the restore fires, which is before
any micro-op bound to the slot can request a restore. Without the rewrite, a
replay, exception or interrupt in the first region after a trap would restore
the older map of the committed slot, naming registers that have since been
freed and handed to new owners.

Constant registers
------------------

Each file has constant registers whose tags lie just above its physical
registers: integer tags 224, 225 and 226 hold 0, 1 and -1, and FP tags 192
and 193 hold +0.0 and the NaN-boxed single +0.0. The values are one table in
``spk_pkg`` (``INT_CONST_VALUE``, ``FP_CONST_VALUE``), and
``spk_pkg::tag_is_const()`` tells a constant tag from a register. A constant
is never allocated, freed, written, filtered or counted. It has no bank, free
bit, live-mask row, ready bit or allocation-vector bit.

``spk_rat`` decides the elimination in RN1 from the decode fields alone. A
``UC_ALU`` or ``UC_FPU`` micro-op with a renamed destination and either an
``ID_CONST`` mark with an index that its file holds, or an ``ID_MOVE`` mark
whose sources are x0 or unused with x0 in source 0 (constant 0), requests no
register from the freelist, so its group's register demand, bank pick and
prefix take are decided ahead of the offer as before. Its destination is
renamed to the constant tag and ``elim`` is set in its ``ren_uop_t``. Its
sources leave RN1 as unused sources (class ``RC_NONE``, ready), so it takes
no bank port for a value that nothing reads. The
map, every checkpoint and the retirement map can therefore name a constant,
and a restore of any of them brings the constant back.

A source that names a constant, through the map, the group compare or the
RN2 compare, is ready at rename with no ready-table read. ``spk_rat`` sets its
ready bit from its own constant flag, which the map read and the compares
give ahead of the freelist offer, because the source tag itself settles only
after the offer and the late RN1 path must not pass a constant test. The
source takes no bank port
in AR, and gets its value from the table in RR, as an x0 source gets zero.
The issue port shows the constant's value, and no wakeup or capture ever
refers to a constant tag, because no result names one.

An eliminated micro-op passes RN1 to DS in its slot with a ROB entry. The ROB
marks it done at allocation, as a ``UC_NOP``, and ``spk_dispatch`` writes it
to no queue. At retire its previous mapping is returned as for any
micro-op, except that a constant previous mapping returns nothing.
``spk_freelist`` leaves constants out of the per-bank mapped counts, which
steer bank balancing, and out of the recount of a retirement-map restore.
``spk_live`` has no row for a constant, so a map entry that names a constant
sets no bit. Only the constant's own part of an update is skipped: when a
constant replaces register P in a map, P's bit is cleared and its bank count
lowered as for any other new mapping, and when a register replaces a
constant, the register's bit is set and counted. ``spk_perf`` counts the eliminated micro-ops that
RN1 takes in ``ELIM_CONST``.

Move elimination
----------------

Decode marks a copy of one register into another (``ADDI`` with immediate 0,
``ADD`` or ``OR`` with x0, ``FSGNJ.D`` with equal sources) as a move, with the
copied register in source 0. ``spk_rat`` eliminates a move in RN1 when the
micro-op is a ``UC_ALU`` or ``UC_FPU`` with a renamed destination, source 0
is of the destination's file and is not x0, and no older slot of the group
carries a move mark with source 0 as its destination. The last test reads
only the marks and logical indices, so a move that follows another move of
its group executes, and every RN1 source is at most one move deep. The
group's register demand, bank pick and prefix take are therefore settled
ahead of the freelist offer, as before. A move of x0 is constant 0 (see
Constant registers), and ``spk_rat_chk`` asserts that no move with source x0
reaches the map.

An eliminated move requests no register. Its destination is renamed to the
tag that its source 0 takes at its position: the map, the group in RN2, or a
register picked in the same cycle by an older slot. When that tag is a
constant, the move takes the constant and counts as nothing more. A source or
previous mapping whose youngest older writer in the group is an eliminated
move takes the resolution of the move's source 0 instead. That resolution
never passes a second move, so the picks of every source are still formed
from early signals, and the freelist offer still enters only through the last
AND-OR level of the tag.

A source is not ready at rename only when its tag comes from an allocating
destination, in the group or in RN2. A source that reaches a register
through an eliminated move takes the readiness of the move's own source 0:
it is not ready when that source resolves to an allocating destination (an
older slot's offer or an allocating RN2 slot), and otherwise it reads the
ready table like a map read, because the register may have been written long
before. It also takes the snoop state of the move's source when the move
sits in RN2, or when it passes a move of its own group whose source 0 takes
its register through a move in RN2. ``spk_rat`` drives
``rat_rdy_inherit_rn1`` with the RN2 slot of that move, and ``spk_ready``
loads the source's RN2 snoop entry with that slot's source-0 entry (woken bit
and load dependence) instead of an empty one. While a group sits in RN2, the
snoop entry of source 0 of an eliminated move watches the move's register
(its destination tag) from the ready bit that the move's source had at
rename. The move's sources leave RN2 as unused sources, so it takes no bank
port. Only a source whose snoop state is still empty misses a broadcast made
while the move was held, and that source captures the value at WB.

``ren_uop_t`` carries ``move`` (an eliminated move that names a register)
and ``move_ready`` (the ready bit of its source at rename). A move that takes
a constant enters RN2 with ``elim`` set and ``move`` clear, as a constant
elimination, and still counts in ``ELIM_MOVE``. ``retire_t`` carries ``move`` from the
ROB to retire. ``spk_perf`` counts the eliminated moves (``ELIM_MOVE``) and
the moves that execute under the group rule (``MOVE_EXEC``).

Share counts
~~~~~~~~~~~~

A register named by more than one logical register must be freed only when
its last name is gone. ``spk_share`` keeps a 5-bit share count for every
register of both files, in the retirement domain only. The count is the
number of names that the retirement map holds for the register less one, or
zero when the map does not name it. In each retire cycle, for every register
(P):

- ``add`` is the number of retiring eliminated moves whose destination is P,
- ``sub`` is the number of retiring micro-ops whose previous mapping is P,
- P is freed when ``count + add - sub`` is below zero, and its count is then
  zero. Otherwise the count takes that sum.

The net change of the group decides, because retire is in order and a name
can only be created from a name that exists at that point. A register that
the retirement map did not name before the group and that an allocation in
the group named reaches exactly -1 when its last name goes. Integer register
0 is never freed, and a constant tag decodes to no register. No speculative
count exists, so no restore changes a count.

The sum ``count + add - sub`` lies between -6 and 37, so it is formed 7 bits
wide and signed, and the stored count never exceeds 30 for the integer file
or 31 for the FP file.

The decision is registered: ``shr_all_int_free_rt`` and
``shr_all_fp_free_rt`` hold in cycle t+1 the registers freed by the retire
of cycle t, and every follower applies them in t+1:

.. list-table::
   :header-rows: 1

   * - Unit
     - Applies the pending frees
   * - ``spk_freelist``
     - sets the free bits, clears the bits in every allocation vector, and
       frees them with a retirement-map restore in the same cycle
   * - ``spk_live``
     - clears the retirement-map column, the speculative column, every
       checkpoint column and the shared mark

The retirement-map column therefore no longer clears a previous mapping at
retire. A retirement-map restore in t+1 takes the column without the
pending frees, so the rewritten committed checkpoint and the recount never
name them, and a checkpoint restore in t+1 keeps them. A register freed in
t is offered by the freelist from t+2 at the earliest, one cycle later than
before, for every register, which can cost rate only when rename waits on
free registers. ``rand_stream`` measures it.

The per-bank mapped counts of the freelist count names rather than
registers: every destination that is a register adds one to its bank and
every previous mapping that is a register takes one away, moves included.
For a stream without moves the two are the same. A bank can hold up to 32
names, so the counts are 6 bits wide. x0's entry names integer register 0 in
bank 0 and counts, as at reset. A retirement-map restore recounts from
the retirement map itself, which ``spk_rat`` counts per bank for each file
(``rat_fl_int_names_rt``, ``rat_fl_fp_names_rt``).

Shared marks
~~~~~~~~~~~~

The filter keeps a write when any map names its register, and the
speculative column of ``spk_live`` cannot learn when a shared register loses
one of several names. ``spk_live`` therefore marks a register shared when an
eliminated move names it. While marked, an overwrite of any of its names
leaves its speculative bit set, so its writes are never filtered. The mark
takes effect from the move's own slot: the move's own previous mapping and
every younger slot of the group leave the bit set, and a checkpoint taken
after the move in the same group copies it set. The mark is cleared when the
pending free of the register is applied, and when the register is allocated
again, and a move of a younger slot of the same group sets it again after
the allocation (``mark = (mark & ~allocated & ~freed) | moved``). A register
returned by a restore keeps a stale mark until its next allocation, which is
harmless because nothing names it.

A pending free is cleared from every checkpoint column too, not only from the
speculative column. Outside precise mode no live checkpoint can name a
register whose last name has retired, and in precise mode the committed slot
is restored only through the retirement map, which rewrites it. The columns
are therefore exact except for marked registers, whose speculative bit and
copies can stay set after their last speculative name is gone. Such a bit
only keeps writes. A move of a register to its own name (``mv x1, x1``)
marks the register as well, so its writes are never filtered until it is
freed.

The conservation invariant reads as follows. A name is created by an
allocation or by an eliminated move. At every moment each name is either in
the speculative map or the previous mapping of exactly one ROB entry. A
register is free exactly when it has no name, and a register whose free is
pending counts as named until the free is applied. The share count of a
register is its number of names in the retirement map less one when that map
names it, and zero otherwise. ``spk_conserve_chk`` checks this every cycle of
the top-level tests, and ``reg_conserve`` and ``filter_safe`` prove it with
constant and move marks in the groups.

Banked read
-----------

Each file has eight banks of two read ports. AR grants the ready sources of
its slots oldest first, and a slot advances when all its reads are granted
and every older slot advances. Reads of one register share a port. A slot
whose sources need three registers in one bank reads sources 0 and 1 in its
first cycle as the oldest slot and source 2 in the next.

A ready source whose result was written back in the last few cycles takes
no bank port. ``spk_bypass`` shifts the result registers of every bus that
writes a register into a history of ``CFG.hist_depth`` levels, which you can
set from 3 to 4 (4 in ``CFG_SERVER``). Level k holds the results written back
k cycles before, with their tags. Filtered results enter the history like any
other, and a restore empties it.

RN1 looks sources up against the result registers of its own cycle, so a
ready source's result is at least one level deep in RN2 and three levels
deep in RR. In RN2, ``spk_arb`` compares each ready source with levels 1 to
``hist_depth - 2`` and loads the match into AR as the level the entry will
have in RR, with its bus. Each cycle that the slot waits in AR moves the
level up by one. A match that would pass ``hist_depth`` is dropped, and the
source then requests its bank like any other. The compare sits in RN2 and
AR reads one registered bit per source, so the history adds nothing to the
arbitration path. In RR the history value is picked from levels 3 to
``hist_depth`` by the registered level and bus through one AND-OR level.

With a depth of 4 the history holds the results that were on a bus 3 or 4
cycles before AR, and no ready source can be younger. In ``rand_stream``
with seed 11 these are 13.1% of the ready reads (6.8% at 3 cycles and 6.3%
at 4), and the bank-conflict stall rate falls from 1.28% to 0.75% of rename
cycles.

Bank reads and history routes are valid only in the first RR cycle of a
source. ``spk_dispatch`` keeps each operand in its RR operand register from
that cycle, and DS takes the operands from that register or, if it takes
the group in the same cycle, from the read itself. A group held in RR by DS
therefore does not read again, which matters because a history entry can
age out while RR is held. The early pair of a split read is kept the same
way.

Tags in the history are unique. A register that is freed and allocated
again is written by its next owner at least 9 cycles after the free, longer
than the history lasts, so a tag match never returns the value of the
previous owner. A checker asserts this.

Steering
--------

DS writes each micro-op into one of five issue queues. The class of the
micro-op decides the queue, except that ALU micro-ops go to IA or IB.

.. list-table::
   :header-rows: 1

   * - Queue
     - Ports
     - Entries
     - Writes a cycle
     - Classes
   * - IA
     - I0, I1
     - 32
     - 4
     - ALU (shared with IB), branch, JAL, JALR, ``UC_SYS``
   * - IB
     - I2, I3
     - 32
     - 4
     - ALU (shared with IA), multiply, divide, FP-to-integer
   * - LD
     - L0, L1
     - 32
     - 4
     - loads
   * - FP
     - F0, F1
     - 32
     - 4
     - FP arithmetic, FP divide and square root
   * - ST
     - S0
     - 16
     - 2
     - stores

The first ALU micro-op in DS goes to whichever of IA and IB holds fewer
entries by its registered count (``iq_dsp_count_ds``), IA on a tie, and the
ALU micro-ops after it alternate between the two queues in slot order. When
either queue can take no write this cycle, every ALU micro-op goes to the
emptier one instead, so that a full queue never holds up every other ALU
micro-op of the group. The count is the occupancy at the start of the cycle,
so the choice does not see the entries that issue or are written in the same
cycle. Micro-ops without a queue (``UC_NOP``, eliminated micro-ops and those
with a decode-time exception) take no write and do not count in the
alternation.

A queue takes its arrivals in slot order, up to its writes a cycle and never
past its free entries. The first micro-op that does not fit waits in DS with
every younger one, and the older ones are written. The micro-ops left in DS
are the next cycle's group, so the oldest ALU micro-op among them is again
the first of its group. For example, with IA at 30 entries and IB at 4, six
ALU micro-ops go to IB, IA, IB, IA, IB and IA. The third one for IA finds no
free entry and waits, and in the next cycle it goes to IB. With IA at 32
entries, all six go to IB, and the first four are written.

Write k of a queue (``dsp_iq_write_ds[q][k]``) carries its k-th arrival, so
the valid writes are a prefix with the oldest in k = 0. The payload of each
write is selected from the steering alone, and only the valid bit waits for
the prefix decision, so the wide payload mux is kept off the prefix path.

Issue queues
------------

Each of IA, IB, LD and FP holds 32 entries and selects for both of its ports
in every cycle. Pick 0 serves the lower port of the pair (I0, I2, L0, F0) and
pick 1 the higher one (I1, I3, L1, F1). ST holds 16 entries and has one pick,
for S0. Each queue is one ``spk_iq``, with the queue as its parameter. An
entry holds its micro-op and operand values from the queue write until it
leaves, and an age matrix orders the entries by write.

An entry requests a port when all of the following hold:

- it is valid, not issued, every source is ready and no registered cancel
  hits it
- the port executes its class (I0 alone takes ``UC_SYS``, I3 alone multiply,
  divide and FP-to-integer, F1 alone FP divide)
- the port's ready input was high in the previous cycle
- the port's own result-bus cycle for the micro-op's latency is neither
  booked nor held for fairness, and for a divide the port's divide window is
  open
- for a fixed-latency writer, the room of the destination bank is at least
  the port's writer rank (``port_rank`` in ``spk_pkg``)
- a ``UC_SYS`` micro-op is at the ROB head with the ROB drained, and a load
  in ordered mode is at the scan pointer

Pick 0 takes the oldest request of its port. Pick 1 takes the oldest request
of its port, unless that entry is pick 0's grant, and then its second-oldest
request, so the two picks never name one entry and an entry that both ports
can take goes to pick 0. Both choices of pick 1 are made beside pick 0's
grant, and their destination tags are muxed by whether pick 0 took the same
entry. The loop therefore has one select depth and one extra 2:1 mux. Note
that pick 0 always takes its oldest request. A multiply behind an ALU
micro-op in IB issues on I3 in the same cycle as the ALU micro-op on I2, but
a ``UC_SYS`` micro-op behind an ALU micro-op in IA waits a cycle, because I0
takes the ALU micro-op.

Each port keeps its own state, and the two ports of a pair never share it.

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``exe_ready_q``
     - the port's ready input of the previous cycle, which gates its select
   * - ``bus_busy_q``, ``bus_ldep_q``
     - result-bus cycles already booked on the port's bus, set at select from
       the micro-op's latency, with the load dependence of the booking
       micro-op
   * - ``slot_closed_q``
     - the latencies that the port may not select this cycle, which are the
       booked ones plus those held for fairness
   * - ``wake_delay_q``
     - delayed broadcasts of the port's producers of latency 2 or more
   * - ``divide_open_q``
     - divides may be selected on I3 or F1 this cycle
   * - ``divide_sent_q``
     - the port selected a divide in the previous cycle
   * - ``pl_valid_q``, ``pl_uop_q``
     - the PL register of the port

Divides
~~~~~~~

The divide units of I3 and F1 sit in the execution cluster, and each reports
whether it can take a divide on its own input (``exe_spk_div_ready_is``). The
queue registers that input like the port ready. The registered value reaches
the queue too late to reflect a divide that the queue selected two cycles
before, so the port closes its divide window itself. A port that selects a
divide in cycle s selects no divide in s+1 and s+2, whether that divide
later issues, is killed by a load cancel or is flushed. From s+3 on, a divide
may be selected in cycle t only if the input was high in t-1. The window
holds back divides only, so ALU, multiply and FP-to-integer micro-ops keep
issuing on I3 and FP arithmetic on F1. ``divide_open_q`` holds the input
together with both closing terms, so the select reads a single flop for the
divide condition.

The queue keeps no copy of the divider's state and reserves no bus cycle for
the result. The unit must hold its input low from the cycle in which it takes
a divide until it can take the next one, and drop a divide that is killed or
flushed.

Fairness on one port
~~~~~~~~~~~~~~~~~~~~

Oldest-first select alone can starve a micro-op whose bus cycle a younger,
longer micro-op keeps booking. On I3 a multiply (latency 3) selected in cycle
t books the bus cycle that an FP-to-integer micro-op (latency 2) selected in
t+1 would need, so a stream of younger multiplies could keep such a
micro-op off I3 until the ROB filled.

An entry is stalled on a port when it would request the port but for a
booking, and its class is one that no other port of the queue executes (I3
multiply, divide and FP-to-integer, I0 ``UC_SYS``, F1 FP divide). While an
entry of latency L is stalled in cycle t, the port selects no micro-op of
latency above L in t+1. The hold is computed from the request terms in
parallel with the grant and is merged into ``slot_closed_q``, so the select
path is as deep as before.

An entry that is stalled in cycle t is selected in t+1 or t+2 unless the
port selects an older micro-op in those cycles. The bound is 2 cycles, and
``pair_f2i`` checks it at the top level. With ``CFG_SERVER`` only I3 mixes
fixed latencies, so the hold never acts on the other ports.

A queue takes up to four writes a cycle (ST two). The valid writes form a
prefix, and a lower index is older. The first half of the writes take the
lowest free entries and the second half the highest, so no write waits for
another's choice. The row of a new entry marks as older every entry valid at
the start of the cycle and every older write of the same cycle.
``iq_dsp_count_ds`` is a register holding the number of occupied entries at
the start of the cycle, entries kept issued in a load shadow included. You
must write at most the entries minus this count, because the queue does not
check it. An entry that leaves in a cycle is free from the next cycle.

Wakeup and load speculation
---------------------------

A fixed-latency producer of latency L selected in cycle s broadcasts its
destination tag in cycle s+L-1, so that a consumer selected in s+L finds the
result on the live bus in its PL stage. Loads are scheduled for a hit
(``lat_load``), so a load broadcasts in the cycle it is on its port. Until
the load's hit is known, every value woken by that broadcast, directly or
through other micro-ops, carries a load dependence (``ldep_t``). Bit [l][k]
names the load that broadcast from port l k+1 cycles ago, so the port and the
cycle identify the load and no ROB id is compared. The bits move up one place
each cycle, and a load leaves the field after three cycles, when its cancel
has been acted on.

.. list-table::
   :header-rows: 1

   * - Where
     - Held for
   * - snoop registers of RN2, AR, RR and DS (``spk_ready_snoop``)
     - each source woken by a broadcast
   * - issue-queue sources (``spk_iq``)
     - each source woken by a broadcast
   * - tag broadcast (``wake_t``)
     - the union of the producer's sources, plus the load itself on L0 and L1
   * - delayed broadcasts and result-bus reservations of each port
       (``spk_iq``)
     - the selected micro-op
   * - PL register (``spk_iq``)
     - each source, one place on

A miss is reported in cycle t+2 for a load on its port in cycle t, and
``spk_bypass`` registers it (``byp_all_cancel_is``). In t+3 the registered
cancel acts on every holder of the oldest bit of its port. Sources in the
queues and in the snoop registers lose their ready bit, entries with such a
source are not selected, and delayed broadcasts and bus reservations of the
micro-ops it kills are dropped. The miss data wakes those sources later by
capture. A micro-op selected in t+1 is in PL during the cancel cycle, and one
selected in t+2 is in PL in t+3. The kill flop of each port is loaded from
the cancel input for the first and from the registered cancel for the
second, so ``spk_exe_kill_ex`` arrives with the micro-op on its port.

An entry selected while its load dependence has a bit that the next cycle
still holds stays in its queue, marked issued and not selectable, until that
bit has aged out, and is then freed. A cancel in that time returns it to
waiting. The cancel acts on each entry by its own load dependence, so when
it hits one pick of a pair, the other pick of the same cycle stays issued. The queue occupancy counts it throughout, so dispatch never writes
into an entry that may be needed again.

The wakeup-select loop (age-matrix select of two picks over 32 entries,
AND-OR mux of the tag, broadcast to five queues over ten slots, compare,
ready flop) is the long path of the block, and the speculation adds only
inputs that settle early in the cycle. The request of an entry is formed
from flops and registered inputs only. The issued bit, the registered
cancel, the port's closed latencies and divide window and the bank room join
the ready bits there. The load dependence passes the same grant mux as the tag and is
stored next to the ready bit after the compare. IA and LD hold integer
sources only and compare the six integer slots, and IB, FP and ST compare
all ten. The cancel input reaches only the kill flops, through one AND-OR
level, well inside the input budget of ``syn/constraints.sdc``.

Write queue room
----------------

A bank writes two entries a cycle into its row array, queued entries first
and new results on the ports that are left, and queues the rest behind the
entries that stay. The occupancy after a cycle is therefore the occupancy
before it plus the results that arrive, less two, and never below zero. The
room count keeps every writer of the bank inside a bound on the occupancy of
all later cycles, so that a burst can fill all 8 entries of the queue while
no commitment can overflow it.

The room count of each bank is kept by ``spk_prf_room`` beside the bank's
storage (``spk_prf_bank``), which reports the entries it holds after each
cycle's writes. The count takes the selects of every port late in the cycle,
so it is placed apart from the array, with the schedulers.

Each cycle the room count forms the terms below from its state at the end of the
cycle, this cycle's selects and the variable-latency results that this
cycle's room let through included.

.. list-table::
   :header-rows: 1

   * - Term
     - Meaning
   * - ``queued``
     - write-queue entries in use after this cycle's writes
   * - ``due(j)``
     - results due in the result registers j + 1 cycles later, for j from 0
       to 8. A select of latency L in cycle t is due in cycle t + L + 2.
       ``due(0)`` also holds one result for every variable rank that this
       cycle's room let through
   * - ``free(j)``
     - write ports left in that cycle, 2 - ``due(j)``, or zero when
       ``due(j)`` is 2 or more
   * - ``bound``
     - ``queued`` plus, for every j, the part of ``due(j)`` above 2

No later cycle can hold more than ``bound`` entries, because the queue grows
in a cycle only by the arrivals beyond two, and without new commitments the
bound never rises. The writers of ranks 1 to r can raise it in the next cycle
by at most

  cost(r) = sum over L of max(0, n(L, r) - free(L + 2)) + m(r) + max(0, v(r) - free(1))

where n(L, r) is the number of ranks up to r whose port selects writers of
the file with latency L only, m(r) the number of ranks up to r whose port has
more than one fixed latency, and v(r) the number of variable ranks up to r.
A select made in the next cycle with latency L is due in ``due(L + 2)`` and a
variable-latency result let through then in ``due(1)``, so ranks that arrive
in the same cycle share the free ports of that cycle, and each further
arrival adds one entry. The room count registered for the next cycle is

  room = min(8 - queued, largest r with cost(r) <= 8 - bound)

where cost(r) for r above the highest rank is the cost of the highest rank.
Because the commitments of a cycle raise the bound by no more than
8 - bound, the bound stays at 8 or less, the queue never overflows, and the
room is never more than the entries free at the time. A bank with nothing
queued or due, and every bank after reset, shows a room of 8.

A select on a port of rank r takes a fixed-latency candidate for bank b only
while room(b) is at least r, and a variable-latency writer of rank r presents
a result for bank b only while room(b) is at least r. Lower ranks therefore
go first when more writers want a bank than its room lets through, and a
writer of a higher rank waits until the room reaches its rank. The writer
ranks of every port are one table in ``spk_pkg`` (``PORT_INT_RANK`` and
``PORT_FP_RANK``), which the select of each queue and ``spk_prf`` both read.
``spk_prf`` derives the fixed latencies of a rank from the classes that its
port executes (``port_accepts``), and marks a rank variable when its port
executes a class that writes the file with no fixed latency (divide, FP
divide, and loads, whose miss data returns late). With ``CFG_SERVER`` the
table gives the ranks below. Every class that writes a register is in it, so
no writer of a file goes uncounted.

.. list-table::
   :header-rows: 1

   * - File
     - Rank
     - Port
     - Classes and fixed latencies
     - Variable-latency results
   * - integer
     - 1 to 3
     - I0, I1, I2
     - ALU, branch, JAL and JALR at 1. I0 also executes ``UC_SYS`` (CSR
       access, AMO, LR, SC and the other serializing micro-ops) at 1
     - none
   * - integer
     - 4
     - I3
     - ALU at 1, FP-to-integer (compare, classify, move, convert) at 2,
       multiply at 3
     - divide
   * - integer
     - 5 and 6
     - L0, L1
     - integer loads at 3 on a hit
     - load-miss data
   * - FP
     - 1
     - F0
     - FP arithmetic, integer-to-FP moves and converts included, at 4
     - none
   * - FP
     - 2
     - F1
     - FP arithmetic, integer-to-FP moves and converts included, at 4
     - FP divide and square root
   * - FP
     - 3 and 4
     - L0, L1
     - FP loads at 3 on a hit
     - load-miss data

For example, an integer bank with 4 entries queued, 4 results due next
cycle, 3 in the cycle after and 2 in the one after that has a bound of 7 and
free(3) of 2. Three ALU selects on I0, I1 and I2 cost one entry, because two
of them take the ports of their arrival cycle, while a fourth rank would cost
two more (I3, and the divide port's free(1) of zero). The room is 3, the
three selects are made, and when they arrive the queue holds 7 entries and
fills to 8.

A select flushed after it was counted stays scheduled until its result would
have arrived, so the count never leaks. Loads count as fixed-latency selects
at ``lat_load``, and a missed load or a killed micro-op is treated like a
flushed select: its result stays scheduled until the cycle it was due and
then leaves the count. A result that arrives with fewer writes than were due
(a filtered write, a flushed result) only lowers the occupancy below the
bound. A killed micro-op frees its result-bus reservation in the cycle of the
registered cancel.

This cycle's selects reach the bank late in the cycle, from the grant of
every issue queue, so the room count forms everything else from its flops
first. For every rank it marks which late totals still fit the slack, and
from these marks it forms the room for each possible number of selects that
find no free port in their arrival cycle. A select is counted there when as
many lower ports chose the same latency as its arrival cycle has free ports.
The ports that the selects take from the next cycle's single-latency ranks
add at most two to a rank's cost for each latency and choose among the marks,
and the count of selects past their ports then picks one of the prepared
rooms. The select itself still compares a registered room with the constant
rank of its port, so nothing is added to the wakeup-select loop.
