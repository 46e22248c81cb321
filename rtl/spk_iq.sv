// Spantik-PRF issue queue

module spk_iq
  import spk_pkg::*;
#(
    parameter  cfg_t  CFG   = CFG_SERVER,
    parameter  port_e PORT  = PORT_I0,
    localparam int    OCC_W = 5
) (
    input logic clk,
    input logic rst_n,

    // Queue write
    input  iq_write_t [IQ_WRITES-1:0] dsp_iq_write_ds,
    output logic      [    OCC_W-1:0] iq_dsp_count_ds,

    // Wakeup and capture
    input  wake_t   [    NUM_BUSES-1:0] iq_all_wake_is,
    output wake_t                       iq_wake_is,
    input  result_t [NUM_INT_BUSES-1:0] byp_all_int_wb,
    input  result_t [ NUM_FP_BUSES-1:0] byp_all_fp_wb,

    // Registered load-miss cancel
    input logic [NUM_LOAD_PORTS-1:0] byp_all_cancel_is,

    // Select conditions
    input logic                                exe_iq_ready_is,
    // A port reads only the room of the files that it writes
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_int_room_wb,
    input logic    [NUM_BANKS-1:0][ROOM_W-1:0] prf_iq_fp_room_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input rob_id_t                             rob_all_head_rt,
    input logic                                rob_iq_drained_rt,
    input rob_id_t                             rob_all_scan_rt,
    input logic                                rcv_iq_order_rt,

    // Select and payload
    output select_t iq_prf_select_is,
    output pl_uop_t iq_byp_uop_pl,
    output logic    iq_serial_issued_is,

    // Recovery, of which only the flush id is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ENTRIES = int'(CFG.iq_entries);
  localparam int LAT_W = 3;
  localparam int UOP_W = $bits(iq_uop_t);

  // Writer rank of this port in each register file
  function automatic int unsigned int_rank(port_e port);
    unique case (port)
      PORT_I0: return 1;
      PORT_I1: return 2;
      PORT_I2: return 3;
      PORT_I3: return 4;
      PORT_L0: return 5;
      PORT_L1: return 6;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned fp_rank(port_e port);
    unique case (port)
      PORT_F0: return 1;
      PORT_F1: return 2;
      PORT_L0: return 3;
      PORT_L1: return 4;
      default: return 0;
    endcase
  endfunction

  // Select-to-result latency, with loads scheduled for a hit
  function automatic int unsigned select_latency(uclass_e uclass);
    if (uclass == UC_LOAD) return CFG.lat_load;
    return class_latency(CFG, uclass);
  endfunction

  // Longest fixed latency among the classes of this port
  function automatic int unsigned port_max_latency(port_e port);
    int unsigned longest = 0;
    for (int c = 0; c < 16; c++) begin
      if (port_accepts(port, uclass_e'(c)) && select_latency(uclass_e'(c)) > longest) begin
        longest = select_latency(uclass_e'(c));
      end
    end
    return longest;
  endfunction

  localparam logic [ROOM_W-1:0] INT_RANK = ROOM_W'(int_rank(PORT));
  localparam logic [ROOM_W-1:0] FP_RANK = ROOM_W'(fp_rank(PORT));
  localparam int MAX_LAT = int'(port_max_latency(PORT));
  localparam int RES_W = (MAX_LAT > 2) ? MAX_LAT : 2;
  localparam int WAKE_DEPTH = (MAX_LAT > 3) ? MAX_LAT - 1 : 2;
  localparam bit BROADCAST = PORT != PORT_S0;

  // Load dependence that this port's own broadcast adds, one load per cycle
  function automatic ldep_t own_ldep(port_e port);
    ldep_t result = '0;
    if (port == PORT_L0) result[0][0] = 1'b1;
    if (port == PORT_L1) result[1][0] = 1'b1;
    return result;
  endfunction

  localparam ldep_t OWN_LDEP = own_ldep(PORT);

  typedef struct packed {
    logic valid;
    ptag_t tag;
    rob_id_t rob;
    ldep_t ldep;
  } wake_slot_t;

  function automatic logic is_flushed(rob_id_t rob, logic flush, rob_id_t flush_rob);
    return flush && !rob_older(rob, flush_rob);
  endfunction

  function automatic logic [ENTRIES-1:0] lowest_one(logic [ENTRIES-1:0] vec);
    return vec & (~vec + ENTRIES'(1));
  endfunction

  function automatic logic [ENTRIES-1:0] reverse(logic [ENTRIES-1:0] vec);
    logic [ENTRIES-1:0] result;
    for (int i = 0; i < ENTRIES; i++) result[i] = vec[ENTRIES-1-i];
    return result;
  endfunction

  // Entry state
  logic       [   ENTRIES-1:0]                        entry_valid_q;
  logic       [   ENTRIES-1:0]                        entry_issued_q;
  logic       [   ENTRIES-1:0][ENTRIES-1:0]           entry_older_q;
  logic       [   ENTRIES-1:0][NUM_SRC-1:0]           src_ready_q;
  logic       [   ENTRIES-1:0][NUM_SRC-1:0]           src_captured_q;
  ldep_t      [   ENTRIES-1:0][NUM_SRC-1:0]           src_ldep_q;
  uop_ctl_t   [   ENTRIES-1:0]                        entry_info_q;
  ptag_t      [   ENTRIES-1:0][NUM_SRC-1:0]           src_tag_q;
  logic       [   ENTRIES-1:0][NUM_SRC-1:0][XLEN-1:0] src_value_q;

  logic                                               exe_ready_q;
  logic       [     RES_W-1:0]                        bus_busy_q;
  ldep_t      [     RES_W-1:0]                        bus_ldep_q;
  wake_slot_t [WAKE_DEPTH-1:0]                        wake_delay_q;
  logic       [     OCC_W-1:0]                        count_q;
  logic                                               pl_valid_q;
  iq_uop_t                                            pl_uop_q;

  // Free entries for the two writes
  logic       [   ENTRIES-1:0]                        free_is;
  logic       [ IQ_WRITES-1:0][ENTRIES-1:0]           write_hot_is;
  logic       [ IQ_WRITES-1:0][ENTRIES-1:0]           write_keep_is;
  logic       [   ENTRIES-1:0]                        write_any_is;

  always_comb begin
    free_is = ~entry_valid_q;
    write_hot_is[0] = lowest_one(free_is) & {ENTRIES{dsp_iq_write_ds[0].valid}};
    write_hot_is[1] = reverse(lowest_one(reverse(free_is))) & {ENTRIES{dsp_iq_write_ds[1].valid}};
    for (int k = 0; k < IQ_WRITES; k++) begin
      write_keep_is[k] = write_hot_is[k] &
          {ENTRIES{!is_flushed(dsp_iq_write_ds[k].uop.ctl.rob, rcv_all_restore_rs.valid,
                               rcv_all_restore_rs.flush_rob)}};
    end
    write_any_is = write_hot_is[0] | write_hot_is[1];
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
          if (iq_all_wake_is[b].valid && iq_all_wake_is[b].tag == src_tag_q[i][s]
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

  // Room check per bank against this port's rank
  logic [NUM_BANKS-1:0] int_room_ok_is;
  logic [NUM_BANKS-1:0] fp_room_ok_is;

  if (INT_RANK != '0) begin : g_int_room
    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) int_room_ok_is[b] = prf_iq_int_room_wb[b] >= INT_RANK;
    end
  end else begin : g_no_int_room
    assign int_room_ok_is = '1;
  end

  if (FP_RANK != '0) begin : g_fp_room
    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) fp_room_ok_is[b] = prf_iq_fp_room_wb[b] >= FP_RANK;
    end
  end else begin : g_no_fp_room
    assign fp_room_ok_is = '1;
  end

  // Select requests
  logic [ENTRIES-1:0][LAT_W-1:0] latency_is;
  logic [ENTRIES-1:0] fixed_is;
  logic [ENTRIES-1:0] writes_dst_is;
  logic [ENTRIES-1:0] serial_is;
  logic [ENTRIES-1:0] ordered_is;
  logic [ENTRIES-1:0] wake_now_is;
  logic [ENTRIES-1:0] room_ok_is;
  logic [ENTRIES-1:0] bus_ok_is;
  logic [ENTRIES-1:0] candidate_is;
  logic [ENTRIES-1:0] request_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      latency_is[i] = LAT_W'(select_latency(entry_info_q[i].uclass));
      fixed_is[i] = latency_is[i] != '0;
      writes_dst_is[i] = entry_info_q[i].dst.rclass inside {RC_INT, RC_FP};
      serial_is[i] = entry_info_q[i].uclass == UC_SYS;
      ordered_is[i] = rcv_iq_order_rt && entry_info_q[i].uclass == UC_LOAD;
      wake_now_is[i] = BROADCAST && fixed_is[i] && writes_dst_is[i] && latency_is[i] == LAT_W'(1);

      room_ok_is[i] = 1'b1;
      if (fixed_is[i] && writes_dst_is[i]) begin
        room_ok_is[i] = (entry_info_q[i].dst.rclass == RC_FP) ?
            fp_room_ok_is[preg_bank(entry_info_q[i].dst.idx)] :
            int_room_ok_is[preg_bank(entry_info_q[i].dst.idx)];
      end

      bus_ok_is[i] = 1'b1;
      for (int k = 0; k < RES_W; k++) begin
        if (fixed_is[i] && latency_is[i] == LAT_W'(k + 1) && bus_busy_q[k]) bus_ok_is[i] = 1'b0;
      end

      // The registered cancel masks the select of an entry that it returns to waiting
      candidate_is[i] = entry_valid_q[i] && !entry_issued_q[i] && !cancel_entry_is[i]
          && (&src_ready_q[i]) && bus_ok_is[i]
          && (!serial_is[i] || (entry_info_q[i].rob == rob_all_head_rt && rob_iq_drained_rt)) &&
          (!ordered_is[i] || entry_info_q[i].rob == rob_all_scan_rt) && exe_ready_q;
      request_is[i] = candidate_is[i] && room_ok_is[i];
    end
  end

  // Oldest-first grant from the age matrix
  logic [ENTRIES-1:0] grant_is;
  logic               select_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      grant_is[i] = request_is[i] && !(|(request_is & entry_older_q[i]));
    end
    select_is = |request_is;
  end

  // Entry view with this cycle's capture merged
  iq_uop_t [ENTRIES-1:0] merged_uop_is;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      merged_uop_is[i].ctl = entry_info_q[i];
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

  // Selected micro-op
  logic    [UOP_W-1:0] select_bits_is;
  iq_uop_t             select_uop_is;
  logic    [LAT_W-1:0] select_latency_is;
  logic                select_fixed_is;
  logic                select_writes_is;
  logic                select_wake_now_is;
  logic                select_kept_is;
  logic                select_leave_is;
  ldep_t               select_ldep_is;

  always_comb begin
    select_bits_is = '0;
    select_latency_is = '0;
    select_ldep_is = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      select_bits_is |= {UOP_W{grant_is[i]}} & UOP_W'(merged_uop_is[i]);
      select_latency_is |= {LAT_W{grant_is[i]}} & latency_is[i];
      select_ldep_is |= {$bits(ldep_t) {grant_is[i]}} & entry_ldep_is[i];
    end
    select_uop_is = iq_uop_t'(select_bits_is);
    select_fixed_is = |(grant_is & fixed_is);
    select_writes_is = |(grant_is & writes_dst_is);
    select_wake_now_is = |(grant_is & wake_now_is);
    select_kept_is = |(grant_is & ~squash_is);
    select_leave_is = |(grant_is & ~squash_is & ~shadow_is);
  end

  // Select report, serial issue and own broadcast
  always_comb begin
    iq_prf_select_is.valid = select_fixed_is && select_writes_is;
    iq_prf_select_is.dst = select_uop_is.ctl.dst;
    iq_prf_select_is.latency = select_latency_is;

    iq_serial_issued_is = |(grant_is & serial_is);

    if (select_wake_now_is) begin
      iq_wake_is.valid = 1'b1;
      iq_wake_is.tag   = select_uop_is.ctl.dst;
      iq_wake_is.ldep  = ldep_age(select_ldep_is);
    end else begin
      iq_wake_is.valid = wake_delay_q[0].valid &&
          !ldep_cancelled(wake_delay_q[0].ldep, byp_all_cancel_is);
      iq_wake_is.tag = wake_delay_q[0].tag;
      iq_wake_is.ldep = ldep_age(wake_delay_q[0].ldep) | OWN_LDEP;
    end
  end

  // Next entry state
  // An entry selected inside a load shadow stays, issued, until the shadow
  // has passed. A cancel in that time returns it to waiting.
  logic [ENTRIES-1:0] resolve_is;
  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] issued_d;
  ldep_t [ENTRIES-1:0][NUM_SRC-1:0] ldep_d;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_d;
  logic [ENTRIES-1:0][NUM_SRC-1:0] ready_d;
  logic [ENTRIES-1:0][NUM_SRC-1:0] captured_d;
  logic [OCC_W-1:0] count_d;

  always_comb begin
    resolve_is = entry_issued_q & ~cancel_entry_is & ~shadow_is;
    valid_d = (entry_valid_q & ~(grant_is & ~shadow_is) & ~resolve_is & ~squash_is) |
        write_keep_is[0] | write_keep_is[1];
    issued_d = ((grant_is & shadow_is) | (entry_issued_q & ~cancel_entry_is & ~resolve_is)) &
        ~squash_is & ~write_any_is;
    count_d = OCC_W'($countones((entry_valid_q & ~squash_is & ~resolve_is) | write_keep_is[0] |
                                write_keep_is[1])) - OCC_W'(select_leave_is);

    // Rewrite the row of a new entry and clear its column, row first
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (write_any_is[i]) begin
          older_d[i][j] = entry_valid_q[j] || (write_hot_is[1][i] && write_hot_is[0][j]);
        end else if (write_any_is[j]) begin
          older_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = entry_older_q[i][j];
        end
      end
    end

    for (int i = 0; i < ENTRIES; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (write_hot_is[0][i]) begin
          ready_d[i][s] = dsp_iq_write_ds[0].uop.opnd[s].ready;
          captured_d[i][s] = dsp_iq_write_ds[0].uop.opnd[s].captured;
          ldep_d[i][s] = dsp_iq_write_ds[0].uop.opnd[s].ldep;
        end else if (write_hot_is[1][i]) begin
          ready_d[i][s] = dsp_iq_write_ds[1].uop.opnd[s].ready;
          captured_d[i][s] = dsp_iq_write_ds[1].uop.opnd[s].captured;
          ldep_d[i][s] = dsp_iq_write_ds[1].uop.opnd[s].ldep;
        end else if (cancel_src_is[i][s]) begin
          ready_d[i][s] = capture_is[i][s];
          captured_d[i][s] = src_captured_q[i][s] || capture_is[i][s];
          ldep_d[i][s] = '0;
        end else begin
          ready_d[i][s] = src_ready_q[i][s] || wake_hit_is[i][s] || capture_is[i][s];
          captured_d[i][s] = src_captured_q[i][s] || capture_is[i][s];
          ldep_d[i][s] = captured_d[i][s] ? '0 : ldep_age(src_ldep_q[i][s]) | wake_ldep_is[i][s];
        end
      end
    end
  end

  // Reservation of result-bus cycles and delayed broadcasts
  // A reservation or broadcast whose micro-op the registered cancel kills is dropped
  logic [RES_W-1:0] bus_busy_d;
  ldep_t [RES_W-1:0] bus_ldep_d;
  wake_slot_t [WAKE_DEPTH-1:0] wake_delay_d;

  always_comb begin
    for (int k = 0; k < RES_W; k++) begin
      if (k + 1 < RES_W) begin
        bus_busy_d[k] = bus_busy_q[k+1] && !ldep_cancelled(bus_ldep_q[k+1], byp_all_cancel_is);
        bus_ldep_d[k] = ldep_age(bus_ldep_q[k+1]);
      end else begin
        bus_busy_d[k] = 1'b0;
        bus_ldep_d[k] = '0;
      end
      if (select_is && select_fixed_is && select_latency_is == LAT_W'(k + 2)) begin
        bus_busy_d[k] = 1'b1;
        bus_ldep_d[k] = ldep_age(select_ldep_is);
      end
    end

    for (int d = 0; d < WAKE_DEPTH; d++) begin
      if (d + 1 < WAKE_DEPTH) begin
        wake_delay_d[d] = wake_delay_q[d+1];
        wake_delay_d[d].valid = wake_delay_q[d+1].valid &&
            !ldep_cancelled(wake_delay_q[d+1].ldep, byp_all_cancel_is);
        wake_delay_d[d].ldep = ldep_age(wake_delay_q[d+1].ldep);
      end else begin
        wake_delay_d[d] = '0;
      end
      if (BROADCAST && select_fixed_is && select_writes_is
          && select_latency_is == LAT_W'(d + 2)) begin
        wake_delay_d[d].valid = 1'b1;
        wake_delay_d[d].tag   = select_uop_is.ctl.dst;
        wake_delay_d[d].rob   = select_uop_is.ctl.rob;
        wake_delay_d[d].ldep  = ldep_age(select_ldep_is);
      end
      if (!BROADCAST || is_flushed(
              wake_delay_d[d].rob, rcv_all_restore_rs.valid, rcv_all_restore_rs.flush_rob
          )) begin
        wake_delay_d[d].valid = 1'b0;
      end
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
      exe_ready_q <= 1'b0;
      bus_busy_q <= '0;
      bus_ldep_q <= '0;
      wake_delay_q <= '0;
      count_q <= '0;
      pl_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= valid_d;
      entry_issued_q <= issued_d;
      entry_older_q <= older_d;
      src_ready_q <= ready_d;
      src_captured_q <= captured_d;
      src_ldep_q <= ldep_d;
      exe_ready_q <= exe_iq_ready_is;
      bus_busy_q <= bus_busy_d;
      bus_ldep_q <= bus_ldep_d;
      wake_delay_q <= wake_delay_d;
      count_q <= count_d;
      pl_valid_q <= select_kept_is;
    end
  end

  // Entry payload
  uop_ctl_t [IQ_WRITES-1:0] write_info_ds;

  always_comb begin
    for (int k = 0; k < IQ_WRITES; k++) begin
      write_info_ds[k] = dsp_iq_write_ds[k].uop.ctl;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (write_any_is[i]) begin
        entry_info_q[i] <= write_hot_is[0][i] ? write_info_ds[0] : write_info_ds[1];
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (write_any_is[i]) begin
          src_tag_q[i][s] <= write_hot_is[0][i] ? dsp_iq_write_ds[0].uop.opnd[s].tag
                                                 : dsp_iq_write_ds[1].uop.opnd[s].tag;
          src_value_q[i][s] <= write_hot_is[0][i] ? dsp_iq_write_ds[0].uop.opnd[s].value
                                                   : dsp_iq_write_ds[1].uop.opnd[s].value;
        end else if (capture_is[i][s]) begin
          src_value_q[i][s] <= capture_value_is[i][s];
        end
      end
    end
  end

  // PL register, with the load dependence moved on to the PL cycle
  iq_uop_t pl_uop_d;

  always_comb begin
    pl_uop_d = select_uop_is;
    for (int s = 0; s < NUM_SRC; s++) pl_uop_d.opnd[s].ldep = ldep_age(select_uop_is.opnd[s].ldep);
  end

  always_ff @(posedge clk) begin
    if (select_is) pl_uop_q <= pl_uop_d;
  end

  assign iq_dsp_count_ds = count_q;
  assign iq_byp_uop_pl.valid = pl_valid_q;
  assign iq_byp_uop_pl.uop = pl_uop_q;

endmodule
