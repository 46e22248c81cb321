# Spantik-PRF

Spantik-PRF is the rename, register-state and scheduling subsystem of a
6-wide out-of-order RV64GC core. It renames six micro-ops a cycle, reads the
operands that are already computed from a banked physical register file
right after rename, and writes each micro-op with its operand values into the
issue queue of one execution port. It holds 224 integer and 192 FP physical
registers in 8 banks each, 32 branch checkpoints plus a committed checkpoint,
and a 224-entry ROB, and it runs on one clock at 333 MHz in ASAP7. The
register organization follows the paper "Decoupled State-Execute
Architecture" (Sections 3, 3.1 and 3.2).

```
            decode (6 micro-ops)
                   |
            +--------------+
            | decode queue |  DQ
            +--------------+
                   |
   +---------+  +----------+  +--------+  +-------+
   | freelist|--|   RAT    |--|  live  |  | ready |  RN1, RN2
   +---------+  | 33 ckpts |  | masks  |  | table |
                +----------+  +--------+  +-------+
                   |
            +--------------+     +------------------------+
            | bank arbiter |---->| PRF int 8x28, FP 8x24  |  AR, RR
            +--------------+     | 2R2W + write queue     |
                   |             +------------------------+
            +--------------+                ^
            |   dispatch   |  DS            | results (6 int, 4 FP)
            +--------------+                |
                   |                 +-------------+
       +-----------+-----------+     |   bypass    |  WB
       | 9 issue queues        |<----| result regs |
       | I0-I3 L0 L1 S0 F0 F1  |     +-------------+
       +-----------+-----------+            ^
                   | issue (9 ports)        |
                   v                        |
            execution units and LSU --------+

   ROB (224, region retire) and recovery (restore in one cycle)
```

You instantiate the block as `spk_top #(.CFG(spk_pkg::CFG_SERVER))`. The
ports are specified in `doc/interface.rst`, the units and their pipeline in
`doc/microarchitecture.rst`, the review of the plan in
`doc/design_review.rst` and the test plan in `doc/verification.rst`. The RTL
is in `rtl/` (file list `rtl/spk.f`) and its bound assertion checkers in
`rtl/check/`.

## Features

- Six-wide rename of x and f registers in two stages, with dependences inside
  the group and against the group ahead, x0 never renamed, up to two
  checkpoints per group at any slot, forced region closes, and one-cycle
  restore of any of the 33 checkpoints or of the retirement map.
- Per-bank free vectors with bank-balanced allocation (fewest mapped
  registers first) and one allocation vector per checkpoint interval.
- Reference masks per register and write filtering of registers that no
  checkpoint or map names, with filtering off in precise mode.
- Ready table and a snoop that carries every not-ready source from rename to
  its queue write.
- Bank arbitration right after rename, oldest first, with read sharing and
  prefix advance, and 2-read, 2-write banks with an 8-entry write queue that
  writes in arrival order and forwards the youngest match.
- Nine 16-entry issue queues holding operand values, with one-cycle
  wakeup-select, late forward from the result buses and result registers,
  rank-based write-queue room withholding and steering by queue rank.
- A 224-entry ROB with region retire, six a cycle, exception priority by age,
  fflags accumulation and a two-record commit queue.
- Recovery from mispredicts, memory-order replays, exceptions with precise
  mode, interrupts and serializing micro-ops, with the oldest restore point
  winning and mispredicts winning ties.

## Running

You need Verilator 5.052, slang and Yosys 0.69 with `read_slang` on your
`PATH`, and make, g++ and python3. CI runs exactly this:

```
bash .ci/run
```

which installs missing system packages and then runs these targets in turn,
failing if any of them fails:

| Command | Checks |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/spk.f`, with and without the checkers |
| `make test` | every unit testbench and every top-level test, ending with `N passed, N failed` |
| `make elab` | Yosys elaboration with no latch, loop, undriven or multiply driven net |
| `make mutants` | the drawn one-line RTL faults of every passing unit, each caught by its test |

One top-level test runs with `make test TEST=rand_stream SEED=11`, and one
unit testbench with `make unit UNIT=spk_rat SEED=11`.

Two targets run outside CI, because they take too long. They need
OpenROAD-flow-scripts with the ASAP7 platform, with `FLOW_HOME` set to its
`flow` folder:

| Command | Result |
| --- | --- |
| `make synth` | synthesis of every unit alone (or of the units named in `UNIT`), three at a time, with cell and flop counts, worst setup and hold slack at 333 MHz from OpenSTA at the slow and fast corners, and the five worst setup paths of each unit, in `build/syn/summary.txt` |
| `make pnr UNIT=spk_prf_bank` | the stock flow on one unit from `syn/config.mk` and `syn/constraints.sdc`, reporting unrouted nets, router DRC and slack at both corners |

The whole block is past the size that the flow routes or maps in reasonable
time, so `make pnr` places and routes unit by unit and `make synth`
synthesizes unit by unit, each from `syn/config.mk` and
`syn/constraints.sdc`. The constraints give every port a budget by its group.
The result buses arrive 1800 ps into the cycle, and every other port is
taken to be registered at the unit boundary, with 600 ps outside on each
side. A path that crosses two units in one cycle (the RN1 freelist offer into
rename, or a wakeup broadcast into another queue) is therefore timed only in
part by the unit runs. `make synth UNIT="spk_dispatch spk_iq_l0"` runs the
named units only. The issue queue runs as `spk_iq_i0`, `spk_iq_i3`,
`spk_iq_l0`, `spk_iq_s0` and `spk_iq_f1`, and the register file as
`spk_prf_int` and `spk_prf_fp`.

## Results

Each figure below names the make target that measured it.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| micro-ops per cycle through rename | at least 5.4 | 3.90, missed | `make test TEST=rand_stream SEED=11` |
| micro-ops per cycle through retire | at least 5.4 | 3.90, missed | `make test TEST=rand_stream SEED=11` |
| bank-conflict stalls | under 1% of rename cycles | 0.77% | `make test TEST=rand_stream SEED=11` |
| bank-conflict stalls with uniform register choice | for information | 0.97% | `make test TEST=rand_stream SEED=11` |
| filtered writes | for information | 9.2% of writes with a destination | `make test TEST=rand_stream SEED=11` |
| bank-conflict stalls, every slot reading one register | none | none in 20,045 cycles | `make test TEST=same_reg SEED=11` |
| mispredict to first correct-path micro-op in RN1 | 2 cycles with 200 in flight | 2 cycles with 238 to 240 in flight | `make test TEST=mispredict_latency SEED=1` |
| dependent single-cycle ALU micro-ops | consecutive cycles | 359 of 359 pairs one cycle apart | `make test TEST=b2b_alu SEED=1` |
| mutants caught | 30, at most 2 waived | 30 of 30 caught, none waived | `make mutants` |
| `spk_prf_bank` layout | routed, no DRC, no negative slack | every net routed, 0 router DRC, setup +611 ps and hold +69 ps at the slow corner, setup +1208 ps and hold +35 ps at the fast corner, 26,344 cells | `make pnr UNIT=spk_prf_bank`, on the bank before its room count was changed |
| unit synthesis at 333 MHz | no negative slack | no negative setup or hold slack at either corner in the units measured so far (see the table below), the worst being `spk_dispatch` at +229 ps | `make synth` |
| whole-block synthesis at 333 MHz | no negative slack | not measured: the flat run and the hierarchical run (`SYNTH_HIERARCHICAL=1`, every module kept) were started, and neither had finished technology mapping (the hierarchical run after more than two hours) | the stock flow on `spk_top` |

`rand_stream` counts a micro-op as renamed when it enters RN2, and measures
over 50,000 cycles with the scoreboard on.

Each unit below was synthesized alone by `make synth UNIT=<unit>` with the
budgets of `syn/constraints.sdc`, and timed by OpenSTA at the slow (WC) and
fast (BC) corners before placement. Slack is in picoseconds at a 3000 ps
clock.

| Unit | Cells | Flops | Setup WC | Setup BC | Hold WC | Hold BC | Worst setup path at WC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `spk_decode_queue` | 26,180 | 2,204 | +1775.8 | +2104.3 | +72.2 | +41.4 | `dq_count_q[3]$_DFF_PN0_/QN` to `dq_rat_head_rn1[245]` |
| `spk_rat` | 153,504 | 18,677 | +987.1 | +1412.3 | +60.6 | +33.1 | `dq_rat_head_rn1[451]` to `rat_rdy_src_rn1[95]` |
| `spk_prf_int` | 236,780 | 19,200 | +867.0 | +1345.9 | +92.7 | +44.7 | `arb_prf_read_rr[58]` to `prf_dsp_value_rr[2]` |
| `spk_prf_fp` | 206,874 | 17,152 | +934.3 | +1385.9 | +91.1 | +43.4 | `arb_prf_read_rr[66]` to `prf_dsp_value_rr[103]` |
| `spk_dispatch` | 52,928 | 2,661 | +229.4 | +1048.3 | +31.1 | +36.3 | `iq_dsp_count_ds[4]` to `dsp_iq_write_ds[2063]` |
| `spk_iq_i0` | 78,338 | 6,191 | +929.4 | +1389.2 | +31.1 | +36.6 | `rob_all_head_rt[5]` to `iq_wake_is[1]` |
| `spk_iq_l0` | 79,274 | 6,160 | +992.2 | +1419.2 | +31.1 | +36.6 | `rob_all_scan_rt[7]` to `iq_prf_select_is[13]` |
| `spk_iq_f1` | 78,918 | 6,213 | +940.8 | +1394.7 | +31.1 | +36.6 | `rob_all_head_rt[2]` to `iq_wake_is[1]` |
| `spk_recover` | 2,318 | 127 | +1250.2 | +1537.1 | +31.1 | +38.5 | `rob_rcv_slot_rs[12]` to `rcv_all_restore_rs[7]` |
| `spk_arb` | 16,967 | 2,543 | +1362.5 | +1588.7 | +61.6 | +37.6 | `dsp_arb_stall_rr` to `arb_rat_stall_rn2` |
| `spk_live` | 172,904 | 14,982 | +998.1 | +1422.8 | +82.4 | +39.7 | `byp_all_fp_wb[70]` to `live_prf_fp_keep_wb[0]` |
| `spk_bypass` | 48,343 | 3,672 | +742.5 | +978.3 | +31.1 | +38.5 | `exe_byp_int_result[355]` to `byp_exe_uop_ex[449]$_DFFE_PP_/D` |

The five worst setup paths over these units are all in `spk_dispatch`, at
+229 ps, from the full bit of the I0 queue count (`iq_dsp_count_ds[4]`) to
the payload bits of the queue writes (`dsp_iq_write_ds`). The issue queue is
synthesized for the parameter sets that differ in what they hold and
broadcast (I0, L0 and F1 above). I1 and I2 differ from I0 only in their
bank-room rank, L1 from L0, and F0 from F1.

## Known issues

Each line is a missed target, a failing check or a feature not built yet.

- Throughput on `rand_stream` is 3.90 micro-ops a cycle through rename and
  retire, against 5.4. One round of changes (leftover queue write slots
  filled by ALU and FP micro-ops, and a tighter bank room count) raised it
  from 3.72 to 3.93, before the dispatch ranks changed. At 3.93, 65% of the
  rename slots lost waited for ROB entries and 22% for checkpoint slots.
  Micro-ops stay about 52 cycles from rename to retire, most of it waiting
  on loads and FP chains.
- `make synth` has timed only some of the units so far (see Results).
  `spk_freelist`, `spk_ready`, `spk_rob`, `spk_iq_i3` and `spk_iq_s0` have
  no figure for the current RTL, because the flow maps the largest units in
  about an hour each on a shared machine.
- `spk_dispatch` ranks the queues on the occupancy of the previous cycle plus
  its own writes, so the ranks miss the issues of that cycle. This was done to
  meet 3.0 ns (it missed by 168 ps with the live occupancy, and now has
  +229 ps at the slow corner in `make synth UNIT=spk_dispatch`). The balance
  is a little worse, and `rand_stream` moved from 3.93 to 3.90 micro-ops a
  cycle.
- Speculative load wakeup with cancel (review finding 5) is not built. Loads,
  divides and FP divides wake their consumers by capture, so a load's
  consumer issues two cycles later than the architecture intends. The kill
  output and the load-miss cancel input are absent from `spk_top`.
- The event counters (`spk_perf`), their register read port and the register
  header for software are not built, so the counter port is absent.
- The cosim test (`make test TEST=cosim PROG=sw/bsearch.S`) is not built. Spike
  is not served as a package here, and no other ISA simulator has been set
  up in its place.
- `make formal PROP=reg_conserve` and the coverage target are not built. No
  property has been proved with SymbiYosys.
- Register conservation is asserted inside the freelist and checked from the
  ports in every top-level test (no register is handed to a new micro-op
  while an older one owns it). No bound assertion spans the freelist, the
  maps and the ROB yet.
- A violation report with `precise` set restores the committed checkpoint at
  once when no region is part-way through retire, and is a plain replay
  otherwise. The architecture waits until the load's region is the oldest.
- The ROB holds about 20,800 flops against the 16,000 of the budget, mostly
  for the 40-bit fetch tags that the trap output needs.
- The rule that the load-store unit holds back a younger store's completion
  and violation while a device read is in progress is in the interface guide,
  but no test drives it.
- The whole block has not been synthesized. The hierarchical run of the
  stock flow on `spk_top` (`SYNTH_HIERARCHICAL=1`, every module kept) was
  still in technology mapping, at the issue queues, after more than two
  hours. The unit runs of `make synth` take every port but the result buses
  as registered, so a path that crosses units in one cycle (the RN1 freelist
  offer into rename, the wakeup broadcast from one queue into the others) is
  not timed end to end.
- `bash .ci/run` takes about 20 minutes (lint 1.5, test 7, elab 2, mutants
  9), against the 10 minutes aimed at.
- Verilator's `UNOPTFLAT` warning on `iq_all_wake_is` is waived. Yosys finds
  no loop there, because every queue selects from registered ready bits.
