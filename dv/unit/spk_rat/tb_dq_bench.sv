// Decode queue bench

module tb_dq_bench
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER,
    parameter int CYCLES = 24000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int ENTRIES = CFG.dq_entries;

  logic                              dec_dq_valid_dq;
  dec_group_t                        dec_dq_group_dq;
  logic                              dq_dec_ready_dq;
  resolve_t   [NUM_BRANCH_PORTS-1:0] bru_dq_resolve_ex;
  restore_t                          rcv_all_restore_rs;
  dec_uop_t   [       DEC_WIDTH-1:0] dq_rat_head_rn1;
  logic       [         COUNT_W-1:0] rat_dq_take_rn1;

  spk_decode_queue #(
      .CFG(CFG)
  ) u_decode_queue (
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

  // Reference state
  dec_uop_t m_q                     [$];
  bit       m_ready;
  bit       m_discard;
  bit       m_holdoff;
  bit       m_mispredict_seen;
  bit       m_restore_seen;
  int       m_ftag;
  int       cycle;
  int       kept;
  int       dropped;
  int       offer_pct;
  int       take_pct;
  bit       in_reset;
  bit       first_after_reset;

  // Scenario counters
  int       cov_restore_keep;
  int       cov_discard_drop;
  int       cov_holdoff_drop;
  int       cov_restore_in_discard;
  int       cov_full;
  int       cov_ready_by_mispredict;
  int       cov_reset_mid;
  int       cov_first_after_reset;

  task automatic fail(string msg);
    $display("TEST FAILED: decode queue cycle %0d: %s", cycle, msg);
    $fatal(1, "decode queue bench mismatch");
  endtask

  task automatic model_reset();
    m_q.delete();
    m_ready = 1;
    m_discard = 0;
    m_holdoff = 0;
    m_mispredict_seen = 0;
    m_restore_seen = 0;
  endtask

  task automatic drive_idle();
    dec_dq_valid_dq = 1'b0;
    dec_dq_group_dq = '0;
    bru_dq_resolve_ex = '0;
    rcv_all_restore_rs = '0;
    rat_dq_take_rn1 = '0;
  endtask

  function automatic dec_uop_t gen_uop();
    dec_uop_t uop;
    uop = '0;
    uop.valid = 1'b1;
    uop.uclass = uclass_e'($urandom_range(12, 0));
    uop.func = FUNC_W'($urandom);
    uop.src[0] = '{RC_INT, LREG_W'($urandom)};
    uop.src[1] = '{RC_FP, LREG_W'($urandom)};
    uop.dst = '{RC_INT, LREG_W'($urandom)};
    uop.imm = $urandom;
    uop.ftag = FTAG_W'(m_ftag);
    uop.exc_valid = $urandom_range(1, 0);
    uop.exc_cause = CAUSE_W'($urandom);
    m_ftag++;
    return uop;
  endfunction

  // Drive a cycle, check the outputs, then advance the reference to the clock edge
  task automatic step();
    int count;
    int take;
    bit restore;
    bit mispredict_restore;
    bit mispredict;
    bit handshake;
    bit keep;

    // A registered mispredict restores in the next cycle unless a restore just flushed it
    restore = m_mispredict_seen && (!m_restore_seen || $urandom_range(1, 0) == 1);
    restore |= $urandom_range(99, 0) < 2;
    mispredict_restore = restore && m_mispredict_seen && $urandom_range(99, 0) < 80;
    rcv_all_restore_rs = '0;
    rcv_all_restore_rs.valid = restore;
    rcv_all_restore_rs.kind = mispredict_restore ? RK_MISPREDICT : rkind_e'($urandom_range(5, 1));
    rcv_all_restore_rs.slot = CKPT_W'($urandom);

    // Resolutions, some of them mispredicting
    bru_dq_resolve_ex = '0;
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      bru_dq_resolve_ex[b].valid = $urandom_range(99, 0) < 20;
      bru_dq_resolve_ex[b].mispredict = bru_dq_resolve_ex[b].valid && $urandom_range(99, 0) < 10;
      bru_dq_resolve_ex[b].rob = '{wrap: 1'($urandom), idx: ROB_W'($urandom)};
    end
    mispredict = (bru_dq_resolve_ex[0].valid && bru_dq_resolve_ex[0].mispredict) ||
        (bru_dq_resolve_ex[1].valid && bru_dq_resolve_ex[1].mispredict);

    // Offered group with a valid prefix, always one in the first cycle after reset
    dec_dq_valid_dq = $urandom_range(99, 0) < offer_pct || first_after_reset;
    dec_dq_group_dq = '0;
    count = ($urandom_range(99, 0) < 70) ? DEC_WIDTH : $urandom_range(DEC_WIDTH, 0);
    if (first_after_reset) count = DEC_WIDTH;
    for (int s = 0; s < count; s++) dec_dq_group_dq.uop[s] = gen_uop();
    dec_dq_group_dq.new_stream = $urandom_range(99, 0) < ((m_discard || restore) ? 40 : 10);

    // Rename takes a random part of the head, nothing in a restore cycle
    take = (m_q.size() < DEC_WIDTH) ? m_q.size() : DEC_WIDTH;
    if ($urandom_range(99, 0) >= take_pct) take = $urandom_range(take, 0);
    if (restore) take = 0;
    rat_dq_take_rn1 = COUNT_W'(take);

    #1;
    if (first_after_reset && dec_dq_valid_dq && dq_dec_ready_dq) cov_first_after_reset++;
    first_after_reset = 0;

    // Outputs
    if (dq_dec_ready_dq != m_ready)
      fail($sformatf("ready %0b, expected %0b", dq_dec_ready_dq, m_ready));
    for (int s = 0; s < DEC_WIDTH; s++) begin
      dec_uop_t exp;
      exp = (s < m_q.size()) ? m_q[s] : '0;
      if (dq_rat_head_rn1[s] != exp) begin
        fail($sformatf(
             "head slot %0d: valid %0b ftag %0d, expected valid %0b ftag %0d",
             s,
             dq_rat_head_rn1[s].valid,
             dq_rat_head_rn1[s].ftag,
             exp.valid,
             exp.ftag
             ));
      end
    end
    if (!m_ready) cov_full++;
    if (m_ready && m_q.size() > ENTRIES - DEC_WIDTH) cov_ready_by_mispredict++;

    // Keep rule
    handshake = dec_dq_valid_dq && m_ready;
    if (restore) begin
      keep = handshake && mispredict_restore && dec_dq_group_dq.new_stream;
      if (m_discard) cov_restore_in_discard++;
      if (keep) cov_restore_keep++;
    end else if (m_discard) begin
      keep = handshake && dec_dq_group_dq.new_stream && !m_holdoff;
      if (handshake && !keep) cov_discard_drop++;
      if (handshake && dec_dq_group_dq.new_stream && m_holdoff) cov_holdoff_drop++;
    end else begin
      keep = handshake;
    end

    // Queue update
    if (restore) m_q.delete();
    repeat (take) void'(m_q.pop_front());
    if (keep) begin
      for (int s = 0; s < count; s++) m_q.push_back(dec_dq_group_dq.uop[s]);
      kept += count;
    end else if (handshake) begin
      dropped += count;
    end
    if (m_q.size() > ENTRIES) fail($sformatf("queue overflow to %0d entries", m_q.size()));

    m_discard = (restore || m_discard) ? !keep : 0;
    m_holdoff = restore && !mispredict_restore;
    m_ready = m_q.size() <= ENTRIES - DEC_WIDTH || mispredict;
    m_mispredict_seen = mispredict;
    m_restore_seen = restore;
  endtask

  initial begin
    done = 0;
    cycle = 0;
    kept = 0;
    dropped = 0;
    m_ftag = 0;
    drive_idle();
    model_reset();
    while (cycle < CYCLES) begin
      @(negedge clk);
      if (!rst_n) begin
        if (cycle > 0 && !in_reset) cov_reset_mid++;
        in_reset = 1;
        drive_idle();
        model_reset();
        continue;
      end
      in_reset = 0;

      // Vary the pressure: a slow consumer fills the queue
      if (cycle % 2000 == 0) begin
        offer_pct = $urandom_range(100, 50);
        take_pct  = $urandom_range(90, 20);
        $display("[decode queue] cycle %0d: offer %0d%%, full take %0d%%", cycle, offer_pct,
                 take_pct);
      end
      step();
      cycle++;
      if (cycle % 4000 == 0) begin
        $display("[decode queue] cycle %0d: %0d micro-ops kept, %0d dropped", cycle, kept, dropped);
      end
    end
    report();
    done = 1;
  end

  always @(posedge rst_n) first_after_reset = 1;

  task automatic report();
    string missing;
    missing = "";
    $display("[decode queue] scenarios:");
    $display("  new-stream group kept in the restore cycle:     %0d", cov_restore_keep);
    $display("  group dropped while discarding:                 %0d", cov_discard_drop);
    $display("  new-stream group dropped after a restore:       %0d", cov_holdoff_drop);
    $display("  restore while discarding:                       %0d", cov_restore_in_discard);
    $display("  cycles with ready low (queue full):             %0d", cov_full);
    $display("  ready held high by a mispredict:                %0d", cov_ready_by_mispredict);
    $display("  reset in mid-traffic:                           %0d", cov_reset_mid);
    $display("  group accepted in the first cycle after reset:  %0d", cov_first_after_reset);
    if (cov_restore_keep == 0) missing = {missing, " restore-keep"};
    if (cov_discard_drop == 0) missing = {missing, " discard"};
    if (cov_holdoff_drop == 0) missing = {missing, " holdoff"};
    if (cov_restore_in_discard == 0) missing = {missing, " restore-in-discard"};
    if (cov_full == 0) missing = {missing, " full"};
    if (cov_ready_by_mispredict == 0) missing = {missing, " mispredict-ready"};
    if (cov_reset_mid == 0 || cov_first_after_reset == 0) missing = {missing, " reset"};
    if (missing != "") begin
      $display("TEST FAILED: decode queue scenarios not reached:%s", missing);
      $fatal(1, "decode queue coverage");
    end
    $display("[decode queue] %0d cycles, %0d micro-ops kept, %0d dropped", cycle, kept, dropped);
  endtask

endmodule
