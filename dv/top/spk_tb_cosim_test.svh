// Cosim test: a program's commit log replayed with random wrong paths

class spk_tb_cosim_test;
  spk_tb_env env;
  spk_tb_cosim cosim;
  spk_tb_cosim_stream stream;

  longint unsigned next_pos;
  longint seen_retired;
  longint wrong_kept;
  longint wrong_retired;
  logic [FFLAGS_W-1:0] commit_fflags;

  function new(spk_tb_env env_h);
    env = env_h;
    commit_fflags = '0;
  endfunction

  // Read a count that the program states in a comment line ("cosim-<key>: <count>"), or -1
  function int program_count(string prog, string key);
    int fd;
    int count;
    string line;
    string tag;
    tag = {"cosim-", key, ":"};
    count = -1;
    fd = $fopen(prog, "r");
    if (fd == 0) return -1;
    while (count < 0 && $fgets(
        line, fd
    ) > 0)
    for (int i = 0; i + tag.len() <= line.len(); i++)
    if (line.substr(i, i + tag.len() - 1) == tag) begin
      if ($sscanf(line.substr(i + tag.len(), line.len() - 1), "%d", count) != 1) count = -1;
      break;
    end
    $fclose(fd);
    return count;
  endfunction

  // Follow the retire order against the log, one commit record at a time
  function void follow_retire();
    int count;
    count = int'(env.model.retired_count - seen_retired);
    if (count > RET_WIDTH) env.log.fail($sformatf("%0d micro-ops retired in one cycle", count));
    for (int k = count - 1; k >= 0 && k < env.model.retire_log.size(); k--) begin
      spk_tb_uop u;
      u = env.model.retire_log[k];
      if (u.pos >> 32 != 0) begin
        wrong_retired++;
        env.log.fail($sformatf("wrong-path micro-op %s retired", u.name()));
      end else if (u.pos != next_pos) begin
        env.log.fail($sformatf(
                     "retired fetch position %0d (%s), the log expects position %0d next",
                     u.pos,
                     u.name(),
                     next_pos
                     ));
      end
      next_pos++;
    end
    seen_retired = env.model.retired_count;

    // Compare the accumulated fflags with the log after the youngest retired instruction
    if (env.vif.spk_lsu_commit_valid_rt && env.exec.commit_ready) begin
      spk_tb_commit last;
      int index;
      logic [FFLAGS_W-1:0] expected;
      commit_fflags |= env.vif.spk_lsu_commit_rt.fflags;
      last  = null;
      index = int'(next_pos) - PROLOGUE_LEN - 1;
      if (index >= 0 && index < cosim.entries.size()) last = cosim.entries[index];
      expected = last != null ? last.fflags_acc : '0;
      if (commit_fflags != expected)
        env.log.fail($sformatf(
                     "fflags accumulated on the commit port %b, the log has %b after %s",
                     commit_fflags,
                     expected,
                     last != null ? last.name() : string'("the prologue")
                     ));
    end
  endfunction

  // Count the wrong-path micro-ops that entered rename this cycle
  function void count_kept();
    for (int i = env.model.kept.size() - 1; i >= 0; i--) begin
      if (env.model.kept[i].accept_cycle != env.cycle - 1) break;
      if (env.model.kept[i].pos >> 32 != 0) wrong_kept++;
    end
  endfunction

  task run();
    string path;
    string prog;
    int mp_pct;
    int total;
    longint limit;
    longint start;
    int min_hold;
    int min_bound;
    int min_constants;
    int min_constant_reads;
    int min_moves;
    int min_move_reads;
    int replay_pm;
    int precise_pct;

    if (!$value$plusargs("MP_PCT=%d", mp_pct)) mp_pct = 20;
    if (!$value$plusargs("PROG=%s", prog)) prog = "(no PROG)";
    env.log.note($sformatf(
                 "cosim: %s, mispredicts on %0d%% of branches and indirect jumps", prog, mp_pct));

    // Read the commit log and replace the random stream with it
    if (!$value$plusargs("COMMITS=%s", path)) begin
      env.log.fail("no commit log given (+COMMITS=<file>)");
      return;
    end
    cosim = new(env.log, mp_pct);
    if (!cosim.load(path)) return;
    stream = new(env.k, env.log, cosim);
    env.stream = stream;
    env.exec.cosim = cosim;
    // Let a program ask for load replays, a share of them in precise mode
    replay_pm = program_count(prog, "replay-pm");
    precise_pct = program_count(prog, "precise-pct");
    if (replay_pm > 0) begin
      env.k.replay_pm = replay_pm;
      env.k.precise_pct = precise_pct > 0 ? precise_pct : 0;
      env.log.note($sformatf("cosim: replays on %0d per mille of stores, %0d%% of them precise",
                             replay_pm, env.k.precise_pct));
    end
    total = PROLOGUE_LEN + cosim.entries.size();
    next_pos = 0;
    seen_retired = env.model.retired_count;

    // Run until the last instruction of the log has retired
    limit = 50 * longint'(total) + 20000;
    start = env.cycle;
    while (!env.aborted && next_pos < longint'(total) && env.cycle - start < limit) begin
      // Hold fetch while the fetch-target queue cannot take a group of new blocks
      stream.snapshot(env.model, env.pend_uops);
      stream.enabled = stream.free_entries() > DEC_WIDTH;
      if (!stream.enabled) stream.full_cycles++;
      env.tick();
      follow_retire();
      count_kept();
      if ((env.cycle - start) % 2000 == 0)
        env.log.note($sformatf(
                     "progress: %0d of %0d instructions retired, %0d wrong-path micro-ops, %0d operands checked against the log",
                     next_pos > longint'(PROLOGUE_LEN) ? next_pos - longint'(PROLOGUE_LEN) : 0,
                     cosim.entries.size(),
                     wrong_kept,
                     cosim.operands
                     ));
    end
    if (next_pos < longint'(total))
      env.log.fail($sformatf(
                   "%0d of %0d instructions retired in %0d cycles",
                   next_pos > longint'(PROLOGUE_LEN) ? next_pos - longint'(PROLOGUE_LEN) : 0,
                   cosim.entries.size(),
                   env.cycle - start
                   ));
    env.drain(5000);
    if (env.model.retired_count != longint'(total))
      env.log.fail(
          $sformatf(
          "%0d micro-ops retired, the log and the prologue make %0d", env.model.retired_count, total
          ));
    if (commit_fflags != cosim.entries[$].fflags_acc)
      env.log.fail($sformatf(
                   "fflags accumulated on the commit port %b, the log ends with %b",
                   commit_fflags,
                   cosim.entries[$].fflags_acc
                   ));

    // Report, and fail a run that took no wrong path
    $display("RESULT cosim %s: %0d instructions retired in log order, of %0d in the log", prog,
             next_pos > longint'(PROLOGUE_LEN) ? next_pos - longint'(PROLOGUE_LEN) : 0,
             cosim.entries.size());
    $display(
        "RESULT micro-ops: %0d retired (%0d of them the register prologue), %0d issued, %0d wrong-path micro-ops squashed",
        env.model.retired_count, PROLOGUE_LEN, env.model.issued_count, wrong_kept);
    $display("RESULT mispredicts: %0d marked in the log, %0d presented (wrong paths included)",
             cosim.marked_mp, env.exec.mispredicts);
    $display("RESULT fetch held for a full fetch-target queue in %0d cycles", stream.full_cycles);
    $display(
        "RESULT operands checked against the log %0d, load and store addresses %0d, store data %0d, loads answered from the log %0d",
        cosim.operands, cosim.addresses, cosim.store_data, cosim.loads);
    $display("RESULT operands checked by the reference model %0d", env.model.checked_operands);
    $display("RESULT fflags accumulated on the commit port %b, in the log %b", commit_fflags,
             cosim.entries[$].fflags_acc);
    if (env.exec.mispredicts == 0 || wrong_kept == 0)
      env.log.fail("no wrong path was taken, so the run checked no squash");

    $display(
        "RESULT idioms of the program: %0d renamed to a constant and checked against the log, %0d operands read from one, %0d moves executed",
        cosim.constants, cosim.constant_reads, cosim.moves);
    $display(
        "RESULT moves of the program: %0d eliminated and checked against the log, %0d operands read through one",
        cosim.moves_eliminated, cosim.move_reads);

    // A program written for idioms states how many constants and readers of them it needs
    min_constants = program_count(prog, "min-constants");
    if (min_constants > 0 && cosim.constants < longint'(min_constants))
      env.log.fail($sformatf(
                   "%0d micro-ops of the program renamed to a constant, the program states at least %0d",
                   cosim.constants,
                   min_constants
                   ));
    min_constant_reads = program_count(prog, "min-constant-reads");
    if (min_constant_reads > 0 && cosim.constant_reads < longint'(min_constant_reads))
      env.log.fail($sformatf(
                   "%0d operands of the program read from a constant, the program states at least %0d",
                   cosim.constant_reads,
                   min_constant_reads
                   ));

    // A program that asks for replays must see a plain one and, when it asks, a precise one
    $display("RESULT restores: replay %0d, exception in precise mode %0d",
             env.flush_kind_count[RK_REPLAY], env.flush_kind_count[RK_EXCEPTION]);
    if (replay_pm > 0) env.need(env.flush_kind_count[RK_REPLAY], "replay flush");
    if (replay_pm > 0 && precise_pct > 0)
      env.need(env.flush_kind_count[RK_EXCEPTION], "exception flush");

    // A program written for moves states how many eliminated moves and readers it needs
    min_moves = program_count(prog, "min-moves");
    if (min_moves > 0 && cosim.moves_eliminated < longint'(min_moves))
      env.log.fail($sformatf(
                   "%0d moves of the program eliminated, the program states at least %0d",
                   cosim.moves_eliminated,
                   min_moves
                   ));
    min_move_reads = program_count(prog, "min-move-reads");
    if (min_move_reads > 0 && cosim.move_reads < longint'(min_move_reads))
      env.log.fail($sformatf(
                   "%0d operands of the program read through a move, the program states at least %0d",
                   cosim.move_reads,
                   min_move_reads
                   ));

    $display("RESULT mispredicts restored from a bound checkpoint %0d (%0d branches bound for want of a slot, %0d by the group limit)",
             env.bound_restores, env.bound_by_slots, env.bound_by_group);

    // A program written for branches without a checkpoint states how many must be restored
    min_bound = program_count(prog, "min-bound-restores");
    if (min_bound > 0 && env.bound_restores < longint'(min_bound))
      env.log.fail($sformatf(
                   "%0d mispredicts restored from a bound checkpoint, the program states at least %0d",
                   env.bound_restores,
                   min_bound
                   ));

    // A program written to fill the fetch-target queue states how often fetch must hold
    min_hold = program_count(prog, "min-fetch-hold");
    if (min_hold > 0 && stream.full_cycles < longint'(min_hold))
      env.log.fail($sformatf(
                   "fetch held for a full fetch-target queue in %0d cycles, the program states at least %0d",
                   stream.full_cycles,
                   min_hold
                   ));
  endtask
endclass
