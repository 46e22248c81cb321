// Same-cycle reuse of checkpoint slots and ROB entries

  localparam int CKPT_SLOTS = int'(CFG_SERVER.ckpt_slots);

  // Slot queue rebuilt from the probes: the committed slot, then the live slots up to the tail
  bit slot_on;
  bit slot_synced;
  int slot_head;
  int slot_tail;
  int slot_close_expect;

  // Probe values of the previous cycle
  bit slot_stall_last;
  bit slot_reuse_last;
  bit slot_reuse_last_mp;
  bit slot_reuse_last_replay;
  bit slot_reuse_last_irq;

  // Reuse found this cycle, still open for an event in the next cycle
  bit slot_reuse_now;
  bit slot_reuse_now_mp;
  bit slot_reuse_now_replay;
  bit slot_reuse_now_irq;

  // Cover counts
  longint slot_full_cycles;
  longint slot_reuse;
  longint slot_reuse_after_stall;
  longint slot_reuse_pair;
  longint slot_reuse_mp;
  longint slot_reuse_replay;
  longint slot_reuse_irq;
  longint slot_takes_checked;
  longint slot_commits_checked;
  longint rob_full_cycles;
  longint rob_reuse;
  longint rob_reuse_wrap;
  longint rob_wraps;
  rob_id_t rob_last_taken;

  function int slot_ring(int n);
    return (n % CKPT_SLOTS + CKPT_SLOTS) % CKPT_SLOTS;
  endfunction

  function int slot_live();
    return slot_ring(slot_tail - slot_head - 1);
  endfunction

  // Follow the slot queue and the ROB, check each take and commit, and count the reuse cases.
  // Runs before the execution models drive, on the probe values of this cycle
  function void slot_observe();
    int free_now;
    int freed;
    int takes;
    int taken_rob;
    int retiring;
    int first_open;
    bit stall;
    restore_t restore;
    spk_tb_uop group[$];
    if (!slot_on) return;

    free_now = int'(vif.probe_slot_free_rn1);
    restore = vif.probe_restore_rs;
    slot_reuse_now = 0;
    slot_reuse_now_mp = 0;
    slot_reuse_now_replay = 0;
    slot_reuse_now_irq = 0;
    exec.committed_viol_now = 0;

    // Resynchronize after a restore, which frees every slot younger than its own
    if (restore.valid) begin
      slot_synced = 0;
      slot_stall_last = 0;
      return;
    end
    if (!slot_synced) begin
      slot_synced = 1;
      slot_head = int'(vif.probe_committed_rt);
      slot_tail = slot_ring(slot_head + 1 + (CKPT_SLOTS - 1 - free_now));
      slot_close_expect = -1;
    end else begin
      if (int'(vif.probe_committed_rt) != slot_head)
        log.fail($sformatf("committed slot %0d, the slot queue expects %0d",
                           vif.probe_committed_rt, slot_head));
      if (free_now != CKPT_SLOTS - 1 - slot_live())
        log.fail($sformatf("free slot count %0d with %0d slots live past the committed slot",
                           free_now, slot_live()));
    end

    // Check the slot of an idle close taken in the cycle before
    if (slot_close_expect >= 0 && vif.probe_close_rn2.valid &&
        int'(vif.probe_close_rn2.slot) != slot_close_expect)
      log.fail($sformatf("idle close took slot %0d, the queue tail was %0d",
                         vif.probe_close_rn2.slot, slot_close_expect));
    slot_close_expect = -1;

    // Commit the regions that retire, each freeing the slot before it
    freed = 0;
    for (int k = 0; k < MAX_REGION_ENDS; k++)
    if (vif.probe_commit_rt.valid[k]) begin
      if (slot_live() == 0)
        log.fail($sformatf("commit of slot %0d with no live slot", vif.probe_commit_rt.slot[k]));
      else if (int'(vif.probe_commit_rt.slot[k]) != slot_ring(slot_head + 1))
        log.fail($sformatf("commit of slot %0d, the oldest live slot is %0d",
                           vif.probe_commit_rt.slot[k], slot_ring(slot_head + 1)));
      slot_head = slot_ring(slot_head + 1);
      slot_commits_checked++;
      freed++;
    end

    // Take slots at the tail, never onto the committed slot
    takes = 0;
    taken_rob = 0;
    if (vif.probe_close_rn1) begin
      if (slot_tail == slot_head) log.fail("idle close with every slot in use");
      slot_close_expect = slot_tail;
      slot_tail = slot_ring(slot_tail + 1);
      takes++;
    end
    for (int s = 0; s < DEC_WIDTH; s++)
    if (vif.probe_group_next_rn1[s].valid) begin
      spk_tb_uop u;
      taken_rob++;
      u = uop_of_ftag(vif.probe_group_next_rn1[s].ftag);
      if (u != null) group.push_back(u);
      if (vif.probe_group_next_rn1[s].ckpt_valid) begin
        if (slot_tail == slot_head)
          log.fail($sformatf("RN1 slot %0d took checkpoint slot %0d, the committed slot", s,
                             vif.probe_group_next_rn1[s].ckpt));
        else if (int'(vif.probe_group_next_rn1[s].ckpt) != slot_tail)
          log.fail($sformatf("RN1 slot %0d took checkpoint slot %0d, the queue tail is %0d", s,
                             vif.probe_group_next_rn1[s].ckpt, slot_tail));
        slot_tail = slot_ring(slot_tail + 1);
        slot_takes_checked++;
        takes++;
      end
    end

    if (taken_rob != int'(vif.probe_take_rn1))
      log.fail($sformatf("RN2 receives %0d micro-ops, RN1 reports %0d taken", taken_rob,
                         vif.probe_take_rn1));

    // Count the slot cases
    if (free_now == 0) slot_full_cycles++;
    if (free_now == 0 && freed > 0 && takes > 0) begin
      slot_reuse++;
      slot_reuse_now = 1;
      if (slot_stall_last) slot_reuse_after_stall++;
      if (takes >= 2) slot_reuse_pair++;
    end

    // Ask for a replay bound to the committed checkpoint in half the reuse cycles and the
    // cycles after them
    exec.committed_viol_now = (slot_reuse_now || slot_reuse_last) && $urandom % 2 == 0;

    // A stall for a slot: no slot free and the first slot RN1 leaves needs one
    first_open = taken_rob;
    stall = free_now - takes + freed <= 0 && vif.probe_open_rn1 && first_open < DEC_WIDTH &&
            vif.probe_head_valid_rn1[first_open] &&
            (vif.probe_ckpt_need_rn1[first_open] || vif.probe_close_req_rt);
    slot_stall_last = stall;

    // Check that RN1 takes no more ROB entries than are free or retire now, and count reuse
    retiring = 0;
    for (int k = 0; k < RET_WIDTH; k++) retiring += int'(vif.probe_retire_rt[k].valid);
    if (taken_rob > int'(vif.probe_rob_free_rn1) + retiring)
      log.fail($sformatf("RN1 took %0d micro-ops with %0d ROB entries free and %0d retiring",
                         taken_rob, vif.probe_rob_free_rn1, retiring));
    if (vif.probe_rob_free_rn1 == 0) rob_full_cycles++;
    if (vif.probe_rob_free_rn1 == 0 && retiring > 0 && taken_rob > 0) begin
      rob_reuse++;
      if (group.size() > 0 && group[0].rob.wrap != group[$].rob.wrap) rob_reuse_wrap++;
    end
    if (group.size() > 0) begin
      if (group[$].rob.wrap != rob_last_taken.wrap) rob_wraps++;
      rob_last_taken = group[$].rob;
    end
  endfunction

  // Count the events presented in a reuse cycle or the cycle after it. Runs after the
  // execution models drive
  function void slot_events();
    bit mp;
    bit replay;
    bit irq;
    if (!slot_on) return;
    mp = exec.mp_now.size() > 0;
    replay = exec.violation_now != null && exec.bound_to_committed(exec.violation_now);
    irq = vif.irq_spk_pending;

    if (slot_reuse_last) begin
      if (mp && !slot_reuse_last_mp) slot_reuse_mp++;
      if (replay && !slot_reuse_last_replay) slot_reuse_replay++;
      if (irq && !slot_reuse_last_irq) slot_reuse_irq++;
    end
    if (slot_reuse_now) begin
      slot_reuse_now_mp = mp;
      slot_reuse_now_replay = replay;
      slot_reuse_now_irq = irq;
      if (mp) slot_reuse_mp++;
      if (replay) slot_reuse_replay++;
      if (irq) slot_reuse_irq++;
    end
    slot_reuse_last = slot_reuse_now;
    slot_reuse_last_mp = slot_reuse_now_mp;
    slot_reuse_last_replay = slot_reuse_now_replay;
    slot_reuse_last_irq = slot_reuse_now_irq;
  endfunction

  // Branch-dense phases with slow branch ports fill every checkpoint slot. Phases with few
  // branches and long divides fill the ROB instead
  task test_slot_reuse();
    int phases;
    phases = k.cycles / 2500;
    slot_on = 1;
    rob_last_taken = '0;
    log.note("slot_reuse: branch-dense phases with slow resolution, then phases that fill the ROB");
    for (int p = 0; p < phases && !aborted; p++) begin
      if (p % 2 == 0) begin
        k.w_branch = 400;
        k.w_div = 4;
        k.w_fdiv = 4;
        k.bp_mask = NUM_PORTS'(3);
        k.port_bp_pct = 70;
      end else begin
        k.w_branch = 8;
        k.w_div = 30;
        k.w_fdiv = 30;
        k.bp_mask = '1;
        k.port_bp_pct = 0;
      end
      run_cycles(2500);
      log.note($sformatf(
               "phase %0d: slot reuse %0d (after a stall %0d, two in a group %0d), ROB reuse %0d, %0d operands checked",
               p,
               slot_reuse,
               slot_reuse_after_stall,
               slot_reuse_pair,
               rob_reuse,
               model.checked_operands
               ));
    end
    drain(8000);
    print_recovery();
    $display(
        "RESULT slot_reuse: %0d cycles with every slot in use, %0d slots taken in the cycle a commit freed them, %0d of them after a stall for a slot, %0d with two checkpoints in the group",
        slot_full_cycles, slot_reuse, slot_reuse_after_stall, slot_reuse_pair);
    $display(
        "RESULT slot_reuse: reuse meeting in that cycle or the next a mispredict %0d, a replay bound to the committed checkpoint %0d, an interrupt %0d",
        slot_reuse_mp, slot_reuse_replay, slot_reuse_irq);
    $display(
        "RESULT slot_reuse: %0d cycles with a full ROB, %0d ROB entries taken in the cycle they retired, %0d of those groups across the index wrap, %0d wraps",
        rob_full_cycles, rob_reuse, rob_reuse_wrap, rob_wraps);
    $display("RESULT slot_reuse: %0d checkpoint takes and %0d commits checked against the slot queue",
             slot_takes_checked, slot_commits_checked);
    need(slot_reuse, "slot taken in the cycle a commit freed it with every slot in use");
    need(slot_reuse_after_stall, "slot reuse after a stall for a slot");
    need(slot_reuse_pair, "two checkpoints of one group on just-freed slots");
    need(slot_reuse_mp, "mispredict with a slot reuse");
    need(slot_reuse_replay, "replay bound to the committed checkpoint with a slot reuse");
    need(slot_reuse_irq, "interrupt with a slot reuse");
    need(rob_reuse, "ROB entries taken in the cycle they retired");
    need(rob_reuse_wrap, "ROB reuse across the index wrap");
  endtask
