  // Event counter tests, included in the body of spk_tb_env

  function void perf_configure();
    case (k.test)
      "perf_counters": begin
        k.cycles = 20000;
        k.full_width = 0;
        k.gap_pct = 5;
        k.sp_pct = 0;
        k.mp_pm = 150;
        k.wp_mp_pm = 250;
        k.w_sys = 3;
        k.port_bp_pct = 10;
        k.commit_bp_pct = 15;
        k.credit_hold_pct = 20;
        k.throwaway = 1;
        k.replay_pm = 60;
        k.precise_pct = 20;
        k.dec_fault_pm = 3;
        k.exec_fault_pm = 6;
        k.irq_gap = 600;
        replay_on = 1;
        exc_on = 1;
        irq_on = 1;
        perf.random_pct = 30;
        perf.event_pct = 25;
        k.idiom_pm = IDIOM_PM;
      end
      "perf_bound_lsq": k.load_miss_pm = 0;
      "perf_move": begin
        k.cycles = 4000;
        k.full_width = 0;
        k.mp_pm = 100;
        perf.random_pct = 30;
        perf.event_pct = 25;
        k.idiom_pm = IDIOM_PM;
      end
      "perf_reset": begin
        k.cycles = 2000;
        k.full_width = 0;
        k.mp_pm = 100;
        k.port_bp_pct = 5;
        k.commit_bp_pct = 5;
        perf.random_pct = 30;
        perf.event_pct = 25;
        k.idiom_pm = IDIOM_PM;
      end
      default: ;
    endcase
  endfunction

  // Read one register through the port and wait for its response
  task perf_read(int addr, output longint unsigned data);
    int tag;
    int waited;
    tag = perf.read(addr);
    waited = 0;
    while (!perf.done(tag) && waited < 100) begin
      tick();
      waited++;
    end
    if (!perf.result.exists(tag)) begin
      log.fail($sformatf("perf: read of %s got no response", spk_tb_perf::addr_name(addr)));
      data = 0;
    end else data = perf.result[tag];
  endtask

  // Wait until every queued access has had its response
  task perf_settle();
    int waited;
    waited = 0;
    while (!perf.idle() && waited < 100) begin
      tick();
      waited++;
    end
    if (!perf.idle()) log.fail("perf: accesses still waiting after 100 cycles");
  endtask

  // Check one response against a value worked out from the interface guide
  function void perf_expect(int tag, longint unsigned expected, string what);
    if (!perf.result.exists(tag)) log.fail($sformatf("perf: %s got no response", what));
    else if (perf.result[tag] != expected)
      log.fail($sformatf("perf: %s returned %0d, expected %0d", what, perf.result[tag], expected));
    else log.note($sformatf("perf: %s returned %0d", what, expected));
  endfunction

  //--------------------------------------------------------------------------
  // Measurement window of rand_stream
  //--------------------------------------------------------------------------

  // Clear every counter in the first cycle of the window
  function void perf_window_open();
    void'(perf.write(PERF_CTRL, 64'(1) << PERF_CLEAR));
  endfunction

  // Freeze every counter from the first cycle after the window
  function void perf_window_close();
    void'(perf.write(PERF_CTRL, 64'(1) << PERF_FREEZE));
  endfunction

  // Read the window's counters and print the figures that they give
  task perf_window_report();
    longint unsigned count[PERF_COUNTERS];
    int used[$];
    used = '{PC_CYCLES, PC_UOPS_RENAMED, PC_UOPS_RETIRED, PC_BANK_CONFLICT, PC_DST_WRITES,
             PC_FILTERED_WRITES, PC_STALL_RN2_HELD, PC_STALL_ROB, PC_STALL_PREG, PC_STALL_CKPT,
             PC_STALL_LSQ, PC_STALL_SERIAL};
    log.note("perf: reading the window's counters through the register port");
    foreach (count[i]) count[i] = 0;
    foreach (used[i]) perf_read(spk_tb_perf::counter_addr(used[i]), count[used[i]]);

    // Compare with the figures that the testbench counted itself over the same cycles
    if (count[PC_CYCLES] != longint'(m_cycles))
      log.fail($sformatf("perf: CYCLES %0d, the window has %0d cycles", count[PC_CYCLES], m_cycles));
    if (count[PC_BANK_CONFLICT] != longint'(m_conflict))
      log.fail($sformatf(
               "perf: BANK_CONFLICT %0d, the testbench counted %0d", count[PC_BANK_CONFLICT], m_conflict
               ));
    if (count[PC_DST_WRITES] != longint'(m_writes))
      log.fail($sformatf(
               "perf: DST_WRITES %0d, the testbench counted %0d", count[PC_DST_WRITES], m_writes));
    if (count[PC_FILTERED_WRITES] != longint'(m_filtered))
      log.fail($sformatf(
               "perf: FILTERED_WRITES %0d, the testbench counted %0d",
               count[PC_FILTERED_WRITES],
               m_filtered
               ));
    if (count[PC_CYCLES] == 0) begin
      log.fail("perf: the window counted no cycle");
      return;
    end

    $display("RESULT counters: micro-ops per cycle renamed %0.3f, retired %0.3f over %0d cycles",
             real'(count[PC_UOPS_RENAMED]) / real'(count[PC_CYCLES]),
             real'(count[PC_UOPS_RETIRED]) / real'(count[PC_CYCLES]), count[PC_CYCLES]);
    $display("RESULT counters: bank-conflict stall rate %0.3f%% of rename cycles",
             100.0 * real'(count[PC_BANK_CONFLICT]) / real'(count[PC_CYCLES]));
    $display("RESULT counters: filtered writes %0.2f%% of %0d writes with a destination",
             count[PC_DST_WRITES] > 0 ?
             100.0 * real'(count[PC_FILTERED_WRITES]) / real'(count[PC_DST_WRITES]) : 0.0,
             count[PC_DST_WRITES]);
    $display("RESULT counters: lost rename cycles, RN2 held %0d, ROB %0d, registers %0d, checkpoints %0d, LQ or SQ credits %0d, UC_SYS waiting %0d",
             count[PC_STALL_RN2_HELD], count[PC_STALL_ROB], count[PC_STALL_PREG],
             count[PC_STALL_CKPT], count[PC_STALL_LSQ], count[PC_STALL_SERIAL]);
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // Accesses whose outcome is worked out by hand from the interface guide
  task perf_directed();
    int t[$];
    int random_pct;
    int event_pct;
    log.note("perf: preset, freeze and clear with known outcomes");
    random_pct = perf.random_pct;
    event_pct = perf.event_pct;
    perf.random_pct = 0;
    perf.event_pct = 0;
    if (perf.freeze) void'(perf.write(PERF_CTRL, 64'd0));
    perf_settle();

    // A write of v followed by a read in the next cycle returns v plus one cycle
    t.push_back(perf.write(spk_tb_perf::counter_addr(PC_CYCLES), 64'd1000));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));

    // Freeze in the third cycle, so the count stops at v plus two
    t.push_back(perf.write(PERF_CTRL, 64'(1) << PERF_FREEZE));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));
    t.push_back(perf.read(PERF_CTRL));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));

    // A write while frozen holds its value
    t.push_back(perf.write(spk_tb_perf::counter_addr(PC_CYCLES), 64'hffff_ffff_ffff_fffe));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));

    // Unfreeze and let the count wrap past bit 63
    t.push_back(perf.write(PERF_CTRL, 64'd0));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));

    // Clear and freeze in one write, then the control bits and an unmapped register
    t.push_back(perf.write(PERF_CTRL, 64'h3));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));
    t.push_back(perf.read(PERF_CTRL));
    t.push_back(perf.write('h40, 64'h1234));
    t.push_back(perf.read('h40));

    // Clear without freeze
    t.push_back(perf.write(PERF_CTRL, 64'h2));
    t.push_back(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));
    t.push_back(perf.read(PERF_CTRL));
    perf_settle();

    perf_expect(t[0], 0, "write of CYCLES");
    perf_expect(t[1], 1001, "read of CYCLES one cycle after a write of 1000");
    perf_expect(t[3], 1002, "read of CYCLES in the cycle after the freeze");
    perf_expect(t[4], 1, "read of CTRL while frozen");
    perf_expect(t[5], 1002, "read of CYCLES two cycles after the freeze");
    perf_expect(t[7], 64'hffff_ffff_ffff_fffe, "read of CYCLES after a write while frozen");
    perf_expect(t[9], 64'hffff_ffff_ffff_ffff, "read of CYCLES one cycle after unfreezing");
    perf_expect(t[10], 0, "read of CYCLES as it wraps");
    perf_expect(t[11], 1, "read of CYCLES one cycle after the wrap");
    perf_expect(t[13], 0, "read of CYCLES after clear and freeze");
    perf_expect(t[14], 1, "read of CTRL after clear and freeze (CLEAR reads as zero)");
    perf_expect(t[16], 0, "read of unmapped register 0x40 after a write");
    perf_expect(t[18], 1, "read of CYCLES one cycle after a clear");
    perf_expect(t[19], 0, "read of CTRL after a clear");
    perf.random_pct = random_pct;
    perf.event_pct  = event_pct;
  endtask

  // Read every counter, each compared with the testbench's count
  task perf_read_all();
    longint unsigned data;
    for (int i = 0; i < PERF_COUNTERS; i++) perf_read(spk_tb_perf::counter_addr(i), data);
    perf_read(PERF_CTRL, data);
  endtask

  // Fill the window with writers of one class behind a held divide until rename runs out of
  // registers of that class
  task perf_preg_stall(rclass_e rclass);
    longint start_count;
    int waited;
    start_count = longint'(perf.events_seen[PC_STALL_PREG]);
    log.note($sformatf("perf: %s writers behind a held divide", rclass.name()));
    stream.enabled = 1;
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    exec.hold_mark[70] = 1;
    if (rclass == RC_INT) stream.script.push_back(item(UC_DIV, xr(2), xr(2), xr(20), 70));
    else stream.script.push_back(item(UC_FDIV, fr(2), fr(2), fr(20), 70));
    for (int n = 0; n < 230; n++)
    if (rclass == RC_INT) stream.script.push_back(item(UC_ALU, xr(2), none(), xr(5 + n % 12), 0));
    else stream.script.push_back(item(UC_FPU, fr(2), none(), fr(5 + n % 12), 0));
    waited = 0;
    while (!aborted && waited < 2000 && perf.events_seen[PC_STALL_PREG] == start_count) begin
      tick();
      waited++;
    end
    log.note($sformatf(
             "perf: %0d lost rename cycles for registers after %0d cycles",
             perf.events_seen[PC_STALL_PREG] - start_count,
             waited
             ));
    run_cycles(20);
    exec.hold_mark.delete(70);
    drain(3000);
    stream.script.delete();
  endtask

  // Hold back every LQ and SQ credit under a run of loads and stores until rename runs out of
  // credits
  task perf_lsq_stall();
    longint start_count;
    int waited;
    int hold_pct;
    start_count = longint'(perf.events_seen[PC_STALL_LSQ]);
    log.note("perf: loads and stores with the LQ and SQ credits held back");
    hold_pct = k.credit_hold_pct;
    k.credit_hold_pct = 100;
    stream.enabled = 1;
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int n = 0; n < 240; n++)
    if (n % 3 == 2) stream.script.push_back(item(UC_STORE, xr(2), xr(3), none(), 0));
    else stream.script.push_back(item(UC_LOAD, xr(2), none(), xr(5 + n % 12), 0));
    waited = 0;
    while (!aborted && waited < 2000 && perf.events_seen[PC_STALL_LSQ] == start_count) begin
      tick();
      waited++;
    end
    log.note($sformatf(
             "perf: %0d lost rename cycles for LQ or SQ credits after %0d cycles",
             perf.events_seen[PC_STALL_LSQ] - start_count,
             waited
             ));
    run_cycles(20);
    k.credit_hold_pct = hold_pct;
    drain(3000);
    stream.script.delete();
  endtask

  // Queue groups of marked micro-ops. In each round the first group holds six that rename
  // completes as constants, and the second six marks that it must ignore
  function void perf_const_groups(int rounds, int last_mark);
    spk_tb_item it;
    for (int r = 0; r < rounds; r++) begin
      stream.script.push_back(const_write(RC_INT, 0, 5, 0));
      stream.script.push_back(const_write(RC_INT, 1, 6, 0));
      stream.script.push_back(const_write(RC_INT, 2, 7, 0));
      stream.script.push_back(const_write(RC_FP, 0, 5, 0));
      stream.script.push_back(const_write(RC_FP, 1, 6, 0));
      it = idiom(item(UC_ALU, xr(0), xr(0), xr(8), 0), ID_MOVE, 0);
      it.end_group = 1;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(5), xr(6), xr(10), 0));
      stream.script.push_back(idiom(item(UC_ALU, xr(2), none(), xr(0), 0), ID_CONST, 1));
      stream.script.push_back(idiom(item(UC_ALU, xr(2), none(), xr(11), 0), ID_CONST, 3));
      stream.script.push_back(idiom(item(UC_FPU, fr(2), none(), fr(7), 0), ID_CONST, 2));
      stream.script.push_back(idiom(item(UC_ALU, xr(7), none(), xr(12), 0), ID_MOVE, 0));
      it = idiom(item(UC_NOP, none(), none(), none(), 0), ID_CONST, 0);
      it.end_group = 1;
      stream.script.push_back(it);
    end
    it = item(UC_ALU, xr(5), xr(8), xr(13), last_mark);
    it.end_group = 1;
    stream.script.push_back(it);
  endfunction

  // Count constants under the random accesses, then read ELIM_CONST around a run whose count
  // is known from the script, with no branch and so no wrong path
  task perf_elim_const();
    localparam int ROUNDS = 4;
    int random_pct;
    int event_pct;
    longint start_count;
    longint unsigned first;
    longint unsigned last;
    log.note("perf: constant marks under random counter accesses");
    start_count = longint'(perf.events_seen[PC_ELIM_CONST]);
    stream.enabled = 1;
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    perf_const_groups(8, 71);
    wait_retired(71, 3000);
    log.note($sformatf("perf: %0d constants renamed",
                       perf.events_seen[PC_ELIM_CONST] - start_count));

    // Count a scripted run with no other access
    random_pct = perf.random_pct;
    event_pct = perf.event_pct;
    perf.random_pct = 0;
    perf.event_pct = 0;
    if (perf.freeze) void'(perf.write(PERF_CTRL, 64'd0));
    perf_settle();
    perf_read(spk_tb_perf::counter_addr(PC_ELIM_CONST), first);
    perf_const_groups(ROUNDS, 72);
    wait_retired(72, 3000);
    perf_read(spk_tb_perf::counter_addr(PC_ELIM_CONST), last);
    if (last - first != 6 * ROUNDS)
      log.fail($sformatf("perf: ELIM_CONST counted %0d over %0d scripted constants", last - first,
                         6 * ROUNDS));
    else log.note($sformatf("perf: ELIM_CONST counted the %0d scripted constants", last - first));
    perf.random_pct = random_pct;
    perf.event_pct  = event_pct;
    drain(3000);
    stream.script.delete();
  endtask

  // Queue groups of moves. Each round has two moves that rename eliminates, a move behind a
  // move-marked writer of its source that executes, and an FP move of each kind
  function void perf_move_groups(int rounds, int last_mark);
    spk_tb_item it;
    for (int r = 0; r < rounds; r++) begin
      stream.script.push_back(item(UC_ALU, xr(2), xr(3), xr(5), 0));
      it = item(UC_FPU, fr(2), fr(3), fr(5), 0);
      it.end_group = 1;
      stream.script.push_back(it);
      stream.script.push_back(idiom(item(UC_ALU, xr(5), xr(0), xr(6), 0), ID_MOVE, 0));
      stream.script.push_back(idiom(item(UC_ALU, xr(6), none(), xr(7), 0), ID_MOVE, 0));
      stream.script.push_back(idiom(item(UC_ALU, xr(5), none(), xr(8), 0), ID_MOVE, 0));
      stream.script.push_back(idiom(item(UC_FPU, fr(5), fr(5), fr(6), 0), ID_MOVE, 0));
      it = idiom(item(UC_FPU, fr(6), fr(6), fr(7), 0), ID_MOVE, 0);
      it.end_group = 1;
      stream.script.push_back(it);
    end
    it = item(UC_ALU, xr(7), xr(8), xr(9), last_mark);
    it.end_group = 1;
    stream.script.push_back(it);
  endfunction

  // Read ELIM_MOVE and MOVE_EXEC around a scripted run with no branch and no other access.
  // Rename groups are six decode-queue entries, not the scripted decode groups, so the
  // split between the two counters follows the reference model's group rule, and only
  // their sum is fixed by the script.
  task perf_elim_move();
    localparam int ROUNDS = 6;
    longint unsigned elim_first;
    longint unsigned elim_last;
    longint unsigned exec_first;
    longint unsigned exec_last;
    longint model_elim;
    longint model_exec;
    log.note("perf: ELIM_MOVE and MOVE_EXEC around a scripted run of moves");
    stream.enabled = 1;
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    perf.random_pct = 0;
    perf.event_pct = 0;
    if (perf.freeze) void'(perf.write(PERF_CTRL, 64'd0));
    perf_settle();
    perf_read(spk_tb_perf::counter_addr(PC_ELIM_MOVE), elim_first);
    perf_read(spk_tb_perf::counter_addr(PC_MOVE_EXEC), exec_first);
    model_elim = model.move_count;
    model_exec = model.moves_executed;
    perf_move_groups(ROUNDS, 73);
    wait_retired(73, 3000);
    perf_read(spk_tb_perf::counter_addr(PC_ELIM_MOVE), elim_last);
    perf_read(spk_tb_perf::counter_addr(PC_MOVE_EXEC), exec_last);
    model_elim = model.move_count - model_elim;
    model_exec = model.moves_executed - model_exec;
    if (model_elim + model_exec != 5 * ROUNDS)
      log.fail($sformatf("perf: the model renamed %0d and executed %0d of %0d scripted moves",
                         model_elim, model_exec, 5 * ROUNDS));
    if (elim_last - elim_first != model_elim)
      log.fail($sformatf("perf: ELIM_MOVE counted %0d over %0d moves that the model eliminated",
                         elim_last - elim_first, model_elim));
    else log.note($sformatf("perf: ELIM_MOVE counted the %0d eliminated moves", model_elim));
    if (exec_last - exec_first != model_exec)
      log.fail($sformatf("perf: MOVE_EXEC counted %0d over %0d moves that the model executed",
                         exec_last - exec_first, model_exec));
    else log.note($sformatf("perf: MOVE_EXEC counted the %0d executed moves", model_exec));
    if (model_exec == 0) log.fail("perf: no scripted move executed under the group rule");
    drain(3000);
    stream.script.delete();
  endtask

  // Move counters with random accesses and a random stream of marks, then a scripted run
  task test_perf_move();
    log.note("perf_move: move counters under random accesses, then a scripted count");
    run_cycles(k.cycles);
    drain(8000);
    perf_elim_move();
    if (perf.events_seen[PC_ELIM_MOVE] == 0 || perf.events_seen[PC_MOVE_EXEC] == 0)
      log.fail("perf: no move of one of the two kinds in the run");
  endtask

  // Check whether the RN1 head holds the branch and the load of a round in slots 0 and 1, with
  // the branch taken and the load left behind, no checkpoint slot left and no LQ credit
  function bit bound_lsq_head(spk_tb_uop branch, spk_tb_uop load);
    if (branch == null || load == null) return 1'b0;
    return !vif.probe_restore_rs.valid && vif.probe_take_rn1 == 1 &&
        vif.probe_head_rn1[0].valid && vif.probe_head_rn1[0].ftag == FTAG_W'(branch.ftag) &&
        vif.probe_head_rn1[1].valid && vif.probe_head_rn1[1].ftag == FTAG_W'(load.ftag) &&
        vif.probe_lq_free_rn1 == 0 && perf.free_slots_rn1 == 0;
  endfunction

  // Use up the LQ credits with loads whose entries the load-store unit keeps, take every
  // checkpoint slot with branches that wait on a held divide, then offer [BEQ, LD] alone. The
  // branch binds and the load waits for its credit, so the lost cycle is an LQ stall. Even
  // rounds read STALL_LSQ in every cycle and odd rounds STALL_CKPT, so that the reads presented
  // in cycles t and t+1 differ by the events of cycle t.
  task test_perf_bound_lsq();
    int rounds;
    int reached;
    int checked[int];
    rounds = 4;
    reached = 0;
    log.note("perf_bound_lsq: [BEQ, LD] at the decode-queue head with no free slot and no LQ credit");
    stream.script_only = 1;
    stream.simple_wrong_path = 1;
    for (int r = 0; r < rounds && !aborted; r++) begin
      spk_tb_item it;
      spk_tb_uop branch;
      string what;
      string name;
      int base;
      int counter;
      int reason;
      int tags[longint];
      int takers;
      longint hit;
      perf_stall_t decided;
      base = 47000 + 100 * r;
      counter = r % 2 == 0 ? PC_STALL_LSQ : PC_STALL_CKPT;
      name = spk_tb_perf::counter_name(counter);
      what = $sformatf("perf_bound_lsq round %0d", r);
      takers = int'(CFG_SERVER.ckpt_slots) - 1;
      hit = -1;
      reason = 0;
      decided = '0;

      // Take every LQ credit with loads that retire while the credits are held back
      k.credit_hold_pct = 100;
      for (int n = 0; n < LQ_ENTRIES; n++) begin
        it = item(UC_LOAD, xr(2), none(), xr(5 + n % 12), n == LQ_ENTRIES - 1 ? base + 1 : 0);
        it.end_group = n % 6 == 5 || n == LQ_ENTRIES - 1;
        stream.script.push_back(it);
      end
      wait_retired(base + 1, 2000);

      // Fill the slots with branches on the held divide, then let the queue empty
      exec.hold_mark[base+2] = 1;
      it = item(UC_DIV, xr(2), xr(3), xr(20), base + 2);
      it.end_group = 1;
      stream.script.push_back(it);
      for (int n = 0; n < takers; n++) begin
        it = item(UC_BRANCH, xr(20), xr(2), none(), 0);
        it.end_group = n % 3 == 2 || n == takers - 1;
        if (n == takers - 1) it.gap_after = 8;
        stream.script.push_back(it);
      end

      // Offer the group, and the path that ends the round
      stream.script.push_back(item(UC_BRANCH, xr(2), xr(2), none(), base + 10));
      it = item(UC_LOAD, xr(2), none(), xr(25), base + 11);
      it.end_group = 1;
      it.gap_after = 8;
      stream.script.push_back(it);
      stream.script.push_back(item(UC_ALU, xr(25), xr(2), xr(26), base + 20));
      it = item(UC_BRANCH, xr(26), xr(2), none(), base + 30);
      it.end_group = 1;
      stream.script.push_back(it);

      // Read the counter in every cycle until two cycles after the group was seen
      for (int waited = 0; waited < 1500 && !aborted; waited++) begin
        if (perf.queue.size() == 0) tags[cycle+1] = perf.read(spk_tb_perf::counter_addr(counter));
        tick();
        if (hit < 0 && bound_lsq_head(live_mark(base + 10), live_mark(base + 11))) begin
          hit = cycle;
          reason = perf.prev_reason;
          log.note($sformatf("%s: [BEQ, LD] held at the head in cycle %0d", what, hit));
        end
        if (hit >= 0 && cycle == hit + 1) decided = vif.probe_stall_reason_rn2;
        if (hit >= 0 && cycle >= hit + 2) break;
      end

      // Release the divide and the credits, and finish the round
      exec.hold_mark.delete(base + 2);
      k.credit_hold_pct = 0;
      wait_retired(base + 30, 3000);
      perf_settle();
      for (int waited = 0; waited < 200 && !aborted && exec.lq_credit_owed > 0; waited++) tick();

      // Judge the cycle by the counter model and by the counter itself
      if (hit < 0) begin
        log.fail($sformatf(
                 "%s: [BEQ, LD] never waited at the decode-queue head with no free slot and no LQ credit",
                 what));
        continue;
      end
      reached++;
      branch = live_mark(base + 10);
      if (branch == null || !branch.bound)
        log.fail($sformatf("%s: the branch of the group did not bind", what));
      if (reason != 5)
        log.fail($sformatf("%s: cycle %0d has reason %0d in the counter model, expected 5 (LQ or SQ credits)",
                           what, hit, reason));
      if (!decided.lsq || decided.ckpt)
        log.fail($sformatf("%s: cycle %0d has reason %b in spk_rat, expected the LQ or SQ credits",
                           what, hit, decided));
      if (!tags.exists(hit) || !tags.exists(hit + 1) || !perf.result.exists(tags[hit]) ||
          !perf.result.exists(tags[hit+1]))
        log.fail($sformatf("%s: %s was not read in cycles %0d and %0d", what, name, hit, hit + 1));
      else begin
        longint unsigned expected;
        longint unsigned seen;
        expected = counter == PC_STALL_LSQ ? 1 : 0;
        seen = perf.result[tags[hit+1]] - perf.result[tags[hit]];
        if (seen != expected)
          log.fail($sformatf("%s: %s counted %0d in cycle %0d, expected %0d", what, name, seen, hit,
                             expected));
        else begin
          log.note($sformatf("%s: %s counted %0d in cycle %0d", what, name, seen, hit));
          if (checked.exists(counter)) checked[counter]++;
          else checked[counter] = 1;
        end
      end
    end
    drain(3000);
    $display("RESULT perf_bound_lsq: %0d of %0d rounds reached [BEQ, LD] at the head, STALL_LSQ checked %0d, STALL_CKPT checked %0d",
             reached, rounds, checked.exists(PC_STALL_LSQ) ? checked[PC_STALL_LSQ] : 0,
             checked.exists(PC_STALL_CKPT) ? checked[PC_STALL_CKPT] : 0);
    if (reached != rounds) log.fail($sformatf("only %0d of %0d rounds reached the group", reached, rounds));
    if (!checked.exists(PC_STALL_LSQ) || !checked.exists(PC_STALL_CKPT))
      log.fail("coverage: STALL_LSQ and STALL_CKPT were not both checked in a cycle of the group");
  endtask

  task test_perf_counters();
    log.note("perf_counters: counters against the testbench's counts under mixed recovery traffic");
    perf_directed();
    for (int i = 0; i < k.cycles && !aborted; i += 5000) begin
      run_cycles(5000);
      log.note($sformatf(
               "progress: %0d retired, %0d flushes, %0d counter reads checked, %0d mismatches",
               model.retired_count,
               flush_count(),
               perf.reads_checked,
               perf.mismatches
               ));
    end
    drain(8000);
    perf_preg_stall(RC_INT);
    perf_preg_stall(RC_FP);
    perf_lsq_stall();
    perf_elim_const();
    perf.random_pct = 0;
    perf.event_pct  = 0;
    if (perf.freeze) void'(perf.write(PERF_CTRL, 64'd0));
    perf_settle();
    perf_read_all();
    print_recovery();

    // Every counter must have seen its event and been read
    for (int i = 0; i < PERF_COUNTERS; i++)
    need(longint'(perf.events_seen[i]), {"event for ", spk_tb_perf::counter_name(i)});
    need(perf.event_accesses, "access in the cycle of its counter's event");

    // Every lost rename cycle has one of the six reasons
    if (perf.uncounted_lost != 0)
      log.fail($sformatf("perf: %0d lost rename cycles with no reason", perf.uncounted_lost));
  endtask

  // Reset the block with accesses in flight, and access it in the first cycle after reset
  task perf_reset_block(int hold, bit first_write);
    int index;
    int first;
    int second;
    longint unsigned preset;
    index  = 1 + int'($urandom % (PERF_COUNTERS - 1));
    preset = perf.preset_value();

    // Leave accesses in flight as reset falls
    void'(perf.read(spk_tb_perf::counter_addr(PC_CYCLES)));
    void'(perf.write(spk_tb_perf::counter_addr(index), preset));
    tick();
    tick();
    @(negedge vif.clk);
    cycle++;
    log.cycle = cycle;
    vif.rst_n = 1'b0;
    drive_idle();

    // Present accesses while reset is asserted, which must be ignored
    for (int i = 0; i < hold; i++) begin
      tick();
      vif.csr_spk_perf_req = '{valid: 1'b1, write: $urandom % 2, addr: PERF_ADDR_W'(PERF_BASE + i),
                               wdata: {$urandom, $urandom}};
    end

    // Release reset and access the block in its first cycle
    @(negedge vif.clk);
    cycle++;
    log.cycle = cycle;
    vif.rst_n = 1'b1;
    ftag_base = stream == null ? 1 : stream.next_ftag;
    fresh_state();
    drive_idle();
    if (first_write) begin
      first = perf.write(spk_tb_perf::counter_addr(index), preset);
      second = perf.read(spk_tb_perf::counter_addr(index));
    end else begin
      first  = perf.read(spk_tb_perf::counter_addr(PC_CYCLES));
      second = perf.read(spk_tb_perf::counter_addr(index));
    end
    perf.step(cycle, model, 1'b1);
    log.note($sformatf("reset released after %0d cycles", hold));
    perf_settle();

    // The counters start from zero, and a write in the first cycle is taken
    if (first_write) begin
      perf_expect(first, 0, "write in the first cycle after reset");
      perf_expect(second, preset, $sformatf(
                  "read of %s after its write in the first cycle", spk_tb_perf::counter_name(index)));
    end else begin
      perf_expect(first, 0, "read of CYCLES in the first cycle after reset");
      perf_expect(second, 0, $sformatf(
                  "read of %s in the second cycle after reset", spk_tb_perf::counter_name(index)));
    end
  endtask

  task test_perf_reset();
    longint unsigned data;
    log.note("perf_reset: counters cleared by reset in mid-traffic, accessed in the first cycle after it");
    for (int phase = 0; phase < 4 && !aborted; phase++) begin
      run_cycles(k.cycles + int'($urandom % 1000));
      log.note($sformatf(
               "progress: %0d retired, %0d counter reads checked, reset with %0d micro-ops in flight",
               model.retired_count,
               perf.reads_checked,
               model.kept.size()
               ));
      perf_reset_block(2 + int'($urandom % 6), phase % 2 != 0);

      // Read every counter soon after reset
      if (phase % 2 == 0) begin
        perf.random_pct = 0;
        perf.event_pct  = 0;
        perf_read_all();
        perf.random_pct = 30;
        perf.event_pct  = 25;
      end
    end
    run_cycles(k.cycles);
    drain(5000);
    perf.random_pct = 0;
    perf.event_pct  = 0;
    if (perf.freeze) void'(perf.write(PERF_CTRL, 64'd0));
    perf_settle();
    perf_read_all();
    data = 0;
  endtask
