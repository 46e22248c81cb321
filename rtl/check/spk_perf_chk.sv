// Event counter checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

// The reset flag starts at zero from its declaration, as simulation-only checker state
// verilator lint_off PROCASSINIT

module spk_perf_chk
  import spk_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input perf_req_t                             csr_perf_req,
    input perf_rsp_t                             perf_csr_rsp,
    input perf_stall_t                           rat_perf_stall_rn2,
    input logic        [  COUNT_W-1:0]           rat_dq_take_rn1,
    input logic        [DEC_WIDTH-1:0]           rat_perf_const_rn1,
    input logic        [DEC_WIDTH-1:0]           rat_perf_move_rn1,
    input logic        [DEC_WIDTH-1:0]           rat_perf_move_exec_rn1,
    input logic                                  freeze_ct,
    input logic                                  clear_ct,
    input logic        [         22:0]           count_write_ct,
    input logic        [         22:0][     3:0] inc_ct,
    input logic        [         22:0][XLEN-1:0] perf_count_q
);

  localparam int NUM_COUNTERS = 23;
  localparam int CYCLES = 0;
  localparam int STALL_RN2_HELD = 6;
  localparam int STALL_ROB = 7;
  localparam int STALL_PREG = 8;
  localparam int STALL_CKPT = 9;
  localparam int STALL_LSQ = 18;
  localparam int STALL_SERIAL = 19;
  localparam int ELIM_CONST = 20;
  localparam int ELIM_MOVE = 21;
  localparam int MOVE_EXEC = 22;
  localparam logic [PERF_ADDR_W-1:0] ADDR_CTRL = 8'h00;
  localparam logic [PERF_ADDR_W-1:0] ADDR_FIRST_COUNTER = 8'h10;

  // Check only after a clock edge in reset, because the flops hold random
  // start values until then
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // Shadow of the accesses, taken only outside reset
  perf_req_t [1:0] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else begin
      shadow_q[0] <= csr_perf_req;
      shadow_q[1] <= shadow_q[0];
    end
  end

  // Answer every access exactly two cycles later, and nothing else
  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!checking) perf_csr_rsp.valid == shadow_q[1].valid);

  a_rsp_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !perf_csr_rsp.valid);

  // Return zero for writes, for idle cycles and for numbers outside the map
  a_rsp_write_zero :
  assert property (@(posedge clk) disable iff (!checking)
                   !shadow_q[1].valid || shadow_q[1].write |-> perf_csr_rsp.rdata == '0);

  a_rsp_unmapped_zero :
  assert property (@(posedge clk) disable iff (!checking)
                   shadow_q[1].addr != ADDR_CTRL &&
                   (shadow_q[1].addr < ADDR_FIRST_COUNTER ||
                    shadow_q[1].addr >= ADDR_FIRST_COUNTER + PERF_ADDR_W'(NUM_COUNTERS))
                   |-> perf_csr_rsp.rdata == '0);

  a_rsp_ctrl_fields :
  assert property (@(posedge clk) disable iff (!checking)
                   shadow_q[1].addr == ADDR_CTRL |-> perf_csr_rsp.rdata[XLEN-1:1] == '0);

  // Return the counter as it stood in the cycle the access was decoded
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    a_rsp_value :
    assert property (@(posedge clk) disable iff (!checking)
                     shadow_q[0].valid && !shadow_q[0].write &&
                     shadow_q[0].addr == ADDR_FIRST_COUNTER + PERF_ADDR_W'(c)
                     |=> perf_csr_rsp.rdata == $past(
        perf_count_q[c]
    ));

    // Add the increment when counting, hold when frozen
    a_count_step :
    assert property (@(posedge clk) disable iff (!checking)
                     !clear_ct && !count_write_ct[c]
                     |=> perf_count_q[c] == $past(
        perf_count_q[c]
    ) + (($past(
        freeze_ct
    )) ? '0 : XLEN'($past(
        inc_ct[c]
    ))));

    a_count_write :
    assert property (@(posedge clk) disable iff (!checking)
                     count_write_ct[c] && !clear_ct |=>
                     perf_count_q[c] == $past(
        shadow_q[0].wdata
    ) + (($past(
        freeze_ct
    )) ? '0 : XLEN'($past(
        inc_ct[c]
    ))));

    a_count_clear :
    assert property (@(posedge clk) disable iff (!checking) clear_ct |=> perf_count_q[c] == (($past(
        freeze_ct
    )) ? '0 : XLEN'($past(
        inc_ct[c]
    ))));
  end

  // Decode writes only from registered accesses
  a_write_decode :
  assert property (@(posedge clk) disable iff (!checking)
                   count_write_ct != '0 |-> shadow_q[0].valid && shadow_q[0].write &&
                   $onehot(
      count_write_ct
  ));

  // Count one cycle per cycle
  a_cycle_inc :
  assert property (@(posedge clk) disable iff (!checking) inc_ct[CYCLES] <= 4'd1);

  // Give at most one rename stall reason
  a_stall_onehot :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(rat_perf_stall_rn2));

  // Count each reason in its own stall counter only
  a_stall_inc :
  assert property (@(posedge clk) disable iff (!checking)
                   inc_ct[STALL_RN2_HELD] == 4'(rat_perf_stall_rn2.rn2_held) &&
                   inc_ct[STALL_ROB] == 4'(rat_perf_stall_rn2.rob) &&
                   inc_ct[STALL_PREG] == 4'(rat_perf_stall_rn2.preg) &&
                   inc_ct[STALL_CKPT] == 4'(rat_perf_stall_rn2.ckpt) &&
                   inc_ct[STALL_LSQ] == 4'(rat_perf_stall_rn2.lsq) &&
                   inc_ct[STALL_SERIAL] == 4'(rat_perf_stall_rn2.serial));

  // Count the eliminated micro-ops of the taken slots, one cycle later
  a_elim_taken :
  assert property (@(posedge clk) disable iff (!checking)
                   (rat_perf_const_rn1 >> rat_dq_take_rn1) == '0)
  else $error("%m: eliminated slot %b beyond the %0d taken", rat_perf_const_rn1, rat_dq_take_rn1);

  a_elim_inc :
  assert property (@(posedge clk) disable iff (!checking)
                   1'b1 |=> inc_ct[ELIM_CONST] == 4'($countones(
      $past(rat_perf_const_rn1)
  )));

  // Count the eliminated and the executed moves of the taken slots the same way
  a_move_taken :
  assert property (@(posedge clk) disable iff (!checking)
                   ((rat_perf_move_rn1 | rat_perf_move_exec_rn1) >> rat_dq_take_rn1) == '0)
  else
    $error("%m: move slot %b or %b beyond the %0d taken", rat_perf_move_rn1,
           rat_perf_move_exec_rn1, rat_dq_take_rn1);

  a_move_one_kind :
  assert property (@(posedge clk) disable iff (!checking)
                   (rat_perf_move_rn1 & rat_perf_move_exec_rn1) == '0);

  a_move_inc :
  assert property (@(posedge clk) disable iff (!checking)
                   1'b1 |=> inc_ct[ELIM_MOVE] == 4'($countones(
      $past(rat_perf_move_rn1)
  )) && inc_ct[MOVE_EXEC] == 4'($countones(
      $past(rat_perf_move_exec_rn1)
  )));

endmodule

bind spk_perf spk_perf_chk u_perf_chk (.*);
