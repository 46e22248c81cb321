// Decode queue

module spk_decode_queue
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Decode port
    input  logic       dec_dq_valid_dq,
    input  dec_group_t dec_dq_group_dq,
    output logic       dq_dec_ready_dq,

    // Recovery
    input resolve_t [NUM_BRANCH_PORTS-1:0] bru_dq_resolve_ex,
    // Only valid and kind of the restore matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                        rcv_all_restore_rs,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rename
    output dec_uop_t [DEC_WIDTH-1:0] dq_rat_head_rn1,
    input  logic     [  COUNT_W-1:0] rat_dq_take_rn1
);

  localparam int ENTRIES = CFG.dq_entries;
  localparam int OCC_W = $clog2(ENTRIES + 1);
  localparam int READY_LIMIT = ENTRIES - DEC_WIDTH;

  typedef logic [ENTRIES-1:0] ptr_t;
  typedef logic [OCC_W-1:0] occ_t;

  ptr_t                     dq_head_q;
  ptr_t                     dq_tail_q;
  occ_t                     dq_count_q;
  logic                     dq_ready_q;
  logic                     dq_discard_q;
  logic                     dq_holdoff_q;
  dec_uop_t [  ENTRIES-1:0] dq_entry_q;

  ptr_t                     dq_head_next;
  ptr_t                     dq_tail_next;
  occ_t                     dq_count_next;
  logic                     dq_ready_next;
  logic                     dq_discard_next;
  logic                     dq_holdoff_next;

  logic                     dec_handshake_dq;
  logic                     dec_keep_dq;
  logic     [  COUNT_W-1:0] dec_count_dq;
  logic     [  COUNT_W-1:0] dq_write_count_dq;
  logic                     rcv_restore_rs;
  logic                     rcv_resolution_rs;
  logic                     bru_mispredict_ex;
  ptr_t     [DEC_WIDTH-1:0] dq_write_slot_dq;
  logic     [  ENTRIES-1:0] dq_write_en_dq;

  // Rotate a one-hot pointer towards higher entries
  function automatic ptr_t ptr_rotate(ptr_t ptr, int amount);
    ptr_t result;
    for (int e = 0; e < ENTRIES; e++) begin
      int target;
      target = e + amount;
      if (target >= ENTRIES) target -= ENTRIES;
      result[target] = ptr[e];
    end
    return result;
  endfunction

  function automatic ptr_t ptr_advance(ptr_t ptr, logic [COUNT_W-1:0] amount);
    ptr_t result;
    result = ptr;
    for (int k = 1; k <= DEC_WIDTH; k++) begin
      if (amount == COUNT_W'(k)) result = ptr_rotate(ptr, k);
    end
    return result;
  endfunction

  // Count the valid prefix of the offered group
  always_comb begin
    dec_count_dq = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (dec_dq_group_dq.uop[s].valid && dec_count_dq == COUNT_W'(s)) begin
        dec_count_dq = COUNT_W'(s + 1);
      end
    end
  end

  // Decide whether the offered group is kept
  //
  // Decode follows a resolution from the cycle it is presented, with or without a checkpoint,
  // so the restart of a winning resolution can be offered in the restore cycle. After any other
  // restore decode learns the restart from the flush, and what it offers in the restore and
  // flush cycles belongs to a request that lost.
  assign rcv_restore_rs    = rcv_all_restore_rs.valid;
  assign rcv_resolution_rs = rcv_all_restore_rs.kind inside {RK_MISPREDICT, RK_BOUND};
  assign dec_handshake_dq  = dec_dq_valid_dq && dq_ready_q;

  always_comb begin
    if (rcv_restore_rs) begin
      dec_keep_dq = dec_handshake_dq && rcv_resolution_rs && dec_dq_group_dq.new_stream;
    end else if (dq_discard_q) begin
      dec_keep_dq = dec_handshake_dq && dec_dq_group_dq.new_stream && !dq_holdoff_q;
    end else begin
      dec_keep_dq = dec_handshake_dq;
    end
  end

  assign dq_write_count_dq = dec_keep_dq ? dec_count_dq : '0;

  // Track the discard window after a restore
  always_comb begin
    dq_holdoff_next = rcv_restore_rs && !rcv_resolution_rs;
    if (rcv_restore_rs || dq_discard_q) begin
      dq_discard_next = !dec_keep_dq;
    end else begin
      dq_discard_next = 1'b0;
    end
  end

  // Advance pointers and occupancy
  always_comb begin
    dq_tail_next = ptr_advance(dq_tail_q, dq_write_count_dq);
    if (rcv_restore_rs) begin
      dq_head_next  = dq_tail_q;
      dq_count_next = OCC_W'(dq_write_count_dq);
    end else begin
      dq_head_next  = ptr_advance(dq_head_q, rat_dq_take_rn1);
      dq_count_next = dq_count_q - OCC_W'(rat_dq_take_rn1) + OCC_W'(dq_write_count_dq);
    end
  end

  // Raise ready for a mispredict so the restore cycle can take the new stream
  always_comb begin
    bru_mispredict_ex = 1'b0;
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      bru_mispredict_ex |= bru_dq_resolve_ex[b].valid && bru_dq_resolve_ex[b].mispredict;
    end
    dq_ready_next = dq_count_next <= OCC_W'(READY_LIMIT) || bru_mispredict_ex;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_head_q    <= ENTRIES'(1);
      dq_tail_q    <= ENTRIES'(1);
      dq_count_q   <= '0;
      dq_ready_q   <= 1'b1;
      dq_discard_q <= 1'b0;
      dq_holdoff_q <= 1'b0;
    end else begin
      dq_head_q    <= dq_head_next;
      dq_tail_q    <= dq_tail_next;
      dq_count_q   <= dq_count_next;
      dq_ready_q   <= dq_ready_next;
      dq_discard_q <= dq_discard_next;
      dq_holdoff_q <= dq_holdoff_next;
    end
  end

  // Gate ready with the reset so that it is low in reset and high in the first
  // cycle after it, when the empty queue can already take a group
  assign dq_dec_ready_dq = dq_ready_q && rst_n;

  // Route group slots to entries from the tail
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      dq_write_slot_dq[s] = ptr_rotate(dq_tail_q, s) & {ENTRIES{dq_write_count_dq > COUNT_W'(s)}};
    end
    for (int e = 0; e < ENTRIES; e++) begin
      dq_write_en_dq[e] = 1'b0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        dq_write_en_dq[e] |= dq_write_slot_dq[s][e];
      end
    end
  end

  // Write entries
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    dec_uop_t dq_entry_next;

    always_comb begin
      dq_entry_next = '0;
      for (int s = 0; s < DEC_WIDTH; s++) begin
        dq_entry_next |= dec_dq_group_dq.uop[s] & {$bits(dec_uop_t) {dq_write_slot_dq[s][e]}};
      end
    end

    // Payload needs no reset because the count qualifies every read
    always_ff @(posedge clk) begin
      if (dq_write_en_dq[e]) begin
        dq_entry_q[e] <= dq_entry_next;
      end
    end
  end

  // Read the oldest six entries
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      ptr_t read_sel;
      read_sel = ptr_rotate(dq_head_q, s) & {ENTRIES{dq_count_q > OCC_W'(s)}};
      dq_rat_head_rn1[s] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        dq_rat_head_rn1[s] |= dq_entry_q[e] & {$bits(dec_uop_t) {read_sel[e]}};
      end
    end
  end

endmodule
