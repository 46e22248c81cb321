// Spantik-PRF issue queue

module spk_iq
  import spk_pkg::*;
#(
    parameter  cfg_t   CFG     = CFG_SERVER,
    parameter  queue_e QUEUE   = Q_IA,
    localparam int     ENTRIES = int'(queue_entries(CFG, QUEUE)),
    localparam int     PICKS   = int'(queue_picks(QUEUE)),
    localparam int     WRITES  = int'(queue_writes(QUEUE))
) (
    input logic clk,
    input logic rst_n,

    // Queue write
    input  iq_write_t [  WRITES-1:0] dsp_iq_write_ds,
    output logic      [IQ_OCC_W-1:0] iq_dsp_count_ds,

    // Wakeup and capture
    input  wake_t   [    NUM_BUSES-1:0] iq_all_wake_is,
    output wake_t   [        PICKS-1:0] iq_wake_is,
    input  result_t [NUM_INT_BUSES-1:0] byp_all_int_wb,
    input  result_t [ NUM_FP_BUSES-1:0] byp_all_fp_wb,

    // Registered load-miss cancel
    input logic [NUM_LOAD_PORTS-1:0] byp_all_cancel_is,

    // Select conditions
    input logic    [    PICKS-1:0]             exe_iq_ready_is,
    // Only the divider ports read their divide ready
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [    PICKS-1:0]             exe_iq_div_ready_is,
    /* verilator lint_on UNUSEDSIGNAL */
    // A queue reads only the room of the files that its ports write
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_int_room_wb,
    input logic    [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_fp_room_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input rob_id_t                             rob_all_head_rt,
    input logic                                rob_iq_drained_rt,
    input rob_id_t                             rob_all_scan_rt,
    input logic                                rcv_iq_order_rt,

    // Select and payload of each pick
    output select_t [PICKS-1:0] iq_prf_select_is,
    output pl_uop_t [PICKS-1:0] iq_byp_uop_pl,
    output logic                iq_serial_issued_is,

    // Recovery, of which only the flush id is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int LAT_W = 3;
  localparam int UOP_W = $bits(iq_uop_t);
  localparam int TREE = 1 << $clog2(ENTRIES);

  // Select-to-result latency, with loads scheduled for a hit
  function automatic int unsigned select_latency(uclass_e uclass);
    if (uclass == UC_LOAD) return CFG.lat_load;
    return class_latency(CFG, uclass);
  endfunction

  // Longest fixed latency among the classes of the ports of this queue
  function automatic int unsigned queue_max_latency();
    int unsigned longest = 0;
    for (int p = 0; p < PICKS; p++) begin
      for (int c = 0; c < 16; c++) begin
        if (port_accepts(
                queue_port(QUEUE, p), uclass_e'(c)
            ) && select_latency(
                uclass_e'(c)
            ) > longest) begin
          longest = select_latency(uclass_e'(c));
        end
      end
    end
    return longest;
  endfunction

  // Port of each pick and its writer rank in each file
  function automatic logic [PICKS-1:0][3:0] pick_ports();
    logic [PICKS-1:0][3:0] result;
    for (int p = 0; p < PICKS; p++) result[p] = 4'(queue_port(QUEUE, p));
    return result;
  endfunction

  function automatic logic [PICKS-1:0][ROOM_W-1:0] pick_ranks(rclass_e rclass);
    logic [PICKS-1:0][ROOM_W-1:0] result;
    for (int p = 0; p < PICKS; p++) result[p] = ROOM_W'(port_rank(rclass, queue_port(QUEUE, p)));
    return result;
  endfunction

  // Picks whose port has a divide unit
  function automatic logic [PICKS-1:0] pick_dividers();
    logic [PICKS-1:0] result;
    for (int p = 0; p < PICKS; p++) begin
      result[p] = port_accepts(queue_port(QUEUE, p), UC_DIV) ||
          port_accepts(queue_port(QUEUE, p), UC_FDIV);
    end
    return result;
  endfunction

  // Load dependence that a load port's own broadcast adds, one load per cycle
  function automatic logic [PICKS-1:0][$bits(ldep_t)-1:0] pick_own_ldep();
    logic [PICKS-1:0][$bits(ldep_t)-1:0] result;
    for (int p = 0; p < PICKS; p++) begin
      ldep_t ldep = '0;
      if (queue_port(QUEUE, p) == PORT_L0) ldep[0][0] = 1'b1;
      if (queue_port(QUEUE, p) == PORT_L1) ldep[1][0] = 1'b1;
      result[p] = ldep;
    end
    return result;
  endfunction

  // Queues whose classes read FP sources, and so compare the FP broadcasts
  function automatic logic queue_holds_fp();
    logic result = 1'b0;
    for (int p = 0; p < PICKS; p++) begin
      result |= port_accepts(queue_port(QUEUE, p), UC_F2I);
      result |= port_accepts(queue_port(QUEUE, p), UC_FPU);
      result |= port_accepts(queue_port(QUEUE, p), UC_FDIV);
      result |= port_accepts(queue_port(QUEUE, p), UC_STORE);
    end
    return result;
  endfunction

  localparam logic [PICKS-1:0][3:0] PICK_PORT = pick_ports();
  localparam logic [PICKS-1:0][ROOM_W-1:0] INT_RANK = pick_ranks(RC_INT);
  localparam logic [PICKS-1:0][ROOM_W-1:0] FP_RANK = pick_ranks(RC_FP);
  localparam logic [PICKS-1:0] DIVIDER = pick_dividers();
  localparam logic [PICKS-1:0][$bits(ldep_t)-1:0] OWN_LDEP = pick_own_ldep();
  localparam int MAX_LAT = int'(queue_max_latency());
  localparam int RES_W = (MAX_LAT > 2) ? MAX_LAT : 2;
  localparam int WAKE_DEPTH = (MAX_LAT > 3) ? MAX_LAT - 1 : 2;
  localparam bit BROADCAST = QUEUE != Q_ST;
  localparam bit HOLDS_FP = queue_holds_fp();

  typedef struct packed {
    logic valid;
    ptag_t tag;
    rob_id_t rob;
    ldep_t ldep;
  } wake_slot_t;

  function automatic logic is_flushed(rob_id_t rob, logic flush, rob_id_t flush_rob);
    return flush && rob_at_or_after(rob, flush_rob);
  endfunction

  function automatic logic [ENTRIES-1:0] lowest_one(logic [ENTRIES-1:0] vec);
    return vec & (~vec + ENTRIES'(1));
  endfunction

  function automatic logic [ENTRIES-1:0] reverse(logic [ENTRIES-1:0] vec);
    logic [ENTRIES-1:0] result;
    for (int i = 0; i < ENTRIES; i++) result[i] = vec[ENTRIES-1-i];
    return result;
  endfunction

  // Exactly one bit set, as a balanced tree of (any, many) pairs
  function automatic logic exactly_one(logic [ENTRIES-1:0] vec);
    logic [TREE-1:0] any;
    logic [TREE-1:0] many;
    any  = TREE'(vec);
    many = '0;
    for (int width = TREE >> 1; width >= 1; width = width >> 1) begin
      for (int n = 0; n < width; n++) begin
        many[n] = many[2*n] | many[2*n+1] | (any[2*n] & any[2*n+1]);
        any[n]  = any[2*n] | any[2*n+1];
      end
    end
    return any[0] & !many[0];
  endfunction

  // Entry state
  logic       [ ENTRIES-1:0]                           entry_valid_q;
  logic       [ ENTRIES-1:0]                           entry_issued_q;
  logic       [ ENTRIES-1:0][   ENTRIES-1:0]           entry_older_q;
  logic       [ ENTRIES-1:0][   NUM_SRC-1:0]           src_ready_q;
  logic       [ ENTRIES-1:0][   NUM_SRC-1:0]           src_captured_q;
  ldep_t      [ ENTRIES-1:0][   NUM_SRC-1:0]           src_ldep_q;
  uop_ctl_t   [ ENTRIES-1:0]                           entry_info_q;
  ptag_t      [ ENTRIES-1:0][   NUM_SRC-1:0]           src_tag_q;
  logic       [ ENTRIES-1:0][   NUM_SRC-1:0][XLEN-1:0] src_value_q;

  // Port state of each pick
  logic       [   PICKS-1:0]                           exe_ready_q;
  logic       [   PICKS-1:0]                           divide_open_q;
  logic       [   PICKS-1:0]                           divide_sent_q;
  logic       [   PICKS-1:0][     RES_W-1:0]           bus_busy_q;
  ldep_t      [   PICKS-1:0][     RES_W-1:0]           bus_ldep_q;
  logic       [   PICKS-1:0][     RES_W-1:0]           slot_closed_q;
  wake_slot_t [   PICKS-1:0][WAKE_DEPTH-1:0]           wake_delay_q;
  logic       [   PICKS-1:0]                           pl_valid_q;
  iq_uop_t    [   PICKS-1:0]                           pl_uop_q;
  logic       [IQ_OCC_W-1:0]                           count_q;

  // Free entries for the writes, taken from both ends
  logic       [ ENTRIES-1:0]                           free_is;
  logic       [  WRITES-1:0][   ENTRIES-1:0]           write_hot_is;
  logic       [  WRITES-1:0][   ENTRIES-1:0]           write_keep_is;
  logic       [  WRITES-1:0][   ENTRIES-1:0]           write_before_is;
  logic       [ ENTRIES-1:0]                           write_any_is;
  logic       [ ENTRIES-1:0]                           write_kept_is;

  always_comb begin
    logic [ENTRIES-1:0] low_left;
    logic [ENTRIES-1:0] high_left;
    logic [ENTRIES-1:0] earlier;
    free_is   = ~entry_valid_q;
    low_left  = free_is;
    high_left = free_is;
    for (int k = 0; k < WRITES; k++) begin
      if (k < WRITES / 2) begin
        write_hot_is[k] = lowest_one(low_left);
        low_left = low_left & ~write_hot_is[k];
      end else begin
        write_hot_is[k] = reverse(lowest_one(reverse(high_left)));
        high_left = high_left & ~write_hot_is[k];
      end
      write_hot_is[k] = write_hot_is[k] & {ENTRIES{dsp_iq_write_ds[k].valid}};
    end

    earlier = '0;
    write_any_is = '0;
    write_kept_is = '0;
    for (int k = 0; k < WRITES; k++) begin
      write_before_is[k] = earlier;
      earlier = earlier | write_hot_is[k];
      write_keep_is[k] = write_hot_is[k] &
          {ENTRIES{!is_flushed(dsp_iq_write_ds[k].uop.ctl.rob, rcv_all_restore_rs.valid,
                               rcv_all_restore_rs.flush_rob)}};
      write_any_is = write_any_is | write_hot_is[k];
      write_kept_is = write_kept_is | write_keep_is[k];
    end
  end

  // Flush of entries by a restore
  logic [ENTRIES-1:0] squash_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      squash_is[i] =
          is_flushed(entry_info_q[i].rob, rcv_all_restore_rs.valid, rcv_all_restore_rs.flush_rob);
    end
  end

  // Load shadow of each entry and the sources that the registered cancel clears
  logic  [ENTRIES-1:0][NUM_SRC-1:0] cancel_src_is;
  logic  [ENTRIES-1:0]              cancel_entry_is;
  ldep_t [ENTRIES-1:0]              entry_ldep_is;
  logic  [ENTRIES-1:0]              shadow_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_ldep_is[i] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        cancel_src_is[i][s] = ldep_cancelled(src_ldep_q[i][s], byp_all_cancel_is);
        entry_ldep_is[i] = entry_ldep_is[i] | src_ldep_q[i][s];
      end
      cancel_entry_is[i] = |cancel_src_is[i];
      shadow_is[i] = |ldep_age(entry_ldep_is[i]);
    end
  end

  // Wakeup by broadcast and capture from the result registers
  logic [ENTRIES-1:0][NUM_SRC-1:0] wake_hit_is;
  ldep_t [ENTRIES-1:0][NUM_SRC-1:0] wake_ldep_is;
  logic [ENTRIES-1:0][NUM_SRC-1:0] capture_is;
  logic [ENTRIES-1:0][NUM_SRC-1:0][XLEN-1:0] capture_value_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        wake_hit_is[i][s]  = 1'b0;
        wake_ldep_is[i][s] = '0;
        for (int b = 0; b < NUM_BUSES; b++) begin
          if ((b < NUM_INT_BUSES || HOLDS_FP) && iq_all_wake_is[b].valid
              && iq_all_wake_is[b].tag == src_tag_q[i][s]
              && src_tag_q[i][s].rclass == ((b < NUM_INT_BUSES) ? RC_INT : RC_FP)) begin
            wake_hit_is[i][s]  = 1'b1;
            wake_ldep_is[i][s] = wake_ldep_is[i][s] | iq_all_wake_is[b].ldep;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        capture_is[i][s] = 1'b0;
        capture_value_is[i][s] = '0;
        for (int b = 0; b < NUM_INT_BUSES; b++) begin
          if (byp_all_int_wb[b].valid && byp_all_int_wb[b].dst == src_tag_q[i][s]
              && src_tag_q[i][s].rclass == RC_INT) begin
            capture_is[i][s] = 1'b1;
            capture_value_is[i][s] |= byp_all_int_wb[b].value;
          end
        end
        for (int b = 0; b < NUM_FP_BUSES; b++) begin
          if (byp_all_fp_wb[b].valid && byp_all_fp_wb[b].dst == src_tag_q[i][s]
              && src_tag_q[i][s].rclass == RC_FP) begin
            capture_is[i][s] = 1'b1;
            capture_value_is[i][s] |= byp_all_fp_wb[b].value;
          end
        end
        capture_is[i][s] = capture_is[i][s] && !src_captured_q[i][s];
      end
    end
  end

  // Room per bank against the rank of each pick's port
  logic [PICKS-1:0][NUM_BANKS-1:0] int_room_ok_is;
  logic [PICKS-1:0][NUM_BANKS-1:0] fp_room_ok_is;

  for (genvar p = 0; p < PICKS; p++) begin : g_room
    if (INT_RANK[p] != '0) begin : g_int
      always_comb begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          int_room_ok_is[p][b] = prf_iq_int_room_wb[b] >= INT_RANK[p];
        end
      end
    end else begin : g_no_int
      assign int_room_ok_is[p] = '1;
    end

    if (FP_RANK[p] != '0) begin : g_fp
      always_comb begin
        for (int b = 0; b < NUM_BANKS; b++)
        fp_room_ok_is[p][b] = prf_iq_fp_room_wb[b] >= FP_RANK[p];
      end
    end else begin : g_no_fp
      assign fp_room_ok_is[p] = '1;
    end
  end

  // Entry decode, from flops only
  logic [ENTRIES-1:0][LAT_W-1:0] latency_is;
  logic [ENTRIES-1:0] fixed_is;
  logic [ENTRIES-1:0] writes_dst_is;
  logic [ENTRIES-1:0] serial_is;
  logic [ENTRIES-1:0] divide_is;
  logic [ENTRIES-1:0] wake_now_is;
  logic [ENTRIES-1:0] eligible_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      latency_is[i] = LAT_W'(select_latency(entry_info_q[i].uclass));
      fixed_is[i] = latency_is[i] != '0;
      writes_dst_is[i] = entry_info_q[i].dst.rclass inside {RC_INT, RC_FP};
      serial_is[i] = entry_info_q[i].uclass == UC_SYS;
      divide_is[i] = entry_info_q[i].uclass inside {UC_DIV, UC_FDIV};
      wake_now_is[i] = BROADCAST && fixed_is[i] && writes_dst_is[i] && latency_is[i] == LAT_W'(1);

      // The registered cancel masks the select of an entry that it returns to waiting
      eligible_is[i] = entry_valid_q[i] && !entry_issued_q[i] && !cancel_entry_is[i]
          && (&src_ready_q[i])
          && (!serial_is[i] || (entry_info_q[i].rob == rob_all_head_rt && rob_iq_drained_rt))
          && (!(rcv_iq_order_rt && entry_info_q[i].uclass == UC_LOAD)
              || entry_info_q[i].rob == rob_all_scan_rt);
    end
  end

  // Select requests of each pick
  logic [PICKS-1:0][ENTRIES-1:0] accept_is;
  logic [PICKS-1:0][ENTRIES-1:0] only_is;
  logic [PICKS-1:0][ENTRIES-1:0] room_ok_is;
  logic [PICKS-1:0][ENTRIES-1:0] booked_is;
  logic [PICKS-1:0][ENTRIES-1:0] bus_ok_is;
  logic [PICKS-1:0][ENTRIES-1:0] candidate_is;
  logic [PICKS-1:0][ENTRIES-1:0] request_is;
  logic [PICKS-1:0][ENTRIES-1:0] stalled_is;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        accept_is[p][i] = port_accepts(port_e'(PICK_PORT[p]), entry_info_q[i].uclass);
      end
    end

    for (int p = 0; p < PICKS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        only_is[p][i] = accept_is[p][i];
        for (int o = 0; o < PICKS; o++) begin
          if (o != p && accept_is[o][i]) only_is[p][i] = 1'b0;
        end

        room_ok_is[p][i] = 1'b1;
        if (fixed_is[i] && writes_dst_is[i]) begin
          room_ok_is[p][i] = (entry_info_q[i].dst.rclass == RC_FP) ?
              fp_room_ok_is[p][preg_bank(entry_info_q[i].dst.idx)] :
              int_room_ok_is[p][preg_bank(entry_info_q[i].dst.idx)];
        end

        // Closed slots are the bookings plus the fairness hold
        booked_is[p][i] = 1'b0;
        bus_ok_is[p][i] = !(divide_is[i] && !divide_open_q[p]);
        for (int k = 0; k < RES_W; k++) begin
          if (fixed_is[i] && latency_is[i] == LAT_W'(k + 1)) begin
            if (bus_busy_q[p][k]) booked_is[p][i] = 1'b1;
            if (slot_closed_q[p][k]) bus_ok_is[p][i] = 1'b0;
          end
        end

        candidate_is[p][i] = eligible_is[i] && accept_is[p][i] && bus_ok_is[p][i] && exe_ready_q[p];
        request_is[p][i] = candidate_is[p][i] && room_ok_is[p][i];

        // Kept off only by a booking, in a class that no other pick takes
        stalled_is[p][i] = eligible_is[i] && only_is[p][i] && exe_ready_q[p] &&
            room_ok_is[p][i] && booked_is[p][i];
      end
    end
  end

  // Oldest request of each pick, and the second oldest of pick 1
  logic [PICKS-1:0][ENTRIES-1:0] lead_is;
  logic [ENTRIES-1:0] second_is;
  logic conflict_is;
  logic [PICKS-1:0][ENTRIES-1:0] grant_is;
  logic [PICKS-1:0] select_is;

  always_comb begin
    second_is = '0;
    for (int p = 0; p < PICKS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        lead_is[p][i] = request_is[p][i] && !(|(request_is[p] & entry_older_q[i]));
      end
    end
    if (PICKS > 1) begin
      for (int i = 0; i < ENTRIES; i++) begin
        second_is[i] = request_is[1][i] && exactly_one(request_is[1] & entry_older_q[i]);
      end
    end

    // Pick 1 falls back to its second oldest when its oldest is pick 0's grant
    conflict_is = (PICKS > 1) && |(lead_is[0] & lead_is[PICKS-1]);
    for (int p = 0; p < PICKS; p++) begin
      grant_is[p]  = (p > 0 && conflict_is) ? second_is : lead_is[p];
      select_is[p] = |grant_is[p];
    end
  end

  // Immediate broadcast of each pick
  // Pick 1 muxes the tags of both of its choices and takes one by the conflict,
  // so that its tag is ready one grant depth after the requests.
  logic  [PICKS-1:0] now_valid_is;
  ptag_t [PICKS-1:0] now_tag_is;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      logic  lead_valid;
      logic  second_valid;
      ptag_t lead_tag;
      ptag_t second_tag;
      lead_valid   = 1'b0;
      second_valid = 1'b0;
      lead_tag     = '0;
      second_tag   = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        lead_valid |= lead_is[p][i] && wake_now_is[i];
        lead_tag |= {$bits(ptag_t) {lead_is[p][i]}} & entry_info_q[i].dst;
        if (p > 0) begin
          second_valid |= second_is[i] && wake_now_is[i];
          second_tag |= {$bits(ptag_t) {second_is[i]}} & entry_info_q[i].dst;
        end
      end
      now_valid_is[p] = (p > 0 && conflict_is) ? second_valid : lead_valid;
      now_tag_is[p]   = (p > 0 && conflict_is) ? second_tag : lead_tag;
    end
  end

  // Entry view with this cycle's capture merged
  iq_uop_t [ENTRIES-1:0] merged_uop_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      merged_uop_is[i].ctl = entry_info_q[i];

      // Keep the restore point of a bound branch in the branch queue only
      if (QUEUE != Q_IA) merged_uop_is[i].ctl.bound_pt = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        merged_uop_is[i].opnd[s].tag = src_tag_q[i][s];
        merged_uop_is[i].opnd[s].ready = src_ready_q[i][s];
        merged_uop_is[i].opnd[s].captured = src_captured_q[i][s] || capture_is[i][s];
        merged_uop_is[i].opnd[s].ldep = src_ldep_q[i][s];
        merged_uop_is[i].opnd[s].value = capture_is[i][s] ? capture_value_is[i][s]
                                                          : src_value_q[i][s];
      end
    end
  end

  // Selected micro-op of each pick
  iq_uop_t [PICKS-1:0]            select_uop_is;
  logic    [PICKS-1:0][LAT_W-1:0] select_latency_is;
  logic    [PICKS-1:0]            select_fixed_is;
  logic    [PICKS-1:0]            select_writes_is;
  logic    [PICKS-1:0]            select_kept_is;
  logic    [PICKS-1:0]            select_leave_is;
  logic    [PICKS-1:0]            select_divide_is;
  ldep_t   [PICKS-1:0]            select_ldep_is;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      logic [UOP_W-1:0] bits;
      bits = '0;
      select_latency_is[p] = '0;
      select_ldep_is[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        bits |= {UOP_W{grant_is[p][i]}} & UOP_W'(merged_uop_is[i]);
        select_latency_is[p] |= {LAT_W{grant_is[p][i]}} & latency_is[i];
        select_ldep_is[p] |= {$bits(ldep_t) {grant_is[p][i]}} & entry_ldep_is[i];
      end
      select_uop_is[p] = iq_uop_t'(bits);
      select_fixed_is[p] = |(grant_is[p] & fixed_is);
      select_writes_is[p] = |(grant_is[p] & writes_dst_is);
      select_kept_is[p] = |(grant_is[p] & ~squash_is);
      select_leave_is[p] = |(grant_is[p] & ~squash_is & ~shadow_is);
      select_divide_is[p] = |(grant_is[p] & divide_is);
    end
  end

  // Select report, serial issue and own broadcast of each pick
  // Only the bound checker reads the delayed broadcast valid bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PICKS-1:0] wake_delay_valid_is;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      wake_delay_valid_is[p] = wake_delay_q[p][0].valid;
      iq_prf_select_is[p].valid = select_fixed_is[p] && select_writes_is[p];
      iq_prf_select_is[p].dst = select_uop_is[p].ctl.dst;
      iq_prf_select_is[p].latency = select_latency_is[p];

      if (now_valid_is[p]) begin
        iq_wake_is[p].valid = 1'b1;
        iq_wake_is[p].tag   = now_tag_is[p];
        iq_wake_is[p].ldep  = ldep_age(select_ldep_is[p]);
      end else begin
        iq_wake_is[p].valid = wake_delay_q[p][0].valid &&
            !ldep_cancelled(wake_delay_q[p][0].ldep, byp_all_cancel_is);
        iq_wake_is[p].tag = wake_delay_q[p][0].tag;
        iq_wake_is[p].ldep = ldep_age(wake_delay_q[p][0].ldep) | ldep_t'(OWN_LDEP[p]);
      end
    end
    iq_serial_issued_is = |(grant_is[0] & serial_is);
  end

  // Next entry state
  // An entry selected inside a load shadow stays, issued, until the shadow
  // has passed. A cancel in that time returns it to waiting.
  logic [ENTRIES-1:0] grant_any_is;
  logic [ENTRIES-1:0] resolve_is;
  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] issued_d;
  ldep_t [ENTRIES-1:0][NUM_SRC-1:0] ldep_d;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_d;
  logic [ENTRIES-1:0][NUM_SRC-1:0] ready_d;
  logic [ENTRIES-1:0][NUM_SRC-1:0] captured_d;
  logic [IQ_OCC_W-1:0] count_d;

  always_comb begin
    grant_any_is = '0;
    for (int p = 0; p < PICKS; p++) grant_any_is = grant_any_is | grant_is[p];
    resolve_is = entry_issued_q & ~cancel_entry_is & ~shadow_is;
    valid_d = (entry_valid_q & ~(grant_any_is & ~shadow_is) & ~resolve_is & ~squash_is) |
        write_kept_is;
    issued_d = ((grant_any_is & shadow_is) | (entry_issued_q & ~cancel_entry_is & ~resolve_is)) &
        ~squash_is & ~write_any_is;
    count_d = IQ_OCC_W'($countones((entry_valid_q & ~squash_is & ~resolve_is) | write_kept_is));
    for (int p = 0; p < PICKS; p++) count_d = count_d - IQ_OCC_W'(select_leave_is[p]);

    // Rewrite the row of a new entry and clear its column, row first
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (write_any_is[i]) begin
          older_d[i][j] = entry_valid_q[j];
          for (int k = 0; k < WRITES; k++) begin
            older_d[i][j] = older_d[i][j] || (write_hot_is[k][i] && write_before_is[k][j]);
          end
        end else if (write_any_is[j]) begin
          older_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = entry_older_q[i][j];
        end
      end
    end

    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        ready_d[i][s] = src_ready_q[i][s] || wake_hit_is[i][s] || capture_is[i][s];
        captured_d[i][s] = src_captured_q[i][s] || capture_is[i][s];
        ldep_d[i][s] = captured_d[i][s] ? '0 : ldep_age(src_ldep_q[i][s]) | wake_ldep_is[i][s];
        if (cancel_src_is[i][s]) begin
          ready_d[i][s] = capture_is[i][s];
          ldep_d[i][s]  = '0;
        end
        for (int k = 0; k < WRITES; k++) begin
          if (write_hot_is[k][i]) begin
            ready_d[i][s] = dsp_iq_write_ds[k].uop.opnd[s].ready;
            captured_d[i][s] = dsp_iq_write_ds[k].uop.opnd[s].captured;
            ldep_d[i][s] = dsp_iq_write_ds[k].uop.opnd[s].ldep;
          end
        end
      end
    end
  end

  // Result-bus reservation, fairness hold, delayed broadcasts and divide window of each pick
  // A reservation or broadcast whose micro-op the registered cancel kills is dropped.
  logic       [PICKS-1:0][     RES_W-1:0] bus_busy_d;
  ldep_t      [PICKS-1:0][     RES_W-1:0] bus_ldep_d;
  logic       [PICKS-1:0][     RES_W-1:0] hold_is;
  logic       [PICKS-1:0][     RES_W-1:0] slot_closed_d;
  wake_slot_t [PICKS-1:0][WAKE_DEPTH-1:0] wake_delay_d;
  logic       [PICKS-1:0]                 divide_open_d;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      for (int k = 0; k < RES_W; k++) begin
        if (k + 1 < RES_W) begin
          bus_busy_d[p][k] = bus_busy_q[p][k+1] &&
              !ldep_cancelled(bus_ldep_q[p][k+1], byp_all_cancel_is);
          bus_ldep_d[p][k] = ldep_age(bus_ldep_q[p][k+1]);
        end else begin
          bus_busy_d[p][k] = 1'b0;
          bus_ldep_d[p][k] = '0;
        end
        if (select_is[p] && select_fixed_is[p] && select_latency_is[p] == LAT_W'(k + 2)) begin
          bus_busy_d[p][k] = 1'b1;
          bus_ldep_d[p][k] = ldep_age(select_ldep_is[p]);
        end
      end

      // Hold longer latencies for a cycle while a stalled micro-op waits, because their
      // bookings would meet its bus cycle again
      for (int k = 0; k < RES_W; k++) begin
        hold_is[p][k] = 1'b0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (stalled_is[p][i] && latency_is[i] < LAT_W'(k + 1)) hold_is[p][k] = 1'b1;
        end
        slot_closed_d[p][k] = bus_busy_d[p][k] || hold_is[p][k];
      end

      for (int d = 0; d < WAKE_DEPTH; d++) begin
        if (d + 1 < WAKE_DEPTH) begin
          wake_delay_d[p][d] = wake_delay_q[p][d+1];
          wake_delay_d[p][d].valid = wake_delay_q[p][d+1].valid &&
              !ldep_cancelled(wake_delay_q[p][d+1].ldep, byp_all_cancel_is);
          wake_delay_d[p][d].ldep = ldep_age(wake_delay_q[p][d+1].ldep);
        end else begin
          wake_delay_d[p][d] = '0;
        end
        if (BROADCAST && select_fixed_is[p] && select_writes_is[p]
            && select_latency_is[p] == LAT_W'(d + 2)) begin
          wake_delay_d[p][d].valid = 1'b1;
          wake_delay_d[p][d].tag   = select_uop_is[p].ctl.dst;
          wake_delay_d[p][d].rob   = select_uop_is[p].ctl.rob;
          wake_delay_d[p][d].ldep  = ldep_age(select_ldep_is[p]);
        end
        if (!BROADCAST || is_flushed(
                wake_delay_d[p][d].rob, rcv_all_restore_rs.valid, rcv_all_restore_rs.flush_rob
            )) begin
          wake_delay_d[p][d].valid = 1'b0;
        end
      end

      // Close divides for two cycles after a divide select, whatever becomes of it, because
      // the registered divide ready shows the unit's answer to it only from the third cycle
      divide_open_d[p] = DIVIDER[p] && exe_iq_div_ready_is[p] && !select_divide_is[p] &&
          !divide_sent_q[p];
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_issued_q <= '0;
      entry_older_q <= '0;
      src_ready_q <= '0;
      src_captured_q <= '0;
      src_ldep_q <= '0;
      exe_ready_q <= '0;
      divide_open_q <= '0;
      divide_sent_q <= '0;
      bus_busy_q <= '0;
      bus_ldep_q <= '0;
      slot_closed_q <= '0;
      wake_delay_q <= '0;
      count_q <= '0;
      pl_valid_q <= '0;
    end else begin
      entry_valid_q <= valid_d;
      entry_issued_q <= issued_d;
      entry_older_q <= older_d;
      src_ready_q <= ready_d;
      src_captured_q <= captured_d;
      src_ldep_q <= ldep_d;
      exe_ready_q <= exe_iq_ready_is;
      divide_open_q <= divide_open_d;
      divide_sent_q <= select_divide_is & DIVIDER;
      bus_busy_q <= bus_busy_d;
      bus_ldep_q <= bus_ldep_d;
      slot_closed_q <= slot_closed_d;
      wake_delay_q <= wake_delay_d;
      count_q <= count_d;
      pl_valid_q <= select_kept_is;
    end
  end

  // Entry payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int k = 0; k < WRITES; k++) begin
        if (write_hot_is[k][i]) entry_info_q[i] <= dsp_iq_write_ds[k].uop.ctl;
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (write_any_is[i]) begin
          for (int k = 0; k < WRITES; k++) begin
            if (write_hot_is[k][i]) begin
              src_tag_q[i][s]   <= dsp_iq_write_ds[k].uop.opnd[s].tag;
              src_value_q[i][s] <= dsp_iq_write_ds[k].uop.opnd[s].value;
            end
          end
        end else if (capture_is[i][s]) begin
          src_value_q[i][s] <= capture_value_is[i][s];
        end
      end
    end
  end

  // PL register of each pick, with the load dependence moved on to the PL cycle
  iq_uop_t [PICKS-1:0] pl_uop_d;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      pl_uop_d[p] = select_uop_is[p];
      for (int s = 0; s < NUM_SRC; s++) begin
        pl_uop_d[p].opnd[s].ldep = ldep_age(select_uop_is[p].opnd[s].ldep);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PICKS; p++) begin
      if (select_is[p]) pl_uop_q[p] <= pl_uop_d[p];
    end
  end

  assign iq_dsp_count_ds = count_q;

  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      iq_byp_uop_pl[p].valid = pl_valid_q[p];
      iq_byp_uop_pl[p].uop   = pl_uop_q[p];
    end
  end

endmodule
