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
    input  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] prf_dsp_int_value_rr,
    input  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] prf_dsp_fp_value_rr,
    output logic                                            dsp_arb_stall_rr,

    // Queue write
    input  opnd_t     [DEC_WIDTH-1:0][  NUM_SRC-1:0] rdy_dsp_opnd_ds,
    output logic      [DEC_WIDTH-1:0]                dsp_all_adv_ds,
    output iq_write_t [NUM_PORTS-1:0][IQ_WRITES-1:0] dsp_iq_write_ds,
    input  logic      [NUM_PORTS-1:0][          4:0] iq_dsp_count_ds,

    // Recovery
    output logic     [LQ_W-1:0] dsp_rcv_lq_tail_rs,
    output logic     [SQ_W-1:0] dsp_rcv_sq_tail_rs,
    input  restore_t            rcv_all_restore_rs
);

  localparam int PTR_W = (LQ_W > SQ_W) ? LQ_W : SQ_W;
  localparam int CNT_W = $clog2(DEC_WIDTH + 1);
  localparam int RANK_W = 2;
  localparam int NUM_RANKS = 1 << RANK_W;
  localparam int FILL_W = $clog2(NUM_RANKS * IQ_WRITES + 1);
  localparam int COUNT_W_IQ = 5;
  localparam int NUM_LSQ = 2;
  localparam int LSQ_LOAD = 0;
  localparam int LSQ_STORE = 1;
  localparam int NUM_STEER = 8;
  localparam int unsigned IQ_ENTRIES = CFG.iq_entries;
  localparam int unsigned CKPT_SLOTS = CFG.ckpt_slots;

  typedef struct packed {
    logic wrap;
    logic [PTR_W-1:0] idx;
  } lsq_ptr_t;

  typedef struct packed {
    logic valid;
    logic [CKPT_W-1:0] slot;
  } last_ckpt_t;

  // Micro-op classes that share one set of capable queues
  typedef enum logic [2:0] {
    STEER_ALU    = 3'd0,
    STEER_BRANCH = 3'd1,
    STEER_SYS    = 3'd2,
    STEER_INT    = 3'd3,
    STEER_LOAD   = 3'd4,
    STEER_STORE  = 3'd5,
    STEER_FPU    = 3'd6,
    STEER_FDIV   = 3'd7
  } steer_e;

  function automatic steer_e steer_of(uclass_e uclass);
    case (uclass)
      UC_BRANCH, UC_JAL, UC_JALR: return STEER_BRANCH;
      UC_SYS: return STEER_SYS;
      UC_MUL, UC_DIV, UC_F2I: return STEER_INT;
      UC_LOAD: return STEER_LOAD;
      UC_STORE: return STEER_STORE;
      UC_FPU: return STEER_FPU;
      UC_FDIV: return STEER_FDIV;
      default: return STEER_ALU;
    endcase
  endfunction

  function automatic logic [NUM_STEER-1:0][NUM_PORTS-1:0] steer_port_table();
    logic [NUM_STEER-1:0][NUM_PORTS-1:0] table_ports;
    uclass_e member;
    for (int g = 0; g < NUM_STEER; g++) begin
      case (steer_e'(g))
        STEER_BRANCH: member = UC_BRANCH;
        STEER_SYS: member = UC_SYS;
        STEER_INT: member = UC_MUL;
        STEER_LOAD: member = UC_LOAD;
        STEER_STORE: member = UC_STORE;
        STEER_FPU: member = UC_FPU;
        STEER_FDIV: member = UC_FDIV;
        default: member = UC_ALU;
      endcase
      for (int p = 0; p < NUM_PORTS; p++) table_ports[g][p] = port_accepts(port_e'(p), member);
    end
    return table_ports;
  endfunction

  // Capable queues of every steering class
  localparam logic [NUM_STEER-1:0][NUM_PORTS-1:0] STEER_PORTS = steer_port_table();

  // Classes that take the write slots left over by the others
  localparam logic [NUM_STEER-1:0] STEER_FILL = NUM_STEER'((1 << STEER_ALU) | (1 << STEER_FPU));

  function automatic int most_fixed_queues();
    int most;
    most = 0;
    for (int g = 0; g < NUM_STEER; g++) begin
      if (!STEER_FILL[g] && $countones(STEER_PORTS[g]) > most) most = $countones(STEER_PORTS[g]);
    end
    return most;
  endfunction

  // Stop the build if a class with few queues has more than two, because its
  // micro-ops alternate over two ranks at most
  if (most_fixed_queues() > 2) begin : g_fixed_queues_check
    $error("spk_dispatch needs at most two queues for a class that does not fill");
  end

  function automatic logic has_queue(uclass_e uclass, logic exc_valid);
    return !exc_valid && uclass inside {UC_ALU, UC_BRANCH, UC_JAL, UC_JALR, UC_MUL, UC_DIV,
                                        UC_LOAD, UC_STORE, UC_FPU, UC_FDIV, UC_F2I, UC_SYS};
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

  // DS register
  logic       [DEC_WIDTH-1:0]                             valid_ds;
  ren_uop_t   [DEC_WIDTH-1:0]                             uop_ds;
  logic       [DEC_WIDTH-1:0][   NUM_SRC-1:0][  XLEN-1:0] value_ds;
  logic       [DEC_WIDTH-1:0]                             valid_rr;
  logic                                                   load_ds;

  // Steering
  logic       [DEC_WIDTH-1:0]                             queued_ds;
  steer_e     [DEC_WIDTH-1:0]                             steer_ds;
  logic       [DEC_WIDTH-1:0][     CNT_W-1:0]             class_order_ds;
  logic       [DEC_WIDTH-1:0][    RANK_W-1:0]             want_rank_ds;
  logic       [NUM_PORTS-1:0][COUNT_W_IQ-1:0]             count_seen_q;
  logic       [NUM_PORTS-1:0][           1:0]             wrote_ds;
  logic       [NUM_PORTS-1:0][           1:0]             wrote_q;
  logic       [NUM_PORTS-1:0][COUNT_W_IQ-1:0]             rank_count_ds;
  logic       [NUM_PORTS-1:0]                             full_ds;
  logic       [NUM_PORTS-1:0][ NUM_PORTS-1:0]             ahead_ds;
  logic       [NUM_PORTS-1:0][ NUM_PORTS-1:0]             ahead_fixed_ds;
  logic       [NUM_STEER-1:0][ NUM_PORTS-1:0][RANK_W-1:0] rank_ds;
  logic       [DEC_WIDTH-1:0][ NUM_PORTS-1:0]             fixed_target_ds;
  logic       [NUM_PORTS-1:0][           1:0]             spare_ds;
  logic       [NUM_STEER-1:0][           1:0]             open_ds;
  logic       [NUM_STEER-1:0][    FILL_W-1:0]             spare_total_ds;
  logic       [NUM_STEER-1:0][    FILL_W-1:0]             spare_first_total_ds;
  logic       [NUM_STEER-1:0][    FILL_W-1:0]             room_first_total_ds;
  logic       [NUM_STEER-1:0][ NUM_PORTS-1:0][FILL_W-1:0] spare_first_ds;
  logic       [NUM_STEER-1:0][ NUM_PORTS-1:0][FILL_W-1:0] spare_second_ds;
  logic       [NUM_STEER-1:0][ NUM_PORTS-1:0][FILL_W-1:0] room_first_ds;
  logic       [NUM_STEER-1:0][ NUM_PORTS-1:0][FILL_W-1:0] room_second_ds;
  logic       [DEC_WIDTH-1:0][ NUM_PORTS-1:0]             target_ds;
  logic       [DEC_WIDTH-1:0][ NUM_PORTS-1:0][ CNT_W-1:0] arrival_ds;
  logic       [NUM_PORTS-1:0][           1:0]             room_ds;
  logic       [DEC_WIDTH-1:0]                             fits_ds;
  logic       [DEC_WIDTH-1:0]                             adv_ds;
  iq_uop_t    [DEC_WIDTH-1:0]                             iq_uop_ds;

  // Load-store queue state
  logic       [DEC_WIDTH-1:0]                             valid_rn2;
  logic                                                   fire_rn2;
  logic                                                   use_retired_rs;
  logic                                                   close_write_rn2;
  last_ckpt_t                                             last_ckpt_rn2;
  lsq_ptr_t   [  NUM_LSQ-1:0]                             tail_rn2;
  logic       [  NUM_LSQ-1:0][ DEC_WIDTH-1:0][ PTR_W-1:0] index_rn2;
  logic       [  NUM_LSQ-1:0][       PTR_W:0]             free_rn1;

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

  // Capture the payload and the values read from the banks
  always_ff @(posedge clk) begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (load_ds && arb_dsp_group_rr[s].valid) begin
        uop_ds[s] <= arb_dsp_group_rr[s];
        for (int i = 0; i < NUM_SRC; i++) begin
          if (arb_dsp_group_rr[s].src[i].ready && !arb_dsp_group_rr[s].src[i].zero) begin
            value_ds[s][i] <= (arb_dsp_group_rr[s].src[i].tag.rclass == RC_FP) ?
                prf_dsp_fp_value_rr[s][i] : prf_dsp_int_value_rr[s][i];
          end
        end
      end
    end
  end

  // Classify the slots
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      queued_ds[s] = valid_ds[s] && has_queue(uop_ds[s].uclass, uop_ds[s].exc_valid);
      steer_ds[s]  = steer_of(uop_ds[s].uclass);
    end
  end

  // Count the older slots of the same steering class
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      class_order_ds[s] = '0;
      for (int o = 0; o < s; o++) begin
        if (queued_ds[o] && steer_ds[o] == steer_ds[s]) begin
          class_order_ds[s] = class_order_ds[s] + CNT_W'(1);
        end
      end
    end
  end

  // Keep the counts of the last cycle and the writes made to them
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      wrote_ds[p] = '0;
      for (int w = 0; w < IQ_WRITES; w++) begin
        wrote_ds[p] = wrote_ds[p] + 2'(dsp_iq_write_ds[p][w].valid);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_seen_q <= '0;
      wrote_q      <= '0;
    end else begin
      count_seen_q <= iq_dsp_count_ds;
      wrote_q      <= wrote_ds;
    end
  end

  // Rank the capable queues of every class by occupancy, ties by port number.
  // Ranks use the counts of the last cycle plus its writes, because the live
  // counts arrive too late for the steering behind them. The issues of that
  // cycle are missed, which only skews the balance. Classes that do not fill
  // also put full queues last, so their oldest micro-op never aims at a full
  // queue while another one has room.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rank_count_ds[p] = count_seen_q[p] + COUNT_W_IQ'(wrote_q[p]);
      full_ds[p] = iq_dsp_count_ds[p] >= COUNT_W_IQ'(IQ_ENTRIES);
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        ahead_ds[q][p] = (rank_count_ds[q] < rank_count_ds[p]) ||
            (rank_count_ds[q] == rank_count_ds[p] && q < p);
        ahead_fixed_ds[q][p] = (full_ds[q] == full_ds[p]) ? ahead_ds[q][p] : full_ds[p];
      end
    end
    for (int g = 0; g < NUM_STEER; g++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rank_ds[g][p] = '0;
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (q != p && STEER_PORTS[g][q] && (STEER_FILL[g] ? ahead_ds[q][p] :
                                                              ahead_fixed_ds[q][p])) begin
            rank_ds[g][p] = rank_ds[g][p] + RANK_W'(1);
          end
        end
      end
    end
  end

  // Count the free write slots of every queue and the open queues of every class,
  // saturating at two
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (full_ds[p]) room_ds[p] = 2'd0;
      else if (iq_dsp_count_ds[p] == COUNT_W_IQ'(IQ_ENTRIES - 1)) room_ds[p] = 2'd1;
      else room_ds[p] = 2'd2;
    end
    for (int g = 0; g < NUM_STEER; g++) begin
      open_ds[g] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (STEER_PORTS[g][p] && !full_ds[p] && open_ds[g] != 2'd2) open_ds[g] = open_ds[g] + 2'd1;
      end
    end
  end

  // Send the k-th micro-op of a class with few queues to rank k modulo its open queues
  // Full queues rank last, so with one open queue every micro-op aims at rank 0.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      want_rank_ds[s] = '0;
      fixed_target_ds[s] = '0;
      for (int g = 0; g < NUM_STEER; g++) begin
        if (steer_ds[s] == steer_e'(g) && !STEER_FILL[g]) begin
          if (open_ds[g] >= 2'd2) want_rank_ds[s] = RANK_W'(class_order_ds[s][0]);
          for (int p = 0; p < NUM_PORTS; p++) begin
            fixed_target_ds[s][p] = queued_ds[s] && STEER_PORTS[g][p] &&
                rank_ds[g][p] == want_rank_ds[s];
          end
        end
      end
    end
  end

  // Leave the write slots those micro-ops do not use to the filling classes
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [CNT_W-1:0] used;
      used = '0;
      for (int s = 0; s < DEC_WIDTH; s++) used = used + CNT_W'(fixed_target_ds[s][p]);
      spare_ds[p] = (used >= CNT_W'(room_ds[p])) ? 2'd0 : 2'(CNT_W'(room_ds[p]) - used);
    end
  end

  // Count the queues ranked ahead of each queue that offer a first and a second slot
  // Every count takes the ranks straight from the early comparisons, so the late
  // room of the queues passes through one small adder tree and no rank order.
  always_comb begin
    for (int g = 0; g < NUM_STEER; g++) begin
      spare_first_total_ds[g] = '0;
      spare_total_ds[g] = '0;
      room_first_total_ds[g] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (STEER_PORTS[g][p]) begin
          spare_first_total_ds[g] = spare_first_total_ds[g] + FILL_W'(spare_ds[p] != 2'd0);
          spare_total_ds[g] = spare_total_ds[g] + FILL_W'(spare_ds[p]);
          room_first_total_ds[g] = room_first_total_ds[g] + FILL_W'(room_ds[p] != 2'd0);
        end
        spare_first_ds[g][p] = '0;
        spare_second_ds[g][p] = '0;
        room_first_ds[g][p] = '0;
        room_second_ds[g][p] = '0;
        for (int q = 0; q < NUM_PORTS; q++) begin
          if (q != p && STEER_PORTS[g][q] && ahead_ds[q][p]) begin
            spare_first_ds[g][p] = spare_first_ds[g][p] + FILL_W'(spare_ds[q] != 2'd0);
            spare_second_ds[g][p] = spare_second_ds[g][p] + FILL_W'(spare_ds[q] == 2'd2);
            room_first_ds[g][p] = room_first_ds[g][p] + FILL_W'(room_ds[q] != 2'd0);
            room_second_ds[g][p] = room_second_ds[g][p] + FILL_W'(room_ds[q] == 2'd2);
          end
        end
      end
    end
  end

  // Deal the spare slots of a filling class one a queue in rank order, then the second ones,
  // and send its k-th micro-op to the k-th slot dealt. Two micro-ops of the class in one group
  // then go to different queues and can issue in the same cycle. One that finds no spare slot
  // takes the free slot it would get alone, so the oldest micro-op in DS never waits behind
  // slots that younger ones hold.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      logic [FILL_W-1:0] order;
      order = FILL_W'(class_order_ds[s]);
      target_ds[s] = fixed_target_ds[s];
      for (int g = 0; g < NUM_STEER; g++) begin
        logic use_spare;
        use_spare = order < spare_total_ds[g];
        for (int p = 0; p < NUM_PORTS; p++) begin
          logic first_hit;
          logic second_hit;
          if (use_spare) begin
            first_hit = spare_ds[p] != 2'd0 && order == spare_first_ds[g][p];
            second_hit = spare_ds[p] == 2'd2 &&
                order == spare_first_total_ds[g] + spare_second_ds[g][p];
          end else begin
            first_hit = room_ds[p] != 2'd0 && order == room_first_ds[g][p];
            second_hit = room_ds[p] == 2'd2 &&
                order == room_first_total_ds[g] + room_second_ds[g][p];
          end
          if (STEER_FILL[g] && queued_ds[s] && steer_ds[s] == steer_e'(g)) begin
            target_ds[s][p] = STEER_PORTS[g][p] && (first_hit || second_hit);
          end
        end
      end
    end
  end

  // Order the writes of each queue and keep them within its free slots
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        arrival_ds[s][p] = '0;
        for (int o = 0; o < s; o++) begin
          arrival_ds[s][p] = arrival_ds[s][p] + CNT_W'(target_ds[o][p]);
        end
      end
    end
    for (int s = 0; s < DEC_WIDTH; s++) begin
      fits_ds[s] = !queued_ds[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (target_ds[s][p] && arrival_ds[s][p] < CNT_W'(room_ds[p])) fits_ds[s] = 1'b1;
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
      for (int i = 0; i < NUM_SRC; i++) begin
        if (uop_ds[s].src[i].zero || uop_ds[s].src[i].tag.rclass == RC_NONE) begin
          iq_uop_ds[s].opnd[i] = '0;
          iq_uop_ds[s].opnd[i].ready = 1'b1;
          iq_uop_ds[s].opnd[i].captured = 1'b1;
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
  // ignores the payload of a write that is not valid.
  always_comb begin
    dsp_iq_write_ds = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < IQ_WRITES; w++) begin
        for (int s = 0; s < DEC_WIDTH; s++) begin
          if (target_ds[s][p] && arrival_ds[s][p] == CNT_W'(w)) begin
            dsp_iq_write_ds[p][w].valid = dsp_iq_write_ds[p][w].valid | dsp_all_adv_ds[s];
            dsp_iq_write_ds[p][w].uop   = iq_uop_t'(dsp_iq_write_ds[p][w].uop | iq_uop_ds[s]);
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
      !(rcv_all_restore_rs.kind inside {RK_MISPREDICT, RK_REPLAY});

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
