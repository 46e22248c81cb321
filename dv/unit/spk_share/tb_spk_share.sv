// Share count unit testbench

`timescale 1ns / 1ps

module tb_spk_share;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;
  localparam int LREGS = CFG.lregs;
  localparam int FILE_INT = 0;
  localparam int FILE_FP = 1;
  localparam int FILE_NONE = 2;
  localparam int RANDOM_CYCLES = 16000;

  // Retiring micro-op as the model builds it
  typedef struct {
    int file;
    int lreg;
    int dst;
    int prev;
    bit move;
  } op_t;

  logic                           clk;
  logic                           rst_n;
  retire_t        [RET_WIDTH-1:0] rob_all_retire_rt;
  logic           [MAX_PREGS-1:0] shr_all_int_free_rt;
  logic           [MAX_PREGS-1:0] shr_all_fp_free_rt;

  spk_share #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_retire_rt  (rob_all_retire_rt),
      .shr_all_int_free_rt(shr_all_int_free_rt),
      .shr_all_fp_free_rt (shr_all_fp_free_rt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model: the retirement map, the names of every register and the free pool
  int  file_size            [2];
  int  map_m                [2] [LREGS];
  int  names_m              [2] [MAX_PREGS];
  bit  pool_m               [2] [MAX_PREGS];
  bit  expect_free          [2] [MAX_PREGS];
  bit  moved_m              [2] [MAX_PREGS];
  op_t group                [$];

  // Knobs
  int  knob_retire_pct;
  int  knob_move_pct;
  int  knob_const_pct;
  int  knob_none_pct;
  int  knob_reuse_pct;
  int  knob_fp_pct;

  // Statistics
  int  cycle;
  int  stat_retired;
  int  stat_moves;
  int  stat_const_moves;
  int  stat_frees;
  int  stat_shared_frees;
  int  stat_group_frees;
  int  stat_max_count      [2];

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, message);
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic rclass_e file_class(input int file);
    if (file == FILE_INT) return RC_INT;
    if (file == FILE_FP) return RC_FP;
    return RC_NONE;
  endfunction

  function automatic bit is_const(input int file, input int preg);
    return preg >= file_size[file];
  endfunction

  function automatic int const_tag(input int file);
    return file_size[file] + urange(0, (file == FILE_INT) ? NUM_INT_CONSTS - 1 : NUM_FP_CONSTS - 1);
  endfunction

  function automatic int expect_count(input int file, input int preg);
    return (names_m[file][preg] > 0) ? names_m[file][preg] - 1 : 0;
  endfunction

  // Reset state: x0 to x31 and f0 to f31 on the first registers of each file
  task automatic model_reset();
    file_size[FILE_INT] = CFG.int_pregs;
    file_size[FILE_FP]  = CFG.fp_pregs;
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < MAX_PREGS; p++) begin
        names_m[f][p] = 0;
        pool_m[f][p] = (p >= LREGS) && (p < file_size[f]);
        moved_m[f][p] = 1'b0;
        expect_free[f][p] = 1'b0;
      end
      for (int l = 0; l < LREGS; l++) begin
        map_m[f][l] = l;
        names_m[f][l] = 1;
      end
    end
  endtask

  // Take a random register from the free pool
  function automatic int pool_take(input int file);
    int start;
    start = urange(0, file_size[file] - 1);
    for (int n = 0; n < file_size[file]; n++) begin
      int p;
      p = (start + n) % file_size[file];
      if (pool_m[file][p]) begin
        pool_m[file][p] = 1'b0;
        return p;
      end
    end
    return -1;
  endfunction

  // Add one micro-op to the group and apply it to the retirement map
  task automatic add_op(input int file, input int lreg, input bit move, input int src_lreg,
                        input bit constant);
    op_t op;
    op.file = file;
    op.lreg = lreg;
    op.move = 1'b0;
    op.dst = 0;
    op.prev = 0;
    if (file != FILE_NONE) begin
      op.prev = map_m[file][lreg];
      if (constant) begin
        op.dst = const_tag(file);
      end else if (move) begin
        op.dst  = map_m[file][src_lreg];
        op.move = 1'b1;
        if (is_const(file, op.dst)) begin
          stat_const_moves++;
        end else begin
          stat_moves++;
          moved_m[file][op.dst] = 1'b1;
        end
      end else begin
        op.dst = pool_take(file);
        if (op.dst < 0) begin
          // No register left, so the micro-op writes a constant
          op.dst = const_tag(file);
        end
      end
      if (!is_const(file, op.dst)) names_m[file][op.dst]++;
      if (!is_const(file, op.prev)) begin
        if (names_m[file][op.prev] == 0) fail("model: previous mapping without a name");
        names_m[file][op.prev]--;
      end
      map_m[file][lreg] = op.dst;
    end
    group.push_back(op);
  endtask

  function automatic int random_lreg(input int file);
    return (file == FILE_INT) ? urange(1, LREGS - 1) : urange(0, LREGS - 1);
  endfunction

  // Build a random group of up to six
  task automatic random_group();
    int size;
    int used_lreg[$];
    int used_file[$];
    size = (urange(0, 99) < knob_retire_pct) ? urange(1, RET_WIDTH) : 0;
    for (int k = 0; k < size; k++) begin
      int pick;
      int file;
      int lreg;
      pick = urange(0, 99);
      file = (pick < knob_none_pct) ? FILE_NONE :
          (urange(0, 99) < knob_fp_pct) ? FILE_FP : FILE_INT;
      lreg = (file == FILE_NONE) ? 0 : random_lreg(file);
      // Overwrite a name written earlier in the group
      if (file != FILE_NONE && used_lreg.size() != 0 && urange(0, 99) < knob_reuse_pct) begin
        int n;
        n = urange(0, used_lreg.size() - 1);
        file = used_file[n];
        lreg = used_lreg[n];
      end
      if (file == FILE_NONE) begin
        add_op(file, 0, 1'b0, 0, 1'b0);
      end else begin
        pick = urange(0, 99);
        if (pick < knob_move_pct) begin
          int src;
          src = random_lreg(file);
          // Copy a register written earlier in the group
          if (used_lreg.size() != 0 && urange(0, 1) == 1) begin
            int n;
            n = urange(0, used_lreg.size() - 1);
            if (used_file[n] == file) src = used_lreg[n];
          end
          add_op(file, lreg, 1'b1, src, 1'b0);
        end else begin
          add_op(file, lreg, 1'b0, 0, pick < knob_move_pct + knob_const_pct);
        end
        used_lreg.push_back(lreg);
        used_file.push_back(file);
      end
    end
  endtask

  // Drive the group on the retire slots and work out the frees it causes
  task automatic drive_group();
    for (int f = 0; f < 2; f++) for (int p = 0; p < MAX_PREGS; p++) expect_free[f][p] = 1'b0;
    for (int k = 0; k < RET_WIDTH; k++) begin
      rob_all_retire_rt[k] = retire_t'({$urandom, $urandom});
      rob_all_retire_rt[k].valid = 1'b0;
      if (k < group.size()) begin
        rob_all_retire_rt[k].valid = 1'b1;
        rob_all_retire_rt[k].move = group[k].move;
        rob_all_retire_rt[k].dst.rclass = file_class(group[k].file);
        rob_all_retire_rt[k].dst_lreg = LREG_W'(group[k].lreg);
        if (group[k].file != FILE_NONE) begin
          rob_all_retire_rt[k].dst.idx = PREG_W'(group[k].dst);
          rob_all_retire_rt[k].prev = PREG_W'(group[k].prev);
        end
      end
    end
    // A register is freed when its last name is gone
    foreach (group[k]) begin
      int f;
      int p;
      f = group[k].file;
      p = group[k].prev;
      if (f == FILE_NONE || is_const(f, p) || names_m[f][p] != 0) continue;
      if (f == FILE_INT && p == 0) fail("model: integer register 0 lost its name");
      expect_free[f][p] = 1'b1;
    end
  endtask

  // Compare the registered frees and the counts with the model
  task automatic check_state();
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < file_size[f]; p++) begin
        logic free_bit;
        int count;
        free_bit = (f == FILE_INT) ? shr_all_int_free_rt[p] : shr_all_fp_free_rt[p];
        count = (f == FILE_INT) ? int'(dut.int_count_q[p]) : int'(dut.fp_count_q[p]);
        if (free_bit !== expect_free[f][p]) begin
          fail($sformatf("file %0d register %0d: free %0b, model %0b (%0d names)", f, p, free_bit,
                         expect_free[f][p], names_m[f][p]));
        end
        if (count != expect_count(f, p)) begin
          fail($sformatf("file %0d register %0d: count %0d, model %0d", f, p, count,
                         expect_count(f, p)));
        end
        if (count > stat_max_count[f]) stat_max_count[f] = count;
      end
      for (int p = file_size[f]; p < MAX_PREGS; p++) begin
        if (((f == FILE_INT) ? shr_all_int_free_rt[p] : shr_all_fp_free_rt[p]) !== 1'b0) begin
          fail($sformatf("file %0d: free above the file at %0d", f, p));
        end
      end
    end
  endtask

  // Return the frees to the pool and keep statistics
  task automatic retire_frees();
    int freed;
    freed = 0;
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < file_size[f]; p++) begin
        if (!expect_free[f][p]) continue;
        pool_m[f][p] = 1'b1;
        if (moved_m[f][p]) stat_shared_frees++;
        moved_m[f][p] = 1'b0;
        freed++;
      end
    end
    stat_frees += freed;
    if (freed > 1) stat_group_frees++;
    stat_retired += group.size();
  endtask

  task automatic run_cycle();
    @(negedge clk);
    drive_group();
    @(posedge clk);
    #1;
    check_state();
    retire_frees();
    group.delete();
    cycle++;
  endtask

  // Copy one register into every logical register of its file, then overwrite them all
  task automatic run_full_share(input int file);
    int source;
    int target;
    int count;
    source = random_lreg(file);
    add_op(file, source, 1'b0, 0, 1'b0);
    run_cycle();
    target = 0;
    while (target < LREGS) begin
      for (int k = 0; k < RET_WIDTH && target < LREGS; k++) begin
        if (target != source && !(file == FILE_INT && target == 0)) begin
          add_op(file, target, 1'b1, source, 1'b0);
        end
        target++;
      end
      run_cycle();
    end
    count = (file == FILE_INT) ? int'(dut.int_count_q[map_m[file][source]]) :
        int'(dut.fp_count_q[map_m[file][source]]);
    $display("full share: file %0d register %0d count %0d at cycle %0d", file, map_m[file][source],
             count, cycle);
    if (count != ((file == FILE_FP) ? LREGS - 1 : LREGS - 2)) begin
      fail($sformatf("full share: count %0d", count));
    end

    // Overwrite every name, the last six in one group
    target = 0;
    while (target < LREGS) begin
      for (int k = 0; k < RET_WIDTH && target < LREGS; k++) begin
        if (!(file == FILE_INT && target == 0)) add_op(file, target, 1'b0, 0, urange(0, 3) == 0);
        target++;
      end
      run_cycle();
    end
    run_cycle();
  endtask

  // Allocate a register and overwrite it in the same group, with and without a move between
  task automatic run_same_group();
    for (int n = 0; n < 200; n++) begin
      int file;
      int lreg;
      int other;
      file = urange(0, 1);
      lreg = random_lreg(file);
      other = random_lreg(file);
      add_op(file, lreg, 1'b0, 0, 1'b0);
      if (n % 2 == 1 && other != lreg) add_op(file, other, 1'b1, lreg, 1'b0);
      add_op(file, lreg, 1'b0, 0, 1'b0);
      if (n % 4 == 3 && other != lreg) add_op(file, other, 1'b0, 0, 1'b0);
      run_cycle();
    end
    $display("same-group allocate and overwrite: done at cycle %0d", cycle);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    rob_all_retire_rt = '0;
    model_reset();
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_share: seed %0d, %0d random cycles", seed, RANDOM_CYCLES);

    cycle = 0;
    stat_retired = 0;
    stat_moves = 0;
    stat_const_moves = 0;
    stat_frees = 0;
    stat_shared_frees = 0;
    stat_group_frees = 0;
    stat_max_count[0] = 0;
    stat_max_count[1] = 0;
    knob_retire_pct = 80;
    knob_move_pct = 35;
    knob_const_pct = 10;
    knob_none_pct = 10;
    knob_reuse_pct = 30;
    knob_fp_pct = 40;
    rst_n = 1'b0;
    rob_all_retire_rt = '0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_cycle();
    $display("reset state matches the model");

    run_same_group();
    run_full_share(FILE_FP);
    run_full_share(FILE_INT);

    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      // Vary the mix in phases, one of them mostly moves of a few registers
      case ((n / 1000) % 3)
        1: begin
          knob_move_pct = 70;
          knob_reuse_pct = 50;
        end
        2: begin
          knob_move_pct = 15;
          knob_reuse_pct = 10;
        end
        default: begin
          knob_move_pct = 35;
          knob_reuse_pct = 30;
        end
      endcase
      random_group();
      run_cycle();
      if (n == RANDOM_CYCLES / 2) begin
        apply_reset();
        run_cycle();
        $display("reset in traffic at cycle %0d: state matches the model", cycle);
      end
      if (n % 4000 == 3999) begin
        $display("cycle %0d: %0d retired, %0d moves, %0d frees, %0d frees of shared registers",
                 cycle, stat_retired, stat_moves, stat_frees, stat_shared_frees);
      end
    end

    run_full_share(FILE_FP);

    $display(
        "%0d retired, %0d moves, %0d moves of constants, %0d frees, %0d of moved registers, %0d groups freeing several, highest counts %0d/%0d",
        stat_retired, stat_moves, stat_const_moves, stat_frees, stat_shared_frees,
        stat_group_frees, stat_max_count[0], stat_max_count[1]);
    if (stat_moves < 10000 || stat_const_moves < 100 || stat_shared_frees < 1000 ||
        stat_group_frees < 100 || stat_max_count[FILE_FP] != LREGS - 1) begin
      fail("too few moves, moves of constants, shared frees or full counts");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
