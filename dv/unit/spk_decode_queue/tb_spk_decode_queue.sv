// Decode queue testbench

module tb_spk_decode_queue;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int ENTRIES = CFG.dq_entries;
  localparam int RANDOM_CYCLES = 30000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic dec_dq_valid_dq;
  dec_group_t dec_dq_group_dq;
  logic dq_dec_ready_dq;
  resolve_t [NUM_BRANCH_PORTS-1:0] bru_dq_resolve_ex;
  restore_t rcv_all_restore_rs;
  dec_uop_t [DEC_WIDTH-1:0] dq_rat_head_rn1;
  logic [COUNT_W-1:0] rat_dq_take_rn1;

  spk_decode_queue #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dec_dq_valid_dq   (dec_dq_valid_dq),
      .dec_dq_group_dq   (dec_dq_group_dq),
      .dq_dec_ready_dq   (dq_dec_ready_dq),
      .bru_dq_resolve_ex (bru_dq_resolve_ex),
      .rcv_all_restore_rs(rcv_all_restore_rs),
      .dq_rat_head_rn1   (dq_rat_head_rn1),
      .rat_dq_take_rn1   (rat_dq_take_rn1)
  );

  always #5 clk = ~clk;

  // Queue model from the interface guide, holding whole micro-ops in order
  dec_uop_t queue_q[$];
  int cycle_count;
  int error_count;
  bit waiting;
  int accept_from;
  bit mispredict_prev;
  bit first_cycle;
  logic [FTAG_W-1:0] next_ftag;

  // Outcome counts by the kind of the restore that the group met
  int kept_restore[7];
  int dropped_restore[7];
  int dropped_flush;
  int kept_flush;
  int dropped_stale;

  // Head slots compared, by idiom kind
  int marks_seen[3];

  function automatic bit is_resolution(rkind_e kind);
    return kind inside {RK_MISPREDICT, RK_BOUND};
  endfunction

  task automatic fail(string message);
    error_count++;
    $display("ERROR cycle %0d: %s", cycle_count, message);
  endtask

  // Draw a random register name of any class
  function automatic areg_t random_areg();
    areg_t areg;
    areg.rclass = rclass_e'($urandom_range(0, 2));
    areg.idx = LREG_W'($urandom());
    return areg;
  endfunction

  // Build a micro-op with random fields and an idiom mark that decode may give it
  // Decode marks no micro-op with an exception or one that takes a checkpoint.
  function automatic dec_uop_t make_uop(logic [FTAG_W-1:0] ftag);
    dec_uop_t uop;
    uop = '0;
    uop.valid = 1'b1;
    uop.uclass = uclass_e'($urandom_range(0, 12));
    uop.func = FUNC_W'($urandom());
    for (int i = 0; i < NUM_SRC; i++) uop.src[i] = random_areg();
    uop.dst = random_areg();
    uop.imm = IMM_W'($urandom());
    uop.ftag = ftag;
    uop.exc_valid = $urandom_range(0, 99) < 10;
    uop.exc_cause = uop.exc_valid ? CAUSE_W'($urandom()) : '0;
    uop.idiom.kind = ID_NONE;
    if (!uop.exc_valid && !class_takes_ckpt(uop.uclass) && $urandom_range(0, 99) < 50) begin
      uop.idiom.kind = $urandom_range(0, 1) ? ID_CONST : ID_MOVE;
      uop.idiom.const_idx = CONST_IDX_W'($urandom());
    end
    return uop;
  endfunction

  // Build a group of count micro-ops with fresh fetch tags
  function automatic dec_group_t make_group(int count, bit new_stream);
    dec_group_t group;
    group = '0;
    group.new_stream = new_stream;
    for (int s = 0; s < count; s++) group.uop[s] = make_uop(next_ftag + FTAG_W'(s));
    return group;
  endfunction

  // Compare the head and ready with the model
  task automatic check_outputs();
    bit ready_expect;
    ready_expect = first_cycle || queue_q.size() <= ENTRIES - DEC_WIDTH || mispredict_prev;
    if (dq_dec_ready_dq !== ready_expect) begin
      fail($sformatf("ready %0b, expected %0b with %0d held", dq_dec_ready_dq, ready_expect,
                     queue_q.size()));
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (s < queue_q.size()) begin
        if (dq_rat_head_rn1[s] !== queue_q[s]) begin
          fail($sformatf("head slot %0d holds %0b/%0h mark %s/%0d, expected %0h mark %s/%0d", s,
                         dq_rat_head_rn1[s].valid, dq_rat_head_rn1[s].ftag,
                         dq_rat_head_rn1[s].idiom.kind.name(), dq_rat_head_rn1[s].idiom.const_idx,
                         queue_q[s].ftag, queue_q[s].idiom.kind.name(),
                         queue_q[s].idiom.const_idx));
        end
        marks_seen[int'(queue_q[s].idiom.kind)]++;
      end else if (dq_rat_head_rn1[s].valid !== 1'b0) begin
        fail($sformatf("head slot %0d valid beyond the %0d held", s, queue_q.size()));
      end
    end
  endtask

  // Run one cycle and return whether the model keeps the offered group
  //
  // A restore drops what the queue holds. After a resolution the first group with new_stream is
  // kept from the restore cycle on. After any other restore only a new_stream group offered
  // after the flush cycle is kept.
  task automatic step(input bit valid, input int count, input bit new_stream, input bit restore,
                      input rkind_e kind, input int take, input bit mispredict, output bit kept);
    bit handshake;
    dec_dq_valid_dq = valid;
    dec_dq_group_dq = make_group(count, new_stream);
    rcv_all_restore_rs = '0;
    rcv_all_restore_rs.valid = restore;
    rcv_all_restore_rs.kind = kind;
    rat_dq_take_rn1 = restore ? '0 : COUNT_W'(take);
    bru_dq_resolve_ex = '0;
    bru_dq_resolve_ex[0].valid = mispredict;
    bru_dq_resolve_ex[0].mispredict = mispredict;
    #1;
    check_outputs();

    handshake = valid && dq_dec_ready_dq;
    if (restore) begin
      queue_q.delete();
      waiting = 1;
      accept_from = is_resolution(kind) ? cycle_count : cycle_count + 2;
    end else begin
      for (int n = 0; n < take; n++) void'(queue_q.pop_front());
    end

    kept = 0;
    if (handshake && count > 0) begin
      if (!waiting) begin
        kept = 1;
      end else if (new_stream && cycle_count >= accept_from) begin
        kept = 1;
        waiting = 0;
      end
      if (restore) begin
        if (kept) kept_restore[int'(kind)]++;
        else dropped_restore[int'(kind)]++;
      end else if (waiting && cycle_count == accept_from - 1) begin
        dropped_flush++;
      end else if (kept && cycle_count == accept_from && !restore) begin
        kept_flush++;
      end else if (!kept) begin
        dropped_stale++;
      end
    end
    if (kept) begin
      for (int s = 0; s < count; s++) queue_q.push_back(dec_dq_group_dq.uop[s]);
    end
    next_ftag += FTAG_W'(DEC_WIDTH);

    mispredict_prev = mispredict;
    first_cycle = 0;
    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  // Run a cycle that must keep or drop its group as stated
  task automatic expect_step(string name, bit expect_kept, input bit valid, input int count,
                             input bit new_stream, input bit restore = 0,
                             input rkind_e kind = RK_MISPREDICT, input bit mispredict = 0);
    bit kept;
    step(valid, count, new_stream, restore, kind, 0, mispredict, kept);
    if (kept != expect_kept) fail($sformatf("%s: group kept %0b, expected %0b", name, kept,
                                            expect_kept));
  endtask

  // Drain the queue through rename
  task automatic drain();
    bit kept;
    while (queue_q.size() > 0) begin
      step(0, 0, 0, 0, RK_MISPREDICT, queue_q.size() < DEC_WIDTH ? queue_q.size() : DEC_WIDTH, 0,
           kept);
    end
  endtask

  // Directed: restore-cycle group after each kind, and the flush-cycle group after the others
  task automatic test_restore_kinds();
    rkind_e kinds[7] = '{RK_MISPREDICT, RK_BOUND, RK_REPLAY, RK_EXCEPTION, RK_INTERRUPT,
                         RK_TRAP, RK_SERIAL};
    $display("directed: groups offered around a restore of every kind");
    foreach (kinds[k]) begin
      string name;
      name = kinds[k].name();
      expect_step({name, " fill"}, 1, 1, 6, 0);
      expect_step({name, " resolve"}, 1, 1, 4, 0, 0, RK_MISPREDICT, 1);
      if (is_resolution(kinds[k])) begin
        // The restart is taken in the restore cycle, and decode goes on from it
        expect_step({name, " restore cycle"}, 1, 1, 5, 1, 1, kinds[k]);
        expect_step({name, " flush cycle"}, 1, 1, 6, 0);
        if (queue_q.size() != 11) fail({name, ": restart group not queued"});
      end else begin
        // Decode's restart of the losing resolution is dropped in both cycles
        expect_step({name, " restore cycle"}, 0, 1, 5, 1, 1, kinds[k]);
        expect_step({name, " flush cycle"}, 0, 1, 6, 1);
        expect_step({name, " old stream"}, 0, 1, 3, 0);
        expect_step({name, " restart"}, 1, 1, 2, 1);
        if (queue_q.size() != 2) fail({name, ": restart group not alone in the queue"});
      end
      drain();
    end

    // A resolution whose restart comes a cycle late: the old stream is dropped meanwhile
    expect_step("late restart fill", 1, 1, 6, 0, 0, RK_MISPREDICT, 1);
    expect_step("late restart restore", 0, 1, 6, 0, 1, RK_BOUND);
    expect_step("late restart flush", 1, 1, 4, 1);
    expect_step("late restart next", 1, 1, 6, 0);
    drain();

    // A replay followed by a bound mispredict in the flush cycle keeps the branch's restart
    expect_step("replay fill", 1, 1, 6, 0, 0, RK_MISPREDICT, 1);
    expect_step("replay restore", 0, 1, 6, 1, 1, RK_REPLAY, 1);
    expect_step("bound restore in flush cycle", 1, 1, 3, 1, 1, RK_BOUND);
    expect_step("bound flush cycle", 1, 1, 6, 0);
    drain();
  endtask

  // Random traffic against the model
  task automatic random_traffic(int cycles);
    bit restore_due;
    bit restore_prev;
    restore_due = 0;
    restore_prev = 0;
    for (int n = 0; n < cycles; n++) begin
      bit valid;
      bit new_stream;
      bit restore;
      bit mispredict;
      bit kept;
      int count;
      int take;
      rkind_e kind;
      valid = $urandom_range(0, 99) < 70;
      count = $urandom_range(1, DEC_WIDTH);
      new_stream = $urandom_range(0, 99) < 30;
      mispredict = $urandom_range(0, 99) < 8;

      // A mispredict is restored in the next cycle, by itself or by a request that beats it,
      // unless the restore of its own cycle squashed it
      restore = (restore_due && !restore_prev) || $urandom_range(0, 99) < 4;
      kind = rkind_e'($urandom_range(0, 6));
      if (restore_due && !restore_prev && $urandom_range(0, 99) < 70) begin
        kind = $urandom_range(0, 1) ? RK_BOUND : RK_MISPREDICT;
      end
      take = $urandom_range(0, queue_q.size() < DEC_WIDTH ? queue_q.size() : DEC_WIDTH);
      step(valid, count, new_stream, restore, kind, take, mispredict, kept);
      restore_due = mispredict;
      restore_prev = restore;
      if (cycle_count % 10000 == 0) begin
        $display("cycle %0d: %0d held, %0d errors", cycle_count, queue_q.size(), error_count);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_decode_queue: seed %0d", seed);
    dec_dq_valid_dq = 0;
    dec_dq_group_dq = '0;
    bru_dq_resolve_ex = '0;
    rcv_all_restore_rs = '0;
    rat_dq_take_rn1 = '0;
    waiting = 0;
    accept_from = 0;
    mispredict_prev = 0;
    first_cycle = 1;
    next_ftag = FTAG_W'($urandom());
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    test_restore_kinds();
    $display("directed tests done at cycle %0d, %0d errors", cycle_count, error_count);

    random_traffic(RANDOM_CYCLES);
    for (int k = 0; k < 7; k++) begin
      rkind_e kind;
      kind = rkind_e'(k);
      $display("restore kind %s: %0d restore-cycle groups kept, %0d dropped", kind.name(),
               kept_restore[k], dropped_restore[k]);
      if (is_resolution(kind) && kept_restore[k] == 0) begin
        fail($sformatf("no restore-cycle group kept after %s", kind.name()));
      end
      if (dropped_restore[k] == 0) begin
        fail($sformatf("no restore-cycle group dropped after %s", kind.name()));
      end
    end
    $display("flush cycle: %0d groups dropped; first cycle after it: %0d restarts kept",
             dropped_flush, kept_flush);
    $display("old-stream groups dropped while waiting: %0d", dropped_stale);
    if (dropped_flush == 0 || kept_flush == 0 || dropped_stale == 0) begin
      fail("a discard case never occurred");
    end
    $display("head slots compared: %0d unmarked, %0d constant marks, %0d move marks",
             marks_seen[ID_NONE], marks_seen[ID_CONST], marks_seen[ID_MOVE]);
    if (marks_seen[ID_CONST] == 0 || marks_seen[ID_MOVE] == 0) begin
      fail("no marked micro-op reached the head");
    end
    if (error_count != 0) begin
      $display("TEST FAILED: %0d mismatches", error_count);
      $fatal(1, "tb_spk_decode_queue failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
