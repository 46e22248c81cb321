// Bank read arbiter

module spk_arb
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Rename group
    input  ren_uop_t [DEC_WIDTH-1:0]           rat_all_group_rn2,
    input  rob_id_t  [DEC_WIDTH-1:0]           rob_arb_id_rn2,
    input  logic     [DEC_WIDTH-1:0][LQ_W-1:0] dsp_arb_lq_rn2,
    input  logic     [DEC_WIDTH-1:0][SQ_W-1:0] dsp_arb_sq_rn2,
    output logic                               arb_rat_stall_rn2,

    // History tags of the result registers, of which the levels that age out
    // before RR are not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input hist_tag_t [MAX_HIST_DEPTH-1:0][NUM_BUSES-1:0] byp_arb_hist_rn2,
    /* verilator lint_on UNUSEDSIGNAL */

    // Arbitration
    output logic [DEC_WIDTH-1:0] arb_all_adv_ar,
    output logic                 arb_perf_conflict_ar,

    // Register read
    output bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] arb_prf_int_read_rr,
    output bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] arb_prf_fp_read_rr,
    output read_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] arb_prf_route_rr,
    output hist_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] arb_byp_route_rr,
    output logic        [DEC_WIDTH-1:0][        NUM_SRC-1:0] arb_dsp_load_rr,
    output ren_uop_t    [DEC_WIDTH-1:0]                      arb_dsp_group_rr,
    input  logic                                             dsp_arb_stall_rr,

    // Any restore empties AR and RR, so only its valid bit is read
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Requests are numbered slot * NUM_SRC + source, so a lower number is older
  localparam int REQS = DEC_WIDTH * NUM_SRC;
  localparam int EARLY_SRCS = 2;
  localparam int HIST = CFG.hist_depth;
  localparam logic [MAX_HIST_DEPTH-1:0] HIST_LEVELS = MAX_HIST_DEPTH'((1 << HIST) - 1);

  typedef struct packed {
    logic fp;
    logic [PREG_W-1:0] idx;
  } reg_key_t;

  // AR register
  logic        [DEC_WIDTH-1:0]                      ar_valid_q;
  logic        [DEC_WIDTH-1:0]                      ar_early_q;
  ren_uop_t    [DEC_WIDTH-1:0]                      ar_uop_q;
  ren_uop_t    [DEC_WIDTH-1:0]                      ar_uop_d;
  hist_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] ar_hist_q;
  hist_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] hist_rn2;

  // Requests and grants
  logic        [     REQS-1:0]                      req_ar;
  reg_key_t    [     REQS-1:0]                      req_key_ar;
  logic        [     REQS-1:0]                      req_first_ar;
  logic        [     REQS-1:0]                      req_after_one_ar;
  logic        [     REQS-1:0]                      req_after_two_ar;
  logic        [     REQS-1:0]                      req_port_ar;
  logic        [     REQS-1:0]                      req_over_ar;
  logic        [     REQS-1:0]                      req_grant_ar;
  logic        [     REQS-1:0]                      fwd_ar;
  logic        [     REQS-1:0]                      fwd_grant_ar;
  logic        [DEC_WIDTH-1:0]                      slot_over_ar;
  logic        [DEC_WIDTH-1:0]                      slot_fit_ar;
  logic        [DEC_WIDTH-1:0]                      slot_oldest_ar;
  logic        [DEC_WIDTH-1:0]                      slot_split_ar;
  logic        [DEC_WIDTH-1:0]                      slot_adv_ar;
  logic                                             rr_accept_ar;
  logic        [DEC_WIDTH-1:0]                      rn2_valid_rn2;
  logic                                             rn2_fire_rn2;
  logic                                             restore_rs;

  // RR register
  logic        [DEC_WIDTH-1:0]                      rr_valid_q;
  ren_uop_t    [DEC_WIDTH-1:0]                      rr_uop_q;
  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] rr_int_read_q;
  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] rr_fp_read_q;
  read_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] rr_route_q;
  hist_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] rr_hist_q;
  hist_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] hist_route_ar;
  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] int_read_ar;
  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] fp_read_ar;
  read_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] route_ar;

  // Check the bank count that preg_bank() assumes
  if (CFG.banks != NUM_BANKS) begin : g_banks_check
    $error("spk_arb needs CFG.banks == NUM_BANKS");
  end

  assign restore_rs = rcv_all_restore_rs.valid;

  // Match the ready RN2 sources against the history
  // RN1 looks a source up against the WB registers at the latest, so in RN2 a
  // ready source's result is at least one level into the history. Only levels
  // that are still held when the group reaches RR without waiting are compared.
  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        ren_src_t source;
        logic     wanted;

        source = rat_all_group_rn2[slot].src[src];
        wanted = source.ready && !source.zero && (source.tag.rclass inside {RC_INT, RC_FP}) &&
            !tag_is_const(CFG, source.tag);
        hist_rn2[slot][src] = '0;
        for (int level = HIST_FIRST_LEVEL - 2; level <= HIST - 2; level++) begin
          for (int b = 0; b < NUM_BUSES; b++) begin
            if (wanted && byp_arb_hist_rn2[level-1][b].valid &&
                byp_arb_hist_rn2[level-1][b].tag == source.tag) begin
              hist_rn2[slot][src].level[level+1] = 1'b1;
              hist_rn2[slot][src].bus[b] = 1'b1;
            end
          end
        end
        hist_rn2[slot][src].valid = |hist_rn2[slot][src].level;
      end
    end
  end

  // Age the history hits of AR by one level a cycle
  // The level is the one the entry will have in RR, so a hit that would leave
  // the history before RR is dropped and the source goes to its bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hist_q <= '0;
    end else if (rn2_fire_rn2) begin
      ar_hist_q <= hist_rn2;
    end else begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        for (int src = 0; src < NUM_SRC; src++) begin
          logic [MAX_HIST_DEPTH-1:0] level;

          level = {ar_hist_q[slot][src].level[MAX_HIST_DEPTH-2:0], 1'b0} & HIST_LEVELS;
          ar_hist_q[slot][src].level <= level;
          ar_hist_q[slot][src].valid <= |level;
        end
      end
    end
  end

  // Collect ready sources that need a bank read
  // Sources 0 and 1 of a slot already read early drop out, and so does every
  // source that the history holds. A constant, like x0, reads nothing.
  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_req_slot
    for (genvar src = 0; src < NUM_SRC; src++) begin : g_req_src
      localparam int Q = slot * NUM_SRC + src;
      ren_src_t source;
      logic     pending;

      assign source = ar_uop_q[slot].src[src];
      assign pending = ar_valid_q[slot] && !(ar_early_q[slot] && (src < EARLY_SRCS));
      assign fwd_ar[Q] = pending && ar_hist_q[slot][src].valid;
      assign req_ar[Q] = pending && source.ready && !source.zero &&
          (source.tag.rclass inside {RC_INT, RC_FP}) && !tag_is_const(
          CFG, source.tag
      ) && !ar_hist_q[slot][src].valid;
      assign req_key_ar[Q] = '{fp: source.tag.rclass == RC_FP, idx: source.tag.idx};
    end
  end

  // Find the first request for each register
  // Every request compares against all older ones in parallel, so no result
  // waits on the grant of the slot before it.
  always_comb begin
    for (int q = 0; q < REQS; q++) begin
      req_first_ar[q] = req_ar[q];
      for (int e = 0; e < q; e++) begin
        if (req_ar[e] && (req_key_ar[e] == req_key_ar[q])) begin
          req_first_ar[q] = 1'b0;
        end
      end
    end
  end

  // Count older distinct registers in the same bank, saturating at two
  always_comb begin
    for (int q = 0; q < REQS; q++) begin
      logic [REQS-1:0] same_bank;

      same_bank = '0;
      for (int e = 0; e < q; e++) begin
        same_bank[e] = req_first_ar[e] && (req_key_ar[e].fp == req_key_ar[q].fp) &&
            (preg_bank(req_key_ar[e].idx) == preg_bank(req_key_ar[q].idx));
      end

      req_after_one_ar[q] = |same_bank;
      req_after_two_ar[q] = 1'b0;
      for (int e = 0; e < q; e++) begin
        for (int f = 0; f < e; f++) begin
          req_after_two_ar[q] |= same_bank[e] && same_bank[f];
        end
      end
    end
  end

  // Assign ports, shared reads take the port of the first request
  always_comb begin
    for (int q = 0; q < REQS; q++) begin
      req_over_ar[q] = req_first_ar[q] && req_after_two_ar[q];
      req_port_ar[q] = req_first_ar[q] && req_after_one_ar[q];
      for (int e = 0; e < q; e++) begin
        if (req_first_ar[e] && req_after_one_ar[e] && (req_key_ar[e] == req_key_ar[q])) begin
          req_port_ar[q] = 1'b1;
        end
      end
    end
  end

  // Advance the slots whose reads fit together with every older slot
  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      slot_over_ar[slot] = |req_over_ar[slot*NUM_SRC+:NUM_SRC];
    end
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      slot_fit_ar[slot]    = 1'b1;
      slot_oldest_ar[slot] = ar_valid_q[slot];
      for (int older = 0; older <= slot; older++) begin
        slot_fit_ar[slot] &= !slot_over_ar[older];
      end
      for (int older = 0; older < slot; older++) begin
        slot_oldest_ar[slot] &= !ar_valid_q[older];
      end
    end
  end

  assign rr_accept_ar = !(|rr_valid_q && dsp_arb_stall_rr) && !restore_rs;
  assign slot_adv_ar  = ar_valid_q & slot_fit_ar & {DEC_WIDTH{rr_accept_ar}};

  // Split a three-register bank read of the oldest slot over two cycles
  // Sources 0 and 1 take both ports now and source 2 follows once they are
  // marked read. Only the oldest slot can do this, so it never starves.
  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      slot_split_ar[slot] = slot_oldest_ar[slot] && req_over_ar[slot*NUM_SRC+NUM_SRC-1] &&
          rr_accept_ar;
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        req_grant_ar[slot*NUM_SRC+src] = req_ar[slot*NUM_SRC+src] &&
            (slot_adv_ar[slot] || (slot_split_ar[slot] && (src < EARLY_SRCS)));
        fwd_grant_ar[slot*NUM_SRC+src] = fwd_ar[slot*NUM_SRC+src] &&
            (slot_adv_ar[slot] || (slot_split_ar[slot] && (src < EARLY_SRCS)));
      end
    end
  end

  assign arb_all_adv_ar = slot_adv_ar;
  assign arb_rat_stall_rn2 = |(ar_valid_q & ~slot_adv_ar);
  assign arb_perf_conflict_ar = rr_accept_ar && |(ar_valid_q & ~slot_fit_ar);

  // Build bank port reads
  // Each port ORs in the one granted first request that names it.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read_bank
    for (genvar port = 0; port < BANK_READ_PORTS; port++) begin : g_read_port
      logic [REQS-1:0] int_pick;
      logic [REQS-1:0] fp_pick;

      always_comb begin
        for (int q = 0; q < REQS; q++) begin
          int_pick[q] = req_grant_ar[q] && req_first_ar[q] &&
              (preg_bank(req_key_ar[q].idx) == BANK_W'(bank)) && (req_port_ar[q] == 1'(port));
          fp_pick[q] = int_pick[q] && req_key_ar[q].fp;
          int_pick[q] = int_pick[q] && !req_key_ar[q].fp;
        end
      end

      always_comb begin
        int_read_ar[bank][port] = '0;
        fp_read_ar[bank][port]  = '0;
        for (int q = 0; q < REQS; q++) begin
          int_read_ar[bank][port].row |= {ROW_W{int_pick[q]}} & preg_row(req_key_ar[q].idx);
          fp_read_ar[bank][port].row |= {ROW_W{fp_pick[q]}} & preg_row(req_key_ar[q].idx);
        end
        int_read_ar[bank][port].valid = |int_pick;
        fp_read_ar[bank][port].valid  = |fp_pick;
      end
    end
  end

  // Route each granted source to its bank port
  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_route_slot
    for (genvar src = 0; src < NUM_SRC; src++) begin : g_route_src
      localparam int Q = slot * NUM_SRC + src;

      assign route_ar[slot][src] = '{
              valid: req_grant_ar[Q],
              rclass: req_key_ar[Q].fp ? RC_FP : RC_INT,
              bank: preg_bank(req_key_ar[Q].idx),
              port: req_port_ar[Q]
          };
      assign hist_route_ar[slot][src] = fwd_grant_ar[Q] ? ar_hist_q[slot][src] : '0;
    end
  end

  // Load the AR register when the RN2 group fires
  assign rn2_fire_rn2 = (|rn2_valid_rn2) && !arb_rat_stall_rn2 && !restore_rs;

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      rn2_valid_rn2[slot] = rat_all_group_rn2[slot].valid;
      ar_uop_d[slot]      = rat_all_group_rn2[slot];
      ar_uop_d[slot].rob  = rob_arb_id_rn2[slot];
      ar_uop_d[slot].lq   = dsp_arb_lq_rn2[slot];
      ar_uop_d[slot].sq   = dsp_arb_sq_rn2[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= '0;
      ar_early_q <= '0;
    end else if (restore_rs) begin
      ar_valid_q <= '0;
      ar_early_q <= '0;
    end else if (rn2_fire_rn2) begin
      ar_valid_q <= rn2_valid_rn2;
      ar_early_q <= '0;
    end else begin
      ar_valid_q <= ar_valid_q & ~slot_adv_ar;
      ar_early_q <= (ar_early_q | slot_split_ar) & ~slot_adv_ar;
    end
  end

  always_ff @(posedge clk) begin
    if (rn2_fire_rn2) begin
      ar_uop_q <= ar_uop_d;
    end
  end

  // Load the RR register with the slots that advance
  // A split slot copies its micro-op without valid so that its early routes
  // can be checked against it. Reads and routes last only the first RR cycle,
  // because a history entry can age out while DS holds RR, so dispatch keeps
  // every operand from that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_valid_q    <= '0;
      rr_int_read_q <= '0;
      rr_fp_read_q  <= '0;
      rr_route_q    <= '0;
      rr_hist_q     <= '0;
    end else if (restore_rs) begin
      rr_valid_q    <= '0;
      rr_int_read_q <= '0;
      rr_fp_read_q  <= '0;
      rr_route_q    <= '0;
      rr_hist_q     <= '0;
    end else if (rr_accept_ar) begin
      rr_valid_q    <= slot_adv_ar;
      rr_int_read_q <= int_read_ar;
      rr_fp_read_q  <= fp_read_ar;
      rr_route_q    <= route_ar;
      rr_hist_q     <= hist_route_ar;
    end else begin
      rr_int_read_q <= '0;
      rr_fp_read_q  <= '0;
      rr_route_q    <= '0;
      rr_hist_q     <= '0;
    end
  end

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_rr_uop
    always_ff @(posedge clk) begin
      if (rr_accept_ar && (slot_adv_ar[slot] || slot_split_ar[slot])) begin
        rr_uop_q[slot] <= ar_uop_q[slot];
      end
    end

    always_comb begin
      arb_dsp_group_rr[slot]       = rr_uop_q[slot];
      arb_dsp_group_rr[slot].valid = rr_valid_q[slot];
    end
  end

  assign arb_prf_int_read_rr = rr_int_read_q;
  assign arb_prf_fp_read_rr  = rr_fp_read_q;
  assign arb_prf_route_rr    = rr_route_q;
  assign arb_byp_route_rr    = rr_hist_q;

  // Mark the sources that take their operand this cycle
  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        arb_dsp_load_rr[slot][src] = rr_route_q[slot][src].valid || rr_hist_q[slot][src].valid;
      end
    end
  end

endmodule
