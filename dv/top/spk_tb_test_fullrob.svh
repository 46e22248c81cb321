// Mispredict of the youngest micro-op of a full ROB

  // Heads of full_rob_flush, by how each is kept from completing until the flush
  localparam int FULL_LOAD = 0;
  localparam int FULL_STORE = 1;
  localparam int FULL_SYS = 2;
  localparam int FULL_DIV_WAIT = 3;
  localparam int FULL_FPU = 4;
  localparam int FULL_DIV_RESTORE = 5;
  localparam int FULL_DIV_FLUSH = 6;
  localparam int FULL_KINDS = 7;

  // Cycle bounds of one case, from the start of the script to the branch on its port, from the
  // flush to the head on its port, and from the flush to the commit of the correct path
  localparam int FULL_BRANCH_LIMIT = 400;
  localparam int FULL_HEAD_LIMIT = 24;
  localparam int FULL_DONE_LIMIT = 200;

  // Micro-ops between the prologue and the head, so that the head falls on a different ROB
  // index in each case, the first and the last index of either wrap among them
  function int full_lead(int index);
    case (index)
      0, 7:    return 161;
      1, 8:    return 0;
      2:       return 160;
      3:       return 100;
      4:       return 384;
      5:       return 5;
      6:       return 80;
      9:       return 120;
      10:      return 61;
      11:      return 200;
      12:      return 385;
      default: return 140;
    endcase
  endfunction

  function string full_head_name(int kind);
    case (kind)
      FULL_LOAD:        return "UC_LOAD held by L0 and L1";
      FULL_STORE:       return "UC_STORE held by S0";
      FULL_SYS:         return "UC_SYS held by I0";
      FULL_DIV_WAIT:    return "UC_DIV held by divide-ready";
      FULL_FPU:         return "UC_FPU held by F0 and F1";
      FULL_DIV_RESTORE: return "UC_DIV issued, result in the restore cycle";
      default:          return "UC_DIV issued, result in the flush cycle";
    endcase
  endfunction

  function void configure_full_rob();
    k.allow_mp = 1;
    k.load_miss_pm = 0;

    // The UC_SYS head flushes its younger micro-ops when it retires
    k.w_sys = 1;
  endfunction

  function rob_id_t rob_of_linear(int linear);
    rob_id_t r;
    linear = linear % (2 * ROB_ENTRIES);
    r.wrap = linear >= ROB_ENTRIES;
    r.idx = ROB_W'(linear % ROB_ENTRIES);
    return r;
  endfunction

  function int squashes_of(int mark);
    int n;
    n = 0;
    foreach (marked[i]) if (marked[i].mark == mark && marked[i].squashed) n++;
    return n;
  endfunction

  // Check the flushes of one case against the model. The mispredict of the youngest micro-op
  // flushes nothing older than the micro-op after it. A UC_SYS head adds its serializing flush
  // of every younger micro-op and the second mispredict of the refetched branch.
  function string full_flush_errors(int kind, int first_flush, longint flush_cycle,
                                    spk_tb_uop head, spk_tb_uop branch, int mark);
    int count;
    spk_tb_uop again;
    count = flush_cycle_log.size() - first_flush;
    if (count < 1) return "no flush";
    if (flush_cycle_log[first_flush] != flush_cycle ||
        flush_kind_log[first_flush] != RK_MISPREDICT ||
        flush_kseq_log[first_flush] != branch.kseq + 1)
      return $sformatf(
          "first flush %s at %0d from sequence %0d, expected RK_MISPREDICT at %0d from %0d",
          flush_kind_log[first_flush].name(), flush_cycle_log[first_flush],
          flush_kseq_log[first_flush], flush_cycle, branch.kseq + 1);
    if (kind != FULL_SYS) begin
      if (count != 1)
        return $sformatf("%0d flushes, expected the mispredict alone (second %s at %0d)", count,
                         flush_kind_log[first_flush+1].name(), flush_cycle_log[first_flush+1]);
      return "";
    end
    if (count != 3 || flush_kind_log[first_flush+1] != RK_SERIAL ||
        flush_kind_log[first_flush+2] != RK_MISPREDICT)
      return $sformatf("%0d flushes, expected RK_MISPREDICT, RK_SERIAL and RK_MISPREDICT", count);
    if (flush_kseq_log[first_flush+1] != head.kseq + 1)
      return $sformatf("serializing flush from sequence %0d, expected %0d after the UC_SYS",
                       flush_kseq_log[first_flush+1], head.kseq + 1);
    again = live_mark(mark + 2);
    if (again == null || again == branch || flush_kseq_log[first_flush+2] != again.kseq + 1)
      return $sformatf("second mispredict flush from sequence %0d, not from the refetched branch",
                       flush_kseq_log[first_flush+2]);
    return "";
  endfunction

  // Check the commits of one case. Every micro-op of the full ROB and of the correct path
  // commits once, and only behind a UC_SYS head are the first copies flushed.
  function string full_commit_errors(int kind, int entries, int mark, int expected_retired);
    int fillers;
    fillers = entries - 2;
    if (commits_of(mark) != 1) return $sformatf("head committed %0d times", commits_of(mark));
    if (commits_of(mark + 1) != fillers)
      return $sformatf("%0d of %0d fillers committed", commits_of(mark + 1), fillers);
    for (int m = 2; m <= 5; m++)
    if (commits_of(mark + m) != 1)
      return $sformatf("mark %0d committed %0d times, expected once", mark + m,
                       commits_of(mark + m));
    if (squashes_of(mark) != 0) return "the head was flushed";
    if (kind != FULL_SYS && (squashes_of(mark + 1) != 0 || squashes_of(mark + 2) != 0))
      return $sformatf("the mispredict flushed %0d fillers and %0d copies of the branch",
                       squashes_of(mark + 1), squashes_of(mark + 2));
    if (kind == FULL_SYS && (squashes_of(mark + 1) != fillers || squashes_of(mark + 2) != 1))
      return $sformatf("the serializing flush took %0d fillers and %0d branches, expected %0d and 1",
                       squashes_of(mark + 1), squashes_of(mark + 2), fillers);
    if (model.retired_count != longint'(expected_retired))
      return $sformatf("%0d micro-ops committed since reset, expected %0d", model.retired_count,
                       expected_retired);
    return "";
  endfunction

  // Run one case: a head that cannot complete, fillers up to the given count, and a branch that
  // mispredicts as the youngest micro-op. Returns 1 when every check holds.
  task full_case(int index, int kind, int entries, output bit passed);
    string label;
    string error;
    int lead;
    int mark;
    int first_flush;
    int waited;
    spk_tb_item it;
    spk_tb_uop head;
    spk_tb_uop branch;
    rob_id_t expected_flush;
    flush_t fl;
    longint t;
    longint rob_done;
    longint path_done;

    passed = 0;
    lead = full_lead(index);
    mark = 41000 + 100 * index;
    label = $sformatf("case %0d (%s, %0d in flight)", index, full_head_name(kind), entries);
    log.note($sformatf("full_rob_flush: %s", label));

    // Start from reset, with the prologue writing every register
    if (index > 0) reset_block(4);
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    marked.delete();
    first_flush = flush_cycle_log.size();

    // Retire the prologue and the lead, so that the head is the oldest micro-op
    for (int n = 0; n < lead; n++) begin
      it = item(UC_NOP, none(), none(), none(), 0);
      it.end_group = n == lead - 1;
      stream.script.push_back(it);
    end
    waited = 0;
    while (!aborted && waited < 600 &&
           (model.retired_count < longint'(PROLOGUE_LEN + lead) || model.kept.size() > 0)) begin
      tick();
      waited++;
    end
    if (model.retired_count != longint'(PROLOGUE_LEN + lead) || model.kept.size() > 0) begin
      log.fail($sformatf("%s: %0d of %0d micro-ops ahead of the head committed in %0d cycles",
                         label, model.retired_count, PROLOGUE_LEN + lead, waited));
      return;
    end

    // Hold the head off its port, or hold its result
    case (kind)
      FULL_LOAD:     exec.block_ports = 9'b0_0011_0000;
      FULL_STORE:    exec.block_ports = 9'b0_0100_0000;
      FULL_SYS:      exec.block_ports = 9'b0_0000_0001;
      FULL_DIV_WAIT: exec.div_block_ports = 9'b0_0000_1000;
      FULL_FPU:      exec.block_ports = 9'b1_1000_0000;
      default:       exec.hold_mark[mark] = 1;
    endcase
    run_cycles(4);

    // Fill the ROB behind the head, then offer the branch alone once every filler has issued
    case (kind)
      FULL_LOAD:  stream.script.push_back(item(UC_LOAD, xr(1), none(), xr(5), mark));
      FULL_STORE: stream.script.push_back(item(UC_STORE, xr(1), xr(3), none(), mark));
      FULL_SYS:   stream.script.push_back(item(UC_SYS, xr(1), none(), xr(5), mark));
      FULL_FPU:   stream.script.push_back(item(UC_FPU, fr(1), fr(2), fr(5), mark));
      default:    stream.script.push_back(item(UC_DIV, xr(1), xr(3), xr(5), mark));
    endcase
    for (int n = 0; n < entries - 2; n++) begin
      if (n % 2 == 0) it = item(UC_ALU, xr(2), none(), xr(9 + n % 8), mark + 1);
      else it = item(UC_NOP, none(), none(), none(), mark + 1);
      if (n == entries - 3) begin
        it.end_group = 1;
        it.gap_after = 6;
      end
      stream.script.push_back(it);
    end
    it = item(UC_BRANCH, xr(3), xr(4), none(), mark + 2);
    it.force_mp = 1;
    stream.script.push_back(it);

    // Read the head's destination on the correct path
    stream.script.push_back(item(UC_ALU, xr(5), xr(2), xr(6), mark + 3));
    stream.script.push_back(item(UC_FPU, fr(5), fr(1), fr(6), mark + 4));
    it = item(UC_BRANCH, xr(6), xr(2), none(), mark + 5);
    it.end_group = 1;
    stream.script.push_back(it);

    // Wait for the branch on its port (cycle t)
    branch = null;
    waited = 0;
    while (!aborted && waited < FULL_BRANCH_LIMIT && (branch == null || !branch.issued)) begin
      tick();
      waited++;
      branch = live_mark(mark + 2);
    end
    head = live_mark(mark);
    if (branch == null || !branch.issued || head == null) begin
      log.fail($sformatf("%s: the branch was not presented within %0d cycles (head %s)", label,
                         FULL_BRANCH_LIMIT, head == null ? string'("not renamed") : head.name()));
      return;
    end
    t = cycle;

    // Check the stimulus: a ROB of exactly the given count, with the head at its end unfinished
    if (model.index_of(head) != 0 || model.index_of(branch) + 1 != entries || head.completed ||
        head.issued != (kind inside {FULL_DIV_RESTORE, FULL_DIV_FLUSH}) ||
        head.issued && head.due > t ||
        !branch.mispredict || branch.bound) begin
      log.fail($sformatf(
               "%s: at the branch's issue in %0d the head %s is at %0d, the branch %s at %0d, head issued %0d completed %0d, branch bound %0d",
               label, t, head.name(), model.index_of(head), branch.name(),
               model.index_of(branch), head.issued, head.completed, branch.bound));
      return;
    end
    expected_flush = rob_of_linear(rob_linear(head.rob) + entries);
    if (entries == ROB_ENTRIES &&
        (expected_flush.idx != head.rob.idx || expected_flush.wrap == head.rob.wrap))
      log.fail($sformatf("%s: the model puts the id after a full ROB at %s, head %s", label,
                         rob_text(expected_flush), rob_text(head.rob)));
    log.note($sformatf("%s: %s presented at %0d with head %s, flush expected at %s", label,
                       branch.name(), t, rob_text(head.rob), rob_text(expected_flush)));

    // Let the divide's result come in the restore cycle or in the flush cycle
    if (kind == FULL_DIV_RESTORE) exec.hold_mark.delete(mark);
    tick();
    if (!vif.probe_restore_rs.valid || vif.probe_restore_rs.kind != RK_MISPREDICT ||
        vif.probe_restore_rs.flush_rob != expected_flush)
      log.fail($sformatf("%s: restore at %0d is valid %0d kind %s from %s, expected RK_MISPREDICT from %s",
                         label, cycle, vif.probe_restore_rs.valid,
                         vif.probe_restore_rs.kind.name(),
                         rob_text(vif.probe_restore_rs.flush_rob), rob_text(expected_flush)));
    if (kind == FULL_DIV_FLUSH) exec.hold_mark.delete(mark);

    // Raise every ready input from the flush cycle on
    exec.block_ports = '0;
    exec.div_block_ports = '0;
    tick();
    fl = vif.spk_fe_flush_rs;
    if (!fl.valid || fl.kind != RK_MISPREDICT || fl.rob != expected_flush) begin
      log.fail($sformatf("%s: flush at %0d is valid %0d kind %s at %s, expected RK_MISPREDICT at %s (head %s)",
                         label, cycle, fl.valid, fl.kind.name(), rob_text(fl.rob),
                         rob_text(expected_flush), rob_text(head.rob)));
      return;
    end

    // Run until the correct path commits
    rob_done = -1;
    path_done = -1;
    waited = 0;
    while (!aborted && waited < FULL_DONE_LIMIT && path_done < 0) begin
      tick();
      waited++;
      if (rob_done < 0 && commits_of(mark + 2) > 0) rob_done = cycle;
      if (mark_retired(mark + 5)) path_done = cycle;
    end

    // Check the head on its port, or its result taken
    error = "";
    if (kind inside {FULL_DIV_RESTORE, FULL_DIV_FLUSH}) begin
      if (head.result_cycle != t + (kind == FULL_DIV_RESTORE ? 1 : 2))
        error = $sformatf("the divide's result came at %0d, expected %0d", head.result_cycle,
                          t + (kind == FULL_DIV_RESTORE ? 1 : 2));
      else if (!head.retired)
        error = $sformatf("the divide's result, presented at %0d, was never taken",
                          head.result_cycle);
    end else if (!head.issued || head.issue_cycle > t + 2 + FULL_HEAD_LIMIT)
      error = $sformatf("the head was %s, expected on its port by %0d with every ready high from %0d",
                        head.issued ? $sformatf("presented at %0d", head.issue_cycle) :
                        string'("never presented"), t + 2 + FULL_HEAD_LIMIT, t + 2);
    else if (head.issue_cycle <= t + 1)
      error = $sformatf("the head was presented at %0d, while its port was held", head.issue_cycle);

    // Check progress, flushes and commits
    if (error == "" && path_done < 0)
      error = $sformatf("the correct path did not commit within %0d cycles of the flush",
                        FULL_DONE_LIMIT);
    if (error == "") error = full_flush_errors(kind, first_flush, t + 2, head, branch, mark);
    if (error == "")
      error = full_commit_errors(kind, entries, mark, PROLOGUE_LEN + lead + entries + 3);
    if (error != "") begin
      log.fail($sformatf(
               "%s: %s (flush at %0d, %0d micro-ops committed after it, %0d in flight)",
               label, error, t + 2,
               model.retired_count - longint'(PROLOGUE_LEN + lead), model.kept.size()));
      return;
    end
    drain(500);
    passed = !aborted;
    $display("RESULT full_rob_flush %s: head %s, flush at %0d names %s, head %s %0d, full ROB committed by %0d, correct path by %0d",
             label, rob_text(head.rob), t + 2, rob_text(fl.rob),
             head.issue_cycle > t ? string'("presented at") : string'("result at"),
             head.issue_cycle > t ? head.issue_cycle : head.result_cycle, rob_done, path_done);
  endtask

  // Every head kind with a full ROB, then with one entry free
  task test_full_rob_flush();
    int passed;
    int index;
    bit case_passed;
    passed = 0;
    index = 0;
    log.note("full_rob_flush: a mispredict of the youngest micro-op of a full ROB");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int kind = 0; kind < FULL_KINDS && !aborted; kind++)
    for (int entries = ROB_ENTRIES; entries >= ROB_ENTRIES - 1 && !aborted; entries--) begin
      full_case(index, kind, entries, case_passed);
      if (case_passed) passed++;
      index++;
    end

    // Recover the block from a case that hung
    if (passed != index && !aborted) reset_block(4);
    drain(500);
    $display("RESULT full_rob_flush: %0d of %0d cases passed", passed, 2 * FULL_KINDS);
    if (passed != 2 * FULL_KINDS)
      log.fail($sformatf("%0d of %0d cases passed", passed, 2 * FULL_KINDS));
  endtask
