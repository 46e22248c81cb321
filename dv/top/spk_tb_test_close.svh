// Idle region close in precise mode

  // Count the retire slots of this cycle
  function int retire_slots();
    int count;
    count = 0;
    foreach (vif.probe_retire_rt[k]) if (vif.probe_retire_rt[k].valid) count++;
    return count;
  endfunction

  function bit rn2_empty();
    foreach (vif.probe_group_rn2[s]) if (vif.probe_group_rn2[s].valid) return 1'b0;
    return 1'b1;
  endfunction

  // A device read puts the block in precise mode, and its dependent ALU micro-op is the last
  // one in the ROB. A UC_SYS that writes x17 follows after a gap that grows by one cycle each
  // round, so in some round it reaches the decode-queue head in the cycle that last micro-op
  // retires. Any idle close must then name a micro-op still in the ROB, and x17 must stay
  // allocated through the serializing restore
  task test_precise_sys_close();
    int rounds;
    int reached;
    int empty_closes;
    int sys_retired;
    rounds = 48;
    reached = 0;
    empty_closes = 0;
    sys_retired = 0;
    log.note("precise_sys_close: a UC_SYS reaches the decode-queue head as precise retire empties the ROB");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      int hits;

      // Commit a checkpoint, then the device read and its consumer
      it = item(UC_BRANCH, xr(2), xr(2), none(), 0);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);
      it = item(UC_LOAD, xr(11), none(), xr(15), 4000 + r);
      it.device = 1;
      stream.script.push_back(it);
      it = item(UC_ALU, xr(15), none(), xr(16), 4100 + r);
      it.end_group = 1;
      it.gap_after = r;
      stream.script.push_back(it);

      // Follow with the UC_SYS, a reader of its result and a closing branch
      stream.script.push_back(item(UC_SYS, xr(16), none(), xr(17), 4200 + r));
      stream.script.push_back(item(UC_ALU, xr(17), none(), xr(18), 0));
      it = item(UC_BRANCH, xr(2), xr(18), none(), 4300 + r);
      it.end_group = 1;
      it.gap_after = 20;
      stream.script.push_back(it);

      hits = 0;
      for (int waited = 0; waited < 3000 && !aborted && !mark_retired(4300 + r); waited++) begin
        tick();

        // Note a UC_SYS waiting at the head while precise retire empties the ROB
        if (vif.probe_precise_rt && vif.probe_head_valid_rn1[0] &&
            vif.probe_head_rn1[0].uclass == UC_SYS && rn2_empty() && retire_slots() > 0 &&
            int'(vif.probe_rob_free_rn1) + retire_slots() == ROB_ENTRIES) begin
          hits++;
          if (trace) log.note($sformatf("round %0d: UC_SYS at the head as the ROB empties", r));
        end

        // An idle close names the youngest micro-op in the ROB, so the ROB is never empty
        if (vif.probe_close_rn2.valid && rn2_empty() &&
            int'(vif.probe_rob_free_rn1) == ROB_ENTRIES) begin
          empty_closes++;
          log.fail($sformatf(
                   "round %0d: idle close of slot %0d arrives on an empty ROB", r,
                   vif.probe_close_rn2.slot));
        end
      end
      if (!mark_retired(4300 + r)) log.fail($sformatf("round %0d did not retire", r));
      if (mark_retired(4200 + r)) sys_retired++;
      if (hits > 0) reached++;
      log.note($sformatf("round %0d (gap %0d): %0d cycles with the UC_SYS at the head as the ROB emptied",
                         r, r, hits));
      run_cycles(20);
    end
    drain(3000);
    $display(
        "RESULT precise_sys_close: %0d of %0d rounds reached the case, %0d idle closes on an empty ROB, %0d UC_SYS retired",
        reached, rounds, empty_closes, sys_retired);
    if (reached == 0) log.fail("coverage: no UC_SYS reached the head as precise retire emptied the ROB");
    if (sys_retired != rounds)
      log.fail($sformatf("%0d of %0d UC_SYS micro-ops retired", sys_retired, rounds));
  endtask
