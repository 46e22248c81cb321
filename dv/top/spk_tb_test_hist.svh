// History forwarding and divide-ready tests

  localparam int HIST_DEPTH = int'(CFG_SERVER.hist_depth);
  localparam int HIST_TAGS = 2 << PREG_W;
  localparam int HIST_KEEP = 4;
  localparam logic [NUM_PORTS-1:0] INT_ALU_PORTS = 9'b0_0000_1111;

  // Last results of each physical register, newest first
  longint hist_tag_cycle[HIST_TAGS][HIST_KEEP];
  spk_tb_uop hist_tag_owner[HIST_TAGS][HIST_KEEP];

  // Holds released a set number of cycles after a cycle of interest
  int hist_release_mark[$];
  longint hist_release_at[$];

  // Reads at their first AR cycle whose register had another owner's result shortly before
  longint hist_reuse_reads;
  longint hist_reuse_near;
  longint hist_reuse_min;

  // Divide-ready input of every cycle, as driven
  logic [NUM_PORTS-1:0] div_input[longint];

  // Filter decisions of marked results in WB
  bit hist_kept[longint unsigned];

  // Restore cycles with a ready reader of a recent result in AR or in RR
  longint hist_restore_ar;
  longint hist_restore_rr;
  int hist_restore_mark;

  function int hist_key(ptag_t tag);
    return (tag.rclass == RC_FP ? 1 << PREG_W : 0) + int'(tag.idx);
  endfunction

  function spk_tb_uop hist_find(int mark);
    spk_tb_uop found;
    found = null;
    foreach (marked[i]) if (marked[i].mark == mark && !marked[i].squashed) found = marked[i];
    return found;
  endfunction

  // Cycles from a producer's result bus to the first AR cycle of its reader, or -1 when the
  // source was not ready at rename
  function longint hist_age(spk_tb_uop reader, spk_tb_uop producer);
    if (reader == null || producer == null || !producer.has_result || reader.rn2_last < 0)
      return -1;
    if (producer.result_cycle > reader.rn2_cycle - 2) return -1;
    return reader.rn2_last + 1 - producer.result_cycle;
  endfunction

  function bit hist_source_of(spk_tb_uop reader, spk_tb_uop producer);
    if (reader == null || producer == null) return 1'b0;
    foreach (reader.prod[i]) if (reader.prod[i] == producer) return 1'b1;
    return 1'b0;
  endfunction

  task hist_tick();
    tick();
    hist_observe();
  endtask

  task hist_cycles(int n);
    for (int i = 0; i < n && !aborted; i++) hist_tick();
  endtask

  task hist_wait_queued(int mark, int count, int limit);
    int queued;
    for (int waited = 0; waited < limit && !aborted; waited++) begin
      queued = 0;
      foreach (marked[i]) if (marked[i].mark == mark && marked[i].iq_cycle >= 0) queued++;
      if (queued >= count) return;
      hist_tick();
    end
    log.fail($sformatf("mark %0d: %0d of %0d queued in %0d cycles", mark, queued, count, limit));
  endtask

  task hist_settle(int mark, int limit);
    for (int waited = 0; waited < limit && !aborted && !mark_retired(mark); waited++) hist_tick();
    if (!aborted && !mark_retired(mark))
      log.fail($sformatf("marked micro-op %0d did not retire in %0d cycles", mark, limit));
  endtask

  // Follow results, releases and readers once a cycle, after the models have driven
  function void hist_observe();
    // Note every result in WB with its owner and filter decision
    for (int b = 0; b < NUM_BUSES; b++) begin
      result_t r;
      bit keep;
      int key;
      spk_tb_uop owner;
      r = b < NUM_INT_BUSES ? vif.probe_int_wb[b] : vif.probe_fp_wb[b-NUM_INT_BUSES];
      keep = b < NUM_INT_BUSES ? vif.probe_int_keep_wb[b] : vif.probe_fp_keep_wb[b-NUM_INT_BUSES];
      if (!r.valid || r.dst.rclass == RC_NONE) continue;
      owner = uop_of_rob(r.rob);
      key = hist_key(r.dst);
      for (int k = HIST_KEEP - 1; k > 0; k--) begin
        hist_tag_cycle[key][k] = hist_tag_cycle[key][k-1];
        hist_tag_owner[key][k] = hist_tag_owner[key][k-1];
      end
      hist_tag_cycle[key][0] = cycle - 1;
      hist_tag_owner[key][0] = owner;
      if (owner != null && owner.mark != 0) hist_kept[owner.kseq] = keep;
    end

    // Release holds that are due
    for (int i = hist_release_at.size() - 1; i >= 0; i--)
    if (hist_release_at[i] <= cycle) begin
      exec.hold_mark.delete(hist_release_mark[i]);
      hist_release_mark.delete(i);
      hist_release_at.delete(i);
    end

    // Look at every ready read in its first AR cycle for an earlier owner of its register
    for (int s = 0; s < DEC_WIDTH; s++) begin
      spk_tb_uop u;
      u = ar_uop[s];
      if (u == null || u.rn2_last + 1 != cycle) continue;
      foreach (u.prod[i]) begin
        spk_tb_uop p;
        int key;
        p = u.prod[i];
        if (p == null || p.reset_state || hist_age(u, p) < 0 || p.ptag.rclass == RC_NONE) continue;
        key = hist_key(p.ptag);
        hist_reuse_reads++;
        for (int k = 0; k < HIST_KEEP; k++) begin
          longint gap;
          if (hist_tag_owner[key][k] == null || hist_tag_owner[key][k] == p) continue;
          gap = cycle - hist_tag_cycle[key][k];
          if (hist_tag_cycle[key][k] > p.result_cycle) continue;
          if (gap <= 16) hist_reuse_near++;
          if (hist_reuse_min < 0 || gap < hist_reuse_min) hist_reuse_min = gap;
          break;
        end
      end
    end

    // Count restores that meet a ready reader of a recent result in AR or in RR
    if (vif.probe_restore_rs.valid && hist_restore_mark != 0)
      for (int s = 0; s < DEC_WIDTH; s++) begin
        spk_tb_uop in_ar;
        spk_tb_uop in_rr;
        in_ar = ar_uop[s];
        in_rr = vif.probe_group_rr[s].valid ? uop_of_ftag(vif.probe_group_rr[s].ftag) : null;
        foreach (marked[i])
        if (marked[i].mark == hist_restore_mark && marked[i].has_result) begin
          longint age;
          if (hist_source_of(in_ar, marked[i])) begin
            age = hist_age(in_ar, marked[i]);
            if (age >= 1 && age <= HIST_DEPTH) hist_restore_ar++;
          end
          if (hist_source_of(in_rr, marked[i])) begin
            age = hist_age(in_rr, marked[i]);
            if (age >= 1 && age <= HIST_DEPTH) hist_restore_rr++;
          end
        end
      end
  endfunction

  function void hist_start(string what);
    log.note(what);
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    corner_on = 1;
    hist_reuse_min = -1;
    foreach (hist_tag_owner[t, k]) begin
      hist_tag_owner[t][k] = null;
      hist_tag_cycle[t][k] = -1;
    end
  endfunction

  //--------------------------------------------------------------------------
  // History forwarding
  //--------------------------------------------------------------------------

  // Fill IA and IB with ALU micro-ops that cannot issue, so that the next integer micro-op
  // waits in DS. A load or FP micro-op writes x5 or f5 ahead of it, and its reader follows
  // one group behind, so the reader sits in RR while DS is held. The gap after the producer
  // sweeps the age of the result at the reader's AR
  task test_hist_ds_hold();
    localparam int ROUNDS = 24;
    localparam int FILL = 64;
    int hits;
    int ready_rounds;
    longint longest;
    hist_start("hist_ds_hold: a reader of a recent result held in RR behind a full DS");
    hits = 0;
    ready_rounds = 0;
    longest = 0;
    hist_cycles(80);

    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop producer;
      spk_tb_uop reader;
      bit fp;
      int gap;
      int hold;
      int fill_mark;
      int prod_mark;
      int stop_mark;
      int read_mark;
      longint age;
      longint held;
      fp = r % 2 != 0;
      gap = 4 + (r / 2) % 12;
      hold = 8 + r % 4;
      fill_mark = 3000 + r;
      prod_mark = 3100 + r;
      stop_mark = 3200 + r;
      read_mark = 3300 + r;

      // Fill IA and IB
      exec.block_ports = INT_ALU_PORTS;
      for (int n = 0; n < FILL; n++) begin
        it = item(UC_ALU, xr(2), xr(3), xr(0), fill_mark);
        it.end_group = n % 6 == 5 || n == FILL - 1;
        stream.script.push_back(it);
      end
      hist_wait_queued(fill_mark, FILL, 400);

      // Producer, the micro-op that stops DS, then the reader
      it = fp ? item(UC_FPU, fr(1), fr(2), fr(5), prod_mark) :
          item(UC_LOAD, xr(2), none(), xr(5), prod_mark);
      it.end_group = 1;
      it.gap_after = gap;
      stream.script.push_back(it);
      it = item(UC_ALU, xr(2), xr(3), xr(0), stop_mark);
      it.end_group = 1;
      stream.script.push_back(it);
      it = fp ? item(UC_FPU, fr(5), fr(1), fr(6), read_mark) :
          item(UC_ALU, xr(5), xr(3), xr(6), read_mark);
      it.end_group = 1;
      stream.script.push_back(it);

      // Hold DS while the reader sits in RR
      for (int waited = 0; waited < 300 && !aborted; waited++) begin
        reader = hist_find(read_mark);
        if (reader != null && reader.rr_first >= 0) break;
        hist_tick();
      end
      hist_cycles(hold);
      exec.block_ports = '0;
      hist_settle(read_mark, 2000);
      if (aborted) break;

      // Judge the round
      producer = hist_find(prod_mark);
      reader = hist_find(read_mark);
      if (reader == null || producer == null || reader.rr_first < 0) begin
        log.fail($sformatf("round %0d: the reader never reached RR", r));
        continue;
      end
      age = hist_age(reader, producer);
      held = reader.rr_last - reader.rr_first + 1;
      if (age > 0) ready_rounds++;
      if (age >= 1 && age <= HIST_DEPTH && held > HIST_DEPTH + 1) hits++;
      if (held > longest) longest = held;
      log.note($sformatf(
               "round %0d (%s, gap %0d): result on its bus at %0d, reader in AR at %0d (%s), in RR for %0d cycles",
               r,
               fp ? string'("FP") : string'("integer"),
               gap,
               producer.result_cycle,
               reader.rn2_last + 1,
               age < 0 ? string'("not ready at rename") : $sformatf("age %0d", age),
               held
               ));
    end
    exec.block_ports = '0;
    drain(4000);
    $display(
        "RESULT hist_ds_hold: %0d of %0d rounds read a result at most %0d cycles old and held RR over %0d cycles, %0d ready at rename, longest hold %0d",
        hits, ROUNDS, HIST_DEPTH, HIST_DEPTH + 1, ready_rounds, longest);
    need(longint'(hits), "reader of a result within the history depth held in RR past it");
  endtask

  // A delayed branch mispredicts behind a wrong path that rewrites x5 to x8, and the correct
  // path rewrites and reads them at once, so that freed registers are taken again soon after
  // their last result. Single-cycle writers of the same registers run on both paths
  task test_hist_realloc();
    localparam int ROUNDS = 40;
    hist_start("hist_realloc: registers freed by restores and retire, taken again and read at once");
    hist_cycles(80);

    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item branch;
      int delay;
      delay = 2 + r % 6;

      // Delay the branch by a chain, so that the wrong path writes back before the restore
      for (int n = 0; n < delay; n++) stream.script.push_back(item(UC_ALU, xr(23), none(), xr(23), 0));
      branch = item(UC_BRANCH, xr(23), xr(2), none(), 3400 + r);
      branch.force_mp = 1;
      branch.end_group = 1;
      for (int n = 0; n < 24; n++) begin
        it = item(UC_ALU, xr(2 + n % 2), xr(3), xr(5 + n % 4), 0);
        it.end_group = n % 6 == 5;
        branch.wrong_path.push_back(it);
      end
      stream.script.push_back(branch);

      // Correct path: rewrite, then read after a gap that sweeps the age of the result
      for (int n = 0; n < 4; n++) begin
        it = item(UC_ALU, xr(2), xr(3 + n % 2), xr(5 + n), 0);
        it.end_group = n == 3;
        it.gap_after = n == 3 ? 4 + r % 5 : 0;
        stream.script.push_back(it);
      end
      for (int n = 0; n < 4; n++) stream.script.push_back(item(UC_ALU, xr(5 + n), xr(8 - n), xr(9 + n), 0));
      for (int n = 0; n < 12; n++) begin
        it = item(UC_ALU, xr(5 + n % 4), xr(3), xr(5 + (n + 1) % 4), n == 11 ? 3500 + r : 0);
        it.end_group = n % 3 == 2;
        it.gap_after = n % 3 == 2 ? r % 3 : 0;
        stream.script.push_back(it);
      end
      hist_settle(3500 + r, 2000);
      if (r % 10 == 9)
        log.note($sformatf(
                 "round %0d: %0d ready reads, %0d met another owner's result within 16 cycles, closest %0d",
                 r,
                 hist_reuse_reads,
                 hist_reuse_near,
                 hist_reuse_min
                 ));
    end
    drain(4000);
    $display(
        "RESULT hist_realloc: %0d ready reads at AR, %0d of them on a register with another owner's result within 16 cycles before AR, closest %0d cycles",
        hist_reuse_reads, hist_reuse_near, hist_reuse_min);
    need(hist_reuse_near, "ready read of a register whose previous owner wrote it within 16 cycles");
  endtask

  // A held divide writes x5, its reader and a rewrite of x5 share the next group, and the
  // divide is released as that group reaches RN1, RN2 or RR. Once the rewrite is renamed no
  // map names the divide's register, so its write is filtered while the reader still needs it
  task test_hist_filtered();
    localparam int ROUNDS = 24;
    string stages[3] = '{"RN1", "AR", "RR"};
    int filtered;
    int filtered_ready;
    hist_start("hist_filtered: a filtered write read by a micro-op between rename and dispatch");
    filtered = 0;
    filtered_ready = 0;
    hist_cycles(80);

    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop producer;
      spk_tb_uop reader;
      bit fp;
      fp = r % 2 != 0;
      hold_producer = 3600 + r;
      hold_consumer = 3700 + r;
      hold_stage = stages[(r / 2) % 3];
      hold_release_cycle = -1;
      exec.hold_mark[hold_producer] = 1;

      // Divide, then the reader and the rewrite in one group
      it = fp ? item(UC_FDIV, fr(1), fr(2), fr(5), hold_producer) :
          item(UC_DIV, xr(3), xr(4), xr(5), hold_producer);
      it.end_group = 1;
      it.gap_after = 30;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(3), none(), xr(7), 0));
      stream.script.push_back(fp ? item(UC_FPU, fr(5), fr(1), fr(6), hold_consumer) :
                                   item(UC_ALU, xr(5), xr(3), xr(6), hold_consumer));
      it = fp ? item(UC_FPU, fr(1), fr(2), fr(5), 0) : item(UC_ALU, xr(4), xr(3), xr(5), 0);
      it.end_group = 1;
      stream.script.push_back(it);

      for (int waited = 0; waited < 400 && !aborted && hold_release_cycle < 0; waited++)
        hist_tick();
      if (hold_release_cycle < 0) begin
        log.fail($sformatf("round %0d: the reader never reached %s", r, hold_stage));
        exec.hold_mark.delete(hold_producer);
      end
      hist_settle(hold_consumer, 2000);
      if (aborted) break;

      producer = hist_find(hold_producer);
      reader = hist_find(hold_consumer);
      if (producer == null || reader == null || !hist_kept.exists(producer.kseq)) begin
        log.fail($sformatf("round %0d: no result of the divide in WB", r));
        continue;
      end
      if (!hist_kept[producer.kseq]) filtered++;
      if (!hist_kept[producer.kseq] && hist_age(reader, producer) > 0) filtered_ready++;
      log.note($sformatf(
               "round %0d (%s, %s): divide result at %0d %s, reader in RN2 at %0d, AR at %0d, RR %0d to %0d, issued at %0d",
               r,
               fp ? string'("FP") : string'("integer"),
               hold_stage,
               producer.result_cycle,
               hist_kept[producer.kseq] ? string'("kept") : string'("filtered"),
               reader.rn2_cycle,
               reader.rn2_last + 1,
               reader.rr_first,
               reader.rr_last,
               reader.issue_cycle
               ));
    end
    hold_producer = 0;
    drain(4000);
    $display(
        "RESULT hist_filtered: %0d of %0d divide results filtered while their reader was between rename and dispatch, %0d of them read as ready at rename",
        filtered, ROUNDS, filtered_ready);
    need(longint'(filtered), "filtered write with its reader between rename and dispatch");
  endtask

  // A held divide writes x5 and feeds a mispredicting branch. A held FP divide writes f9 and a
  // missing load x10, and the two are released a swept number of cycles after the divide. After
  // a pause the wrong path reads f9 and x5 in every group, so the restore meets readers of
  // recent results in AR and RR, and the first correct-path micro-op reads x10
  task test_hist_restore();
    localparam int ROUNDS = 24;
    int reads;
    hist_start("hist_restore: restores while readers of recent results are in AR and RR");
    reads = 0;
    hist_cycles(80);

    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_item branch;
      spk_tb_uop reader;
      spk_tb_uop writer;
      int base;
      int early;
      int last;
      longint released;
      longint resolved;
      longint age;
      base = 3800 + 10 * r;
      early = r % 4;
      last = 2 + (r / 4) % 6;
      hist_restore_mark = base + 1;
      exec.hold_mark[base] = 1;
      exec.hold_mark[base+1] = 1;
      exec.hold_mark[base+2] = 1;
      exec.miss_mark[base+2] = 1;

      // Producers, then the branch on the divide
      stream.script.push_back(item(UC_DIV, xr(3), xr(4), xr(5), base));
      stream.script.push_back(item(UC_FDIV, fr(1), fr(2), fr(9), base + 1));
      it = item(UC_LOAD, xr(2), none(), xr(10), base + 2);
      it.end_group = 1;
      stream.script.push_back(it);
      branch = item(UC_BRANCH, xr(5), xr(2), none(), base + 3);
      branch.force_mp = 1;
      branch.end_group = 1;
      it = item(UC_ALU, xr(2), xr(3), xr(11), 0);
      it.end_group = 1;
      it.gap_after = 22;
      branch.wrong_path.push_back(it);
      for (int n = 0; n < 60; n++) begin
        it = n % 2 == 0 ? item(UC_FPU, fr(9), fr(1), fr(11 + n % 4), 0) :
            item(UC_ALU, xr(5), xr(3), xr(11 + n % 4), 0);
        it.end_group = n % 3 == 2;
        branch.wrong_path.push_back(it);
      end
      stream.script.push_back(branch);
      it = item(UC_ALU, xr(10), xr(3), xr(6), base + 4);
      it.end_group = 1;
      stream.script.push_back(it);

      // Let the wrong path fill rename, then release the producers
      hist_cycles(30);
      released = cycle;
      for (int d = 0; d < 3; d++) begin
        hist_release_mark.push_back(base + d);
        hist_release_at.push_back(cycle + longint'(d == 0 ? 0 : d == 1 ? early : last));
      end
      resolved = -1;
      for (int waited = 0; waited < 300 && !aborted && resolved < 0; waited++) begin
        hist_tick();
        foreach (exec.mp_now[i]) if (exec.mp_now[i].mark == base + 3) resolved = cycle;
      end
      if (resolved < 0) log.fail($sformatf("round %0d: the branch never resolved", r));
      hist_settle(base + 4, 2000);
      exec.miss_mark.delete(base + 2);
      if (aborted) break;

      reader = hist_find(base + 4);
      writer = hist_find(base + 2);
      age = hist_age(reader, writer);
      if (age >= 1 && age <= HIST_DEPTH) reads++;
      log.note($sformatf(
               "round %0d: released at %0d, f9 %0d and x10 %0d later, resolved at %0d, correct-path reader in AR at %0d, x10 %s; restores met %0d readers in AR and %0d in RR so far",
               r,
               released,
               early,
               last,
               resolved,
               reader == null ? -1 : reader.rn2_last + 1,
               age < 0 ? string'("not ready at rename") : $sformatf("%0d cycles old", age),
               hist_restore_ar,
               hist_restore_rr
               ));
    end
    hist_restore_mark = 0;
    drain(4000);
    $display(
        "RESULT hist_restore: restores with a ready reader of a result at most %0d cycles old in AR %0d, in RR %0d; correct-path reads of such a result %0d",
        HIST_DEPTH, hist_restore_ar, hist_restore_rr, reads);
    need(hist_restore_ar, "restore with a ready reader of a recent result in AR");
    need(hist_restore_rr, "restore with a ready reader of a recent result in RR");
    need(longint'(reads), "correct-path read of a result within the history depth after a restore");
  endtask

  // The first and last slots of a group read x5 shortly after its producer wrote it, and the
  // four slots between read three registers of one bank two at a time, so that each holds the
  // younger ones in AR for a cycle. The last slot leaves AR when the result is older than the
  // history and must read it from its bank
  task test_hist_mixed();
    localparam int ROUNDS = 24;
    int regs[3];
    int mixed;
    int first_bank;
    int last_bank;
    hist_start("hist_mixed: one register read from a recent result by one slot and from a bank by another");
    mixed = 0;
    first_bank = 0;
    last_bank = 0;
    hist_cycles(120);
    if (!hist_bank_regs(regs)) begin
      log.fail("no three retired registers share a bank after the prologue");
      return;
    end
    log.note($sformatf("x%0d, x%0d and x%0d share a bank", regs[0], regs[1], regs[2]));

    for (int r = 0; r < ROUNDS && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop producer;
      spk_tb_uop first;
      spk_tb_uop last;
      longint first_age;
      longint last_age;
      it = item(UC_ALU, xr(2), xr(4), xr(5), 3900 + r);
      it.end_group = 1;
      it.gap_after = 3 + r % 8;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(5), none(), xr(20), 4000 + r));
      for (int n = 0; n < 4; n++)
      stream.script.push_back(item(UC_ALU, xr(regs[0]), xr(regs[1 + n % 2]), xr(21 + n), 0));
      it = item(UC_ALU, xr(5), none(), xr(25), 4100 + r);
      it.end_group = 1;
      stream.script.push_back(it);
      hist_settle(4100 + r, 2000);
      if (aborted) break;

      producer = hist_find(3900 + r);
      first = hist_find(4000 + r);
      last = hist_find(4100 + r);
      if (producer == null || first == null || last == null || last.rr_first < 0) continue;
      first_age = hist_age(first, producer);
      last_age = last_age_of(last, producer);
      if (first_age >= 1 && first_age <= HIST_DEPTH && last_age > HIST_DEPTH) mixed++;
      log.note($sformatf(
               "round %0d: x5 written at %0d, first reader leaves AR at %0d (%0d cycles old), last at %0d (%0d cycles old)",
               r,
               producer.result_cycle,
               first.rr_first - 1,
               first_age,
               last.rr_first - 1,
               last_age
               ));
    end
    drain(4000);
    $display(
        "RESULT hist_mixed: %0d of %0d groups read x5 at most %0d cycles old in their first slot and older in their last",
        mixed, ROUNDS, HIST_DEPTH);
    need(longint'(mixed), "group reading one register from a recent result and from its bank");
  endtask

  // Three registers of one bank among x6 to x19, which the test never writes
  function bit hist_bank_regs(output int regs[3]);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int n;
      n = 0;
      for (int x = 6; x < 20 && n < 3; x++) begin
        spk_tb_uop a;
        a = model.arch[x];
        if (model.writers[x].size() != 0 || a.reset_state || !a.issued) continue;
        if (preg_bank(a.ptag.idx) == BANK_W'(bank)) begin
          regs[n] = x;
          n++;
        end
      end
      if (n == 3) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Age of a ready source in the last AR cycle of its reader
  function longint last_age_of(spk_tb_uop reader, spk_tb_uop producer);
    if (hist_age(reader, producer) < 0 || reader.rr_first < 0) return -1;
    return reader.rr_first - 1 - producer.result_cycle;
  endfunction

  //--------------------------------------------------------------------------
  // Divide-ready
  //--------------------------------------------------------------------------

  // Check that a divide waiting ready in IB (FP) is presented on I3 (F1) as soon as the
  // divide-ready input allows, while nothing else executes on that port
  function void div_follow_check(spk_tb_uop divides[$], int port, output int prompt,
                                 output int late);
    prompt = 0;
    late = 0;
    foreach (divides[i]) begin
      spk_tb_uop u;
      longint c;
      bit ready;
      u = divides[i];
      if (!u.issued) continue;
      for (c = u.iq_cycle + 4; c < u.issue_cycle; c++) begin
        bit busy;
        ready = pair_valid.exists(c - 3) && div_input.exists(c - 3) && div_input[c-3][port];
        busy = 0;
        foreach (divides[j])
        if (divides[j] != u && divides[j].issued && divides[j].issue_cycle < c &&
            divides[j].issue_cycle >= c - 2)
          busy = 1;
        if (!ready || busy || !pair_valid.exists(c) || pair_valid[c][port]) continue;
        late++;
        log.fail($sformatf(
                 "port %0d left %s waiting in cycle %0d with divide-ready high three cycles before and the port idle",
                 port,
                 u.name(),
                 c
                 ));
      end
      if (i > 0 && divides[i-1].has_result && u.issue_cycle == divides[i-1].result_cycle + 3)
        prompt++;
    end
  endfunction

  task div_tick();
    pair_tick();
    div_input[cycle] = vif.exe_spk_div_ready_is;
  endtask

  // Eight divides and eight FP divides, ready and back to back, in each of four rounds. Each
  // waits for the divider of its port, and must be presented three cycles after the divider
  // frees, because nothing else runs on I3 or F1 here
  task test_div_b2b();
    spk_tb_uop int_divides[$];
    spk_tb_uop fp_divides[$];
    int prompt[2];
    int late[2];
    log.note("div_b2b: back-to-back divides on I3 and F1 with one unpipelined divider each");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int i = 0; i < 80 && !aborted; i++) div_tick();

    for (int r = 0; r < 4 && !aborted; r++) begin
      for (int n = 0; n < 8; n++) begin
        spk_tb_item it;
        stream.script.push_back(item(UC_DIV, xr(2), xr(3 + n % 2), xr(20 + n % 4), 4200 + r));
        it = item(UC_FDIV, fr(1), fr(2 + n % 2), fr(20 + n % 4), 4210 + r);
        it.end_group = n % 2 == 1;
        stream.script.push_back(it);
      end
      for (int waited = 0; waited < 1500 && !aborted; waited++) begin
        if (count_issued(4200 + r) == 8 && count_issued(4210 + r) == 8) break;
        div_tick();
      end
      log.note($sformatf(
               "round %0d: %0d divides and %0d FP divides issued",
               r,
               count_issued(4200 + r),
               count_issued(4210 + r)
               ));
      if (count_issued(4200 + r) != 8 || count_issued(4210 + r) != 8)
        log.fail($sformatf("round %0d: divides left unissued", r));
    end
    for (int i = 0; i < 60 && !aborted; i++) div_tick();
    drain(4000);

    foreach (marked[i])
    if (marked[i].mark >= 4200 && marked[i].mark < 4210) int_divides.push_back(marked[i]);
    else if (marked[i].mark >= 4210 && marked[i].mark < 4220) fp_divides.push_back(marked[i]);
    int_divides.sort(x) with (x.issue_cycle);
    fp_divides.sort(x) with (x.issue_cycle);
    div_follow_check(int_divides, int'(PORT_I3), prompt[0], late[0]);
    div_follow_check(fp_divides, int'(PORT_F1), prompt[1], late[1]);
    $display(
        "RESULT div_b2b: %0d divides, %0d presented three cycles after the one before returned; %0d FP divides, %0d so; %0d presentations on a busy divider",
        int_divides.size(), prompt[0], fp_divides.size(), prompt[1], exec.div_clashes);
    need(longint'(prompt[0]), "divide presented three cycles after the previous result");
    need(longint'(prompt[1]), "FP divide presented three cycles after the previous result");
  endtask

  // Divide-ready is held low on I3 and F1 for 400 cycles while divides wait and ALU, multiply,
  // FP-to-integer and FP micro-ops keep both ports busy, then it toggles at random for 400
  // cycles. No divide may be presented three cycles after a low input
  task test_div_ready_low();
    int other_i3;
    int other_f1;
    int divides_low;
    longint low_start;
    longint low_end;
    log.note("div_ready_low: divide-ready held low for 400 cycles, then toggling");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int i = 0; i < 80 && !aborted; i++) div_tick();

    // Hold the inputs low with divides and other work queued
    exec.div_block_ports[PORT_I3] = 1'b1;
    exec.div_block_ports[PORT_F1] = 1'b1;
    low_start = cycle;
    for (int n = 0; n < 240; n++) begin
      spk_tb_item it;
      case (n % 10)
        0: it = item(UC_DIV, xr(2), xr(3), xr(20 + n % 4), 4300);
        5: it = item(UC_FDIV, fr(1), fr(2), fr(20 + n % 4), 4301);
        1, 6: it = item(UC_MUL, xr(2), xr(3), xr(10 + n % 4), 4302);
        2, 7: it = item(UC_F2I, fr(1), fr(2), xr(14 + n % 4), 4302);
        3, 8: it = item(UC_FPU, fr(1), fr(3), fr(10 + n % 4), 4303);
        default: it = item(UC_ALU, xr(3), xr(4), xr(18 + n % 2), 4302);
      endcase
      it.end_group = n % 6 == 5;
      if (n % 60 == 59) it.gap_after = 60;
      stream.script.push_back(it);
    end
    for (int i = 0; i < 400 && !aborted; i++) div_tick();
    low_end = cycle;

    // Toggle the inputs
    for (int i = 0; i < 400 && !aborted; i++) begin
      exec.div_block_ports[PORT_I3] = $urandom % 3 == 0;
      exec.div_block_ports[PORT_F1] = $urandom % 3 == 0;
      div_tick();
    end
    exec.div_block_ports = '0;
    for (int waited = 0; waited < 2000 && !aborted; waited++) begin
      if (count_issued(4300) == 24 && count_issued(4301) == 24) break;
      div_tick();
    end
    drain(4000);

    other_i3 = 0;
    other_f1 = 0;
    divides_low = 0;
    foreach (marked[i]) begin
      spk_tb_uop u;
      u = marked[i];
      if (!u.issued || u.issue_cycle <= low_start + 3 || u.issue_cycle > low_end) continue;
      if (u.mark == 4300 || u.mark == 4301) divides_low++;
      else if (u.port == int'(PORT_I3)) other_i3++;
      else if (u.port == int'(PORT_F1)) other_f1++;
    end
    if (divides_low != 0)
      log.fail($sformatf("%0d divides issued while divide-ready was held low", divides_low));
    $display(
        "RESULT div_ready_low: with divide-ready low, I3 presented %0d and F1 %0d other micro-ops and %0d divides; %0d of 24 divides and %0d of 24 FP divides issued in all",
        other_i3, other_f1, divides_low, count_issued(4300), count_issued(4301));
    if (count_issued(4300) != 24 || count_issued(4301) != 24) log.fail("divides left unissued");
    need(longint'(other_i3), "micro-op on I3 while divide-ready was low");
    need(longint'(other_f1), "micro-op on F1 while divide-ready was low");
  endtask
