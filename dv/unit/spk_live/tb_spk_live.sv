// Write filter directed testbench

`timescale 1ns / 1ps

module tb_spk_live;
  import spk_pkg::*;

  localparam cfg_t CFG = CFG_SERVER;

  logic                             clk;
  logic                             rst_n;
  ren_uop_t     [    DEC_WIDTH-1:0] rat_all_group_rn2;
  logic                             arb_rat_stall_rn2;
  close_t                           rat_live_close_rn2;
  retire_t      [    RET_WIDTH-1:0] rob_all_retire_rt;
  ckpt_commit_t                     rob_all_commit_rt;
  logic         [       CKPT_W-1:0] rat_rcv_committed_rt;
  restore_t                         rcv_all_restore_rs;
  logic                             rcv_all_precise_rt;
  result_t      [NUM_INT_BUSES-1:0] byp_all_int_wb;
  result_t      [ NUM_FP_BUSES-1:0] byp_all_fp_wb;
  logic         [NUM_INT_BUSES-1:0] live_prf_int_keep_wb;
  logic         [ NUM_FP_BUSES-1:0] live_prf_fp_keep_wb;
  logic         [    MAX_PREGS-1:0] live_fl_int_retire_map_rt;
  logic         [    MAX_PREGS-1:0] live_fl_fp_retire_map_rt;

  spk_live #(
      .CFG(CFG)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rat_all_group_rn2        (rat_all_group_rn2),
      .arb_rat_stall_rn2        (arb_rat_stall_rn2),
      .rat_live_close_rn2       (rat_live_close_rn2),
      .rob_all_retire_rt        (rob_all_retire_rt),
      .rob_all_commit_rt        (rob_all_commit_rt),
      .rat_rcv_committed_rt     (rat_rcv_committed_rt),
      .rcv_all_restore_rs       (rcv_all_restore_rs),
      .rcv_all_precise_rt       (rcv_all_precise_rt),
      .byp_all_int_wb           (byp_all_int_wb),
      .byp_all_fp_wb            (byp_all_fp_wb),
      .live_prf_int_keep_wb     (live_prf_int_keep_wb),
      .live_prf_fp_keep_wb      (live_prf_fp_keep_wb),
      .live_fl_int_retire_map_rt(live_fl_int_retire_map_rt),
      .live_fl_fp_retire_map_rt (live_fl_fp_retire_map_rt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int checks;
  int step;

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (step %0d)", message, step);
    $fatal(1, message);
  endfunction

  // Return every input to idle at the start of a cycle
  task automatic idle();
    rat_all_group_rn2 = '0;
    arb_rat_stall_rn2 = 1'b0;
    rat_live_close_rn2 = '{valid: 1'b0, slot: CKPT_W'($urandom)};
    rob_all_retire_rt = '0;
    rob_all_commit_rt = '0;
    rcv_all_restore_rs = '0;
    rcv_all_precise_rt = 1'b0;
    byp_all_int_wb = '0;
    byp_all_fp_wb = '0;
  endtask

  task automatic group_op(input int s, input rclass_e rclass, input int dst, input int prev,
                          input int bound, input bit ckpt_valid, input int ckpt);
    rat_all_group_rn2[s].valid = 1'b1;
    rat_all_group_rn2[s].dst.rclass = rclass;
    rat_all_group_rn2[s].dst.idx = PREG_W'(dst);
    rat_all_group_rn2[s].prev = PREG_W'(prev);
    rat_all_group_rn2[s].bound = CKPT_W'(bound);
    rat_all_group_rn2[s].ckpt_valid = ckpt_valid;
    rat_all_group_rn2[s].ckpt = CKPT_W'(ckpt);
  endtask

  task automatic retire_op(input int k, input int dst, input int lreg, input int prev);
    rob_all_retire_rt[k].valid = 1'b1;
    rob_all_retire_rt[k].dst.rclass = RC_INT;
    rob_all_retire_rt[k].dst.idx = PREG_W'(dst);
    rob_all_retire_rt[k].dst_lreg = LREG_W'(lreg);
    rob_all_retire_rt[k].prev = PREG_W'(prev);
  endtask

  task automatic write_int(input int bus, input int preg);
    byp_all_int_wb[bus].valid = 1'b1;
    byp_all_int_wb[bus].dst.rclass = RC_INT;
    byp_all_int_wb[bus].dst.idx = PREG_W'(preg);
    byp_all_int_wb[bus].value = {$urandom, $urandom};
  endtask

  task automatic write_fp(input int bus, input int preg);
    byp_all_fp_wb[bus].valid = 1'b1;
    byp_all_fp_wb[bus].dst.rclass = RC_FP;
    byp_all_fp_wb[bus].dst.idx = PREG_W'(preg);
    byp_all_fp_wb[bus].value = {$urandom, $urandom};
  endtask

  // Compare the filter outputs of this cycle after the inputs settle
  task automatic expect_keep(input logic [NUM_INT_BUSES-1:0] int_keep,
                             input logic [NUM_FP_BUSES-1:0] fp_keep, input string what);
    #1;
    if (live_prf_int_keep_wb !== int_keep || live_prf_fp_keep_wb !== fp_keep) begin
      fail($sformatf(
           "%s: keep int %b fp %b, expected int %b fp %b",
           what,
           live_prf_int_keep_wb,
           live_prf_fp_keep_wb,
           int_keep,
           fp_keep
           ));
    end
    checks++;
    $display("step %0d: %s", step, what);
  endtask

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
    idle();
    step++;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_live: seed %0d", seed);
    checks = 0;
    step = 0;
    rat_rcv_committed_rt = '0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset names the architectural registers only
    write_int(0, 5);
    write_int(1, 40);
    write_int(2, 0);
    write_fp(0, 31);
    write_fp(1, 32);
    expect_keep(6'b000101, 4'b0001, "reset map kept, unnamed registers filtered");
    for (int p = 0; p < MAX_PREGS; p++) begin
      if (live_fl_int_retire_map_rt[p] !== (p < 32) || live_fl_fp_retire_map_rt[p] !== (p < 32)) begin
        fail($sformatf("retirement map bit %0d after reset", p));
      end
    end
    next_cycle();

    // x5 moves to p40, which the speculative map then names
    group_op(0, RC_INT, 40, 5, 0, 1'b0, 0);
    write_int(3, 5);
    expect_keep(6'b001000, 4'b0000, "write to the old x5 in the cycle x5 is renamed is kept");
    next_cycle();
    write_int(0, 40);
    write_int(1, 5);
    expect_keep(6'b000011, 4'b0000, "new x5 kept, old x5 still named by the committed slot");
    next_cycle();

    // Rename and retire x13, so the committed slot alone names p13, then fire a group
    // without a checkpoint, which must leave the committed column alone
    group_op(0, RC_INT, 46, 13, 0, 1'b0, 0);
    next_cycle();
    retire_op(0, 46, 13, 13);
    next_cycle();
    group_op(0, RC_INT, 47, 14, 0, 1'b0, 0);
    next_cycle();
    write_int(0, 13);
    write_int(1, 46);
    expect_keep(6'b000011, 4'b0000, "register named only by the committed slot stays kept");
    next_cycle();

    // Branch with a checkpoint in slot 0 and a rewrite of x5 in slot 1 of one group
    group_op(0, RC_NONE, 0, 0, 0, 1'b1, 1);
    group_op(1, RC_INT, 41, 40, 1, 1'b0, 0);
    write_int(2, 40);
    expect_keep(6'b000100, 4'b0000, "write to a register copied by a checkpoint taken this cycle");
    next_cycle();
    write_int(2, 40);
    write_int(4, 41);
    expect_keep(6'b010100, 4'b0000, "register named only by the new checkpoint stays kept");
    next_cycle();

    // Rewrite x5 again with no checkpoint, so p41 ends up named by nothing
    group_op(0, RC_INT, 42, 41, 1, 1'b0, 0);
    write_int(5, 41);
    expect_keep(6'b100000, 4'b0000, "write in the renaming cycle uses the start-of-cycle masks");
    next_cycle();
    write_int(5, 41);
    write_int(0, 42);
    expect_keep(6'b000001, 4'b0000, "register named by no column is filtered");
    next_cycle();

    // Precise mode keeps every write
    rcv_all_precise_rt = 1'b1;
    write_int(5, 41);
    write_fp(3, 100);
    expect_keep(6'b100000, 4'b1000, "precise mode filters nothing");
    next_cycle();

    // Restore slot 1: x5 is p40 again and p42 is named by nothing
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(1);
    group_op(0, RC_INT, 43, 40, 1, 1'b0, 0);
    write_int(1, 42);
    expect_keep(6'b000010, 4'b0000, "restore cycle filters on the start-of-cycle masks");
    next_cycle();
    write_int(1, 42);
    write_int(2, 40);
    write_int(3, 43);
    expect_keep(6'b000100, 4'b0000, "restore brings back slot 1 and drops the group it cancelled");
    next_cycle();

    // A checkpoint taken in slot 2 while rename is idle copies the speculative map,
    // and the next group is bound to it
    rat_live_close_rn2 = '{valid: 1'b1, slot: CKPT_W'(2)};
    next_cycle();
    group_op(0, RC_INT, 44, 40, 2, 1'b0, 0);
    write_int(0, 44);
    expect_keep(6'b000000, 4'b0000, "register allocated this cycle is not named yet");
    next_cycle();
    group_op(0, RC_INT, 45, 44, 2, 1'b0, 0);
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(2);
    next_cycle();
    write_int(0, 44);
    write_int(1, 40);
    write_int(2, 45);
    expect_keep(6'b000010, 4'b0000, "restore of the idle checkpoint in slot 2 brings back p40");
    next_cycle();

    // Retire the x5 rewrites, commit slot 1, then restore the retirement map
    retire_op(0, 40, 5, 5);
    rob_all_retire_rt[1].valid = 1'b1;
    rob_all_commit_rt.valid[0] = 1'b1;
    rob_all_commit_rt.slot[0]  = CKPT_W'(1);
    next_cycle();
    rat_rcv_committed_rt = CKPT_W'(1);
    write_int(0, 5);
    expect_keep(6'b000000, 4'b0000, "old x5 freed by retire and commit is filtered");
    if (live_fl_int_retire_map_rt[5] !== 1'b0 || live_fl_int_retire_map_rt[40] !== 1'b1) begin
      fail("retirement map does not follow the retire of x5");
    end
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.retire_map = 1'b1;
    next_cycle();
    write_int(0, 40);
    write_int(1, 45);
    write_int(2, 44);
    expect_keep(6'b000001, 4'b0000, "retirement-map restore names the retired x5 only");
    next_cycle();

    // Restore the committed slot after the retirement-map restore
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(1);
    next_cycle();
    write_int(0, 40);
    write_int(1, 45);
    expect_keep(6'b000001, 4'b0000, "committed slot matches the retirement map");
    next_cycle();

    // Rename x6 and take a checkpoint in slot 2, rename x6 again, then squash slot 2.
    // The old column of slot 2 must not keep p50 named.
    group_op(0, RC_INT, 50, 6, 1, 1'b0, 0);
    group_op(1, RC_NONE, 0, 0, 1, 1'b1, 2);
    next_cycle();
    group_op(0, RC_INT, 51, 50, 2, 1'b0, 0);
    next_cycle();
    write_int(0, 50);
    expect_keep(6'b000001, 4'b0000, "register named only by checkpoint slot 2 is kept");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(1);
    next_cycle();
    write_int(0, 50);
    write_int(1, 51);
    write_int(2, 6);
    expect_keep(6'b000100, 4'b0000, "column of a squashed checkpoint names nothing");
    next_cycle();

    // One group takes checkpoints in slots 2, 3 and 4 at positions 0, 2 and 4, and renames
    // between and after them, so each column differs. p64 is named by the third column alone.
    group_op(0, RC_INT, 60, 7, 1, 1'b1, 2);
    group_op(1, RC_INT, 61, 8, 2, 1'b0, 0);
    group_op(2, RC_INT, 62, 9, 2, 1'b1, 3);
    group_op(3, RC_INT, 63, 60, 3, 1'b0, 0);
    group_op(4, RC_INT, 64, 10, 3, 1'b1, 4);
    group_op(5, RC_INT, 65, 64, 4, 1'b0, 0);
    write_int(0, 64);
    write_int(1, 60);
    write_int(2, 7);
    expect_keep(6'b000100, 4'b0000,
                "write to a register of the third column taken this cycle is filtered");
    next_cycle();
    write_int(0, 64);
    write_int(1, 60);
    write_int(2, 63);
    write_int(3, 66);
    write_int(4, 65);
    expect_keep(6'b010111, 4'b0000, "three columns written in one cycle keep their registers");
    next_cycle();

    // Restore each of the three checkpoints, youngest first
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(4);
    next_cycle();
    write_int(0, 64);
    write_int(1, 65);
    write_int(2, 63);
    write_int(3, 60);
    expect_keep(6'b001101, 4'b0000, "third column holds the map after its own micro-op");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(3);
    next_cycle();
    write_int(0, 64);
    write_int(1, 63);
    write_int(2, 62);
    write_int(3, 60);
    write_int(4, 61);
    expect_keep(6'b011100, 4'b0000, "second column holds the map after its own micro-op");
    next_cycle();
    rcv_all_restore_rs.valid = 1'b1;
    rcv_all_restore_rs.slot  = CKPT_W'(2);
    next_cycle();
    write_int(0, 62);
    write_int(1, 61);
    write_int(2, 60);
    write_int(3, 64);
    expect_keep(6'b000100, 4'b0000, "first column holds the map after its own micro-op");
    next_cycle();

    $display("%0d filter checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
