// Dispatch and load-store queue indices

module spk_dispatch
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Load-store queue allocation in RN2
    input  ren_uop_t [DEC_WIDTH-1:0]           rat_all_group_rn2,
    input  logic                               arb_rat_stall_rn2,
    output logic     [DEC_WIDTH-1:0][LQ_W-1:0] dsp_arb_lq_rn2,
    output logic     [DEC_WIDTH-1:0][SQ_W-1:0] dsp_arb_sq_rn2,
    output logic     [       LQ_W:0]           dsp_rat_lq_free_rn1,
    output logic     [       SQ_W:0]           dsp_rat_sq_free_rn1,
    input  credit_t                            lsu_dsp_credit_rt,
    input  commit_t                            rob_dsp_commit_rt,

    // Group from the register read
    input  ren_uop_t [DEC_WIDTH-1:0]                        arb_dsp_group_rr,
    input  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0]           arb_dsp_load_rr,
    input  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] prf_dsp_int_value_rr,
    input  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] prf_dsp_fp_value_rr,
    input  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] byp_dsp_value_rr,
    output logic                                            dsp_arb_stall_rr,

    // Queue write
    input  opnd_t     [ DEC_WIDTH-1:0][      NUM_SRC-1:0] rdy_dsp_opnd_ds,
    output logic      [ DEC_WIDTH-1:0]                    dsp_all_adv_ds,
    output iq_write_t [NUM_QUEUES-1:0][MAX_IQ_WRITES-1:0] dsp_iq_write_ds,
    input  logic      [NUM_QUEUES-1:0][     IQ_OCC_W-1:0] iq_dsp_count_ds,

    // Recovery
    output logic     [LQ_W-1:0] dsp_rcv_lq_tail_rs,
    output logic     [SQ_W-1:0] dsp_rcv_sq_tail_rs,
    input  restore_t            rcv_all_restore_rs
);

  localparam int PTR_W = (LQ_W > SQ_W) ? LQ_W : SQ_W;
  localparam int CNT_W = $clog2(DEC_WIDTH + 1);
  localparam int WRITE_ROOM_W = $clog2(MAX_IQ_WRITES + 1);
  localparam int NUM_LSQ = 2;
  localparam int LSQ_LOAD = 0;
  localparam int LSQ_STORE = 1;
  localparam int unsigned CKPT_SLOTS = CFG.ckpt_slots;

  typedef struct packed {
    logic wrap;
    logic [PTR_W-1:0] idx;
  } lsq_ptr_t;

  typedef struct packed {
    logic valid;
    logic [CKPT_W-1:0] slot;
  } last_ckpt_t;

  function automatic logic has_queue(uclass_e uclass, logic exc_valid);
    return !exc_valid && uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_MUL, UC_DIV,
                                        UC_LOAD, UC_STORE, UC_FPU, UC_FDIV, UC_F2I, UC_SYS};
  endfunction

  // Queue of every class that has only one
  function automatic queue_e fixed_queue(uclass_e uclass);
    case (uclass)
      UC_MUL, UC_DIV, UC_F2I: return Q_IB;
      UC_LOAD: return Q_LD;
      UC_STORE: return Q_ST;
      UC_FPU, UC_FDIV: return Q_FP;
      default: return Q_IA;
    endcase
  endfunction

  // Write slots a queue can take this cycle
  function automatic logic [WRITE_ROOM_W-1:0] queue_room(queue_e queue, logic [IQ_OCC_W-1:0] count);
    int free;
    free = int'(queue_entries(CFG, queue)) - int'(count);
    if (free <= 0) return '0;
    if (free < int'(queue_writes(queue))) return WRITE_ROOM_W'(free);
    return WRITE_ROOM_W'(queue_writes(queue));
  endfunction

  // Pointer arithmetic with a wrap bit, entries need not be a power of two
  function automatic lsq_ptr_t ptr_add(lsq_ptr_t ptr, logic [CNT_W-1:0] count,
                                       logic [PTR_W:0] entries);
    lsq_ptr_t result;
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr.idx} + (PTR_W + 1)'(count);
    if (sum >= entries) begin
      result.idx  = PTR_W'(sum - entries);
      result.wrap = ~ptr.wrap;
    end else begin
      result.idx  = sum[PTR_W-1:0];
      result.wrap = ptr.wrap;
    end
    return result;
  endfunction

  function automatic logic [PTR_W:0] ptr_distance(lsq_ptr_t newer, lsq_ptr_t older,
                                                  logic [PTR_W:0] entries);
    if (newer.wrap == older.wrap) return {1'b0, newer.idx} - {1'b0, older.idx};
    return {1'b0, newer.idx} + entries - {1'b0, older.idx};
  endfunction

  // RR operands and DS register
  logic       [ DEC_WIDTH-1:0][     NUM_SRC-1:0][ XLEN-1:0] operand_rr;
  logic       [ DEC_WIDTH-1:0][     NUM_SRC-1:0][ XLEN-1:0] operand_q;
  logic       [ DEC_WIDTH-1:0]                              valid_ds;
  ren_uop_t   [ DEC_WIDTH-1:0]                              uop_ds;
  logic       [ DEC_WIDTH-1:0][     NUM_SRC-1:0][ XLEN-1:0] value_ds;
  logic       [ DEC_WIDTH-1:0]                              valid_rr;
  logic                                                     load_ds;

  // Steering
  logic       [ DEC_WIDTH-1:0]                              queued_ds;
  logic       [ DEC_WIDTH-1:0]                              alu_ds;
  logic       [ DEC_WIDTH-1:0]                              alu_other_ds;
  logic                                                     ib_emptier_ds;
  logic                                                     alternate_ds;
  logic       [ DEC_WIDTH-1:0][  NUM_QUEUES-1:0]            target_ds;
  logic       [ DEC_WIDTH-1:0][  NUM_QUEUES-1:0][CNT_W-1:0] arrival_ds;
  logic       [NUM_QUEUES-1:0][WRITE_ROOM_W-1:0]            room_ds;
  logic       [ DEC_WIDTH-1:0]                              fits_ds;
  logic       [ DEC_WIDTH-1:0]                              adv_ds;
  iq_uop_t    [ DEC_WIDTH-1:0]                              iq_uop_ds;

  // Load-store queue state
  logic       [ DEC_WIDTH-1:0]                              valid_rn2;
  logic                                                     fire_rn2;
  logic                                                     use_retired_rs;
  logic                                                     close_write_rn2;
  last_ckpt_t                                               last_ckpt_rn2;
  lsq_ptr_t   [   NUM_LSQ-1:0]                              tail_rn2;
  logic       [   NUM_LSQ-1:0][   DEC_WIDTH-1:0][PTR_W-1:0] index_rn2;
  logic       [   NUM_LSQ-1:0][         PTR_W:0]            free_rn1;

  // Keep every RR operand from the cycle its bank or history read is routed
  // The routes last one cycle, so later cycles of a held RR group and the
  // second cycle of a split read take the operand register.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        operand_rr[s][i] = arb_dsp_load_rr[s][i] ?
            (prf_dsp_int_value_rr[s][i] | prf_dsp_fp_value_rr[s][i] | byp_dsp_value_rr[s][i]) :
            operand_q[s][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        if (arb_dsp_load_rr[s][i]) operand_q[s][i] <= operand_rr[s][i];
      end
    end
  end

  // Take the RR group when DS passes its whole group on
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) valid_rr[s] = arb_dsp_group_rr[s].valid;
  end

  assign load_ds = |valid_rr && !dsp_arb_stall_rr && !rcv_all_restore_rs.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ds <= '0;
    end else if (rcv_all_restore_rs.valid) begin
      valid_ds <= '0;
    end else if (load_ds) begin
      for (int s = 0; s < DEC_WIDTH; s++) valid_ds[s] <= arb_dsp_group_rr[s].valid;
    end else begin
      valid_ds <= valid_ds & ~adv_ds;
    end
  end

  // Capture the payload and the operands of the ready sources
  always_ff @(posedge clk) begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (load_ds && arb_dsp_group_rr[s].valid) begin
        uop_ds[s] <= arb_dsp_group_rr[s];
        for (int i = 0; i < NUM_SRC; i++) begin
          if (arb_dsp_group_rr[s].src[i].ready && !arb_dsp_group_rr[s].src[i].zero) begin
            value_ds[s][i] <= operand_rr[s][i];
          end
        end
      end
    end
  end

  // Classify the slots
  // An ALU micro-op with an odd number of older ALU micro-ops in DS takes the
  // queue that is not the emptier one. An eliminated micro-op takes no queue and
  // advances with its group, as a UC_NOP does.
  always_comb begin
    logic older_odd;
    older_odd = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      queued_ds[s] = valid_ds[s] && !uop_ds[s].elim &&
          has_queue(uop_ds[s].uclass, uop_ds[s].exc_valid);
      alu_ds[s] = queued_ds[s] && uop_ds[s].uclass == UC_ALU;
      alu_other_ds[s] = older_odd;
      older_odd = older_odd ^ alu_ds[s];
    end
  end

  // Pick the emptier of IA and IB, IA on a tie
  assign ib_emptier_ds = iq_dsp_count_ds[Q_IB] < iq_dsp_count_ds[Q_IA];

  // Send every ALU micro-op to the emptier queue while the other takes no write, so that
  // alternation never parks a group behind a full queue
  assign alternate_ds  = room_ds[Q_IA] != '0 && room_ds[Q_IB] != '0;

  // Steer each slot to one queue
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      target_ds[s] = '0;
      if (alu_ds[s]) begin
        target_ds[s][Q_IB] = ib_emptier_ds ^ (alu_other_ds[s] && alternate_ds);
        target_ds[s][Q_IA] = !(ib_emptier_ds ^ (alu_other_ds[s] && alternate_ds));
      end else if (queued_ds[s]) begin
        target_ds[s][fixed_queue(uop_ds[s].uclass)] = 1'b1;
      end
    end
  end

  // Count the free write slots of every queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      room_ds[q] = queue_room(queue_e'(q), iq_dsp_count_ds[q]);
    end
  end

  // Order the arrivals of each queue and keep them within its free slots
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        arrival_ds[s][q] = '0;
        for (int o = 0; o < s; o++) begin
          arrival_ds[s][q] = arrival_ds[s][q] + CNT_W'(target_ds[o][q]);
        end
      end
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      fits_ds[s] = !queued_ds[s];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (target_ds[s][q] && arrival_ds[s][q] < CNT_W'(room_ds[q])) fits_ds[s] = 1'b1;
      end
    end
  end

  // Advance the prefix of slots that fit
  always_comb begin
    logic older_fit;
    older_fit = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      older_fit = older_fit && fits_ds[s];
      adv_ds[s] = valid_ds[s] && older_fit;
    end
  end

  assign dsp_arb_stall_rr = |(valid_ds & ~adv_ds);
  assign dsp_all_adv_ds   = adv_ds & {DEC_WIDTH{!rcv_all_restore_rs.valid}};

  // Build the queue entries
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      iq_uop_ds[s].ctl.uclass = uop_ds[s].uclass;
      iq_uop_ds[s].ctl.func = uop_ds[s].func;
      iq_uop_ds[s].ctl.imm = uop_ds[s].imm;
      iq_uop_ds[s].ctl.ftag = uop_ds[s].ftag;
      iq_uop_ds[s].ctl.rob = uop_ds[s].rob;
      iq_uop_ds[s].ctl.dst = uop_ds[s].dst;
      iq_uop_ds[s].ctl.lq = uop_ds[s].lq;
      iq_uop_ds[s].ctl.sq = uop_ds[s].sq;
      iq_uop_ds[s].ctl.bound = uop_ds[s].uclass inside {UC_BRANCH, UC_JALR} &&
          !uop_ds[s].ckpt_valid;
      iq_uop_ds[s].ctl.bound_pt = iq_uop_ds[s].ctl.bound ? uop_ds[s].bound_pt : '0;
      for (int i = 0; i < NUM_SRC; i++) begin
        if (uop_ds[s].src[i].zero || uop_ds[s].src[i].tag.rclass == RC_NONE) begin
          iq_uop_ds[s].opnd[i] = '0;
          iq_uop_ds[s].opnd[i].ready = 1'b1;
          iq_uop_ds[s].opnd[i].captured = 1'b1;
        end else if (tag_is_const(CFG, uop_ds[s].src[i].tag)) begin
          iq_uop_ds[s].opnd[i] = '0;
          iq_uop_ds[s].opnd[i].ready = 1'b1;
          iq_uop_ds[s].opnd[i].captured = 1'b1;
          iq_uop_ds[s].opnd[i].value = const_value(CFG, uop_ds[s].src[i].tag);
        end else if (uop_ds[s].src[i].ready) begin
          iq_uop_ds[s].opnd[i].tag = uop_ds[s].src[i].tag;
          iq_uop_ds[s].opnd[i].ready = 1'b1;
          iq_uop_ds[s].opnd[i].captured = 1'b1;
          iq_uop_ds[s].opnd[i].ldep = '0;
          iq_uop_ds[s].opnd[i].value = value_ds[s][i];
        end else begin
          iq_uop_ds[s].opnd[i] = rdy_dsp_opnd_ds[s][i];
        end
      end
    end
  end

  // Route each slot to its queue write port, older arrival on port 0
  // The payload follows the target alone and only the valid bit waits for the
  // advance, so the wide payload mux does not sit behind the prefix. A queue
  // ignores the payload of a write that is not valid. Write w can only take
  // slot w or a younger one.
  always_comb begin
    dsp_iq_write_ds = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int w = 0; w < MAX_IQ_WRITES; w++) begin
        if (w < int'(queue_writes(queue_e'(q)))) begin
          for (int s = w; s < DEC_WIDTH; s++) begin
            if (target_ds[s][q] && arrival_ds[s][q] == CNT_W'(w)) begin
              dsp_iq_write_ds[q][w].valid = dsp_iq_write_ds[q][w].valid | dsp_all_adv_ds[s];
              dsp_iq_write_ds[q][w].uop   = iq_uop_t'(dsp_iq_write_ds[q][w].uop | iq_uop_ds[s]);
            end
          end
        end
      end
    end
  end

  // Allocate when the RN2 group fires
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) valid_rn2[s] = rat_all_group_rn2[s].valid;
  end

  assign fire_rn2 = |valid_rn2 && !arb_rat_stall_rn2 && !rcv_all_restore_rs.valid;

  // Restores of the committed checkpoint and of the retirement map flush every unretired entry,
  // so they return to the retired pointers. Only a mispredict or a replay of a live checkpoint
  // uses the tails saved with the checkpoint.
  assign use_retired_rs = rcv_all_restore_rs.retire_map ||
      !(rcv_all_restore_rs.kind inside {RK_MISPREDICT, RK_BOUND, RK_REPLAY});

  // Track the youngest checkpoint seen in RN2
  //
  // Rename can close a region on a micro-op already in the ROB, which never passes RN2 with its
  // checkpoint. The first group after it is bound to that slot, so the tails at that group are
  // saved for the slot when its bound differs from the last checkpoint seen.
  assign close_write_rn2 = fire_rn2 &&
      (!last_ckpt_rn2.valid || rat_all_group_rn2[0].bound != last_ckpt_rn2.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ckpt_rn2 <= '0;
    end else if (rcv_all_restore_rs.valid) begin
      last_ckpt_rn2.valid <= !use_retired_rs;
      last_ckpt_rn2.slot  <= rcv_all_restore_rs.slot;
    end else if (fire_rn2) begin
      last_ckpt_rn2.valid <= 1'b1;
      last_ckpt_rn2.slot  <= rat_all_group_rn2[0].bound;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid) begin
          last_ckpt_rn2.valid <= 1'b1;
          last_ckpt_rn2.slot  <= rat_all_group_rn2[s].ckpt;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_LSQ; q++) begin : g_lsq
    localparam logic [PTR_W:0] ENTRIES = (PTR_W + 1)'((q == LSQ_LOAD) ? CFG.lq_entries :
                                                                     CFG.sq_entries);
    localparam uclass_e MEMBER = (q == LSQ_LOAD) ? UC_LOAD : UC_STORE;

    logic     [ DEC_WIDTH-1:0]            member_rn2;
    logic     [ DEC_WIDTH-1:0][CNT_W-1:0] before_rn2;
    logic     [ DEC_WIDTH-1:0][CNT_W-1:0] through_rn2;
    logic     [     CNT_W-1:0]            group_total_rn2;
    lsq_ptr_t [   DEC_WIDTH:0]            tail_plus_rn2;
    lsq_ptr_t                             tail_next_rn2;
    lsq_ptr_t                             retired_rt;
    lsq_ptr_t                             retired_next_rt;
    lsq_ptr_t                             saved_tail_rs;
    lsq_ptr_t                             restore_tail_rs;
    lsq_ptr_t [CKPT_SLOTS-1:0]            saved_rn2;
    logic     [       PTR_W:0]            free_rt;
    logic     [     PTR_W+1:0]            free_next_rt;
    logic     [   COUNT_W-1:0]            credit_rt;
    logic     [   COUNT_W-1:0]            commit_count_rt;

    // Count the members of the RN2 group in slot order
    always_comb begin
      for (int s = 0; s < DEC_WIDTH; s++) begin
        member_rn2[s] = rat_all_group_rn2[s].valid && rat_all_group_rn2[s].uclass == MEMBER;
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        before_rn2[s] = '0;
        for (int o = 0; o < s; o++) before_rn2[s] = before_rn2[s] + CNT_W'(member_rn2[o]);
        through_rn2[s] = before_rn2[s] + CNT_W'(member_rn2[s]);
      end
      group_total_rn2 = through_rn2[DEC_WIDTH-1];
    end

    // Offer the next indices to the group
    always_comb begin
      for (int n = 0; n <= DEC_WIDTH; n++) begin
        tail_plus_rn2[n] = ptr_add(tail_rn2[q], CNT_W'(n), ENTRIES);
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        index_rn2[q][s] = tail_plus_rn2[before_rn2[s]].idx;
      end
      tail_next_rn2 = tail_plus_rn2[group_total_rn2];
    end

    // Advance the retired pointer with the commit counts
    assign commit_count_rt = (q == LSQ_LOAD) ? rob_dsp_commit_rt.loads : rob_dsp_commit_rt.stores;
    assign retired_next_rt = ptr_add(retired_rt, commit_count_rt, ENTRIES);

    // Pick the tails a restore returns to
    always_comb begin
      saved_tail_rs = '0;
      for (int c = 0; c < CKPT_SLOTS; c++) begin
        if (rcv_all_restore_rs.slot == CKPT_W'(c)) saved_tail_rs = saved_rn2[c];
      end
      restore_tail_rs = use_retired_rs ? retired_next_rt : saved_tail_rs;
    end

    // Update the tail and the retired pointer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_rn2[q] <= '0;
        retired_rt  <= '0;
      end else begin
        retired_rt <= retired_next_rt;
        if (rcv_all_restore_rs.valid) tail_rn2[q] <= restore_tail_rs;
        else if (fire_rn2) tail_rn2[q] <= tail_next_rn2;
      end
    end

    // Save the tails after each checkpoint micro-op of the firing group
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        saved_rn2 <= '0;
      end else if (fire_rn2) begin
        for (int c = 0; c < CKPT_SLOTS; c++) begin
          if (close_write_rn2 && rat_all_group_rn2[0].bound == CKPT_W'(c)) begin
            saved_rn2[c] <= tail_rn2[q];
          end
          for (int s = 0; s < DEC_WIDTH; s++) begin
            if (rat_all_group_rn2[s].valid && rat_all_group_rn2[s].ckpt_valid &&
                rat_all_group_rn2[s].ckpt == CKPT_W'(c)) begin
              saved_rn2[c] <= tail_plus_rn2[through_rn2[s]];
            end
          end
        end
      end
    end

    // Count free entries: credits return, the firing group takes, a restore gives back
    always_comb begin
      free_next_rt = {1'b0, free_rt} + (PTR_W + 2)'(credit_rt);
      if (rcv_all_restore_rs.valid) begin
        free_next_rt = free_next_rt +
            (PTR_W + 2)'(ptr_distance(tail_rn2[q], restore_tail_rs, ENTRIES));
      end else if (fire_rn2) begin
        free_next_rt = free_next_rt - (PTR_W + 2)'(group_total_rn2);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_rt   <= ENTRIES;
        credit_rt <= '0;
      end else begin
        free_rt   <= free_next_rt[PTR_W:0];
        credit_rt <= (q == LSQ_LOAD) ? lsu_dsp_credit_rt.lq : lsu_dsp_credit_rt.sq;
      end
    end

    // Count the group in RN2 as taken
    assign free_rn1[q] = free_rt - (PTR_W + 1)'(group_total_rn2);
  end

  // Drive the ports
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      dsp_arb_lq_rn2[s] = LQ_W'(index_rn2[LSQ_LOAD][s]);
      dsp_arb_sq_rn2[s] = SQ_W'(index_rn2[LSQ_STORE][s]);
    end
  end

  assign dsp_rat_lq_free_rn1 = (LQ_W + 1)'(free_rn1[LSQ_LOAD]);
  assign dsp_rat_sq_free_rn1 = (SQ_W + 1)'(free_rn1[LSQ_STORE]);
  assign dsp_rcv_lq_tail_rs  = LQ_W'(tail_rn2[LSQ_LOAD].idx);
  assign dsp_rcv_sq_tail_rs  = SQ_W'(tail_rn2[LSQ_STORE].idx);

  // Dispatch needs neither the retired count, the fflags nor the flush id
  logic unused_ok;
  assign unused_ok = ^{rob_dsp_commit_rt.retired, rob_dsp_commit_rt.fflags,
                       rcv_all_restore_rs.flush_rob};

endmodule
