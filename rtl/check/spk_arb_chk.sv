// Bank arbiter checks

module spk_arb_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic        [        DEC_WIDTH-1:0]                      ar_valid_q,
    input logic        [        DEC_WIDTH-1:0]                      ar_early_q,
    input logic        [        DEC_WIDTH-1:0]                      slot_adv_ar,
    input logic        [        DEC_WIDTH-1:0]                      slot_split_ar,
    input logic                                                     rr_accept_ar,
    input logic                                                     restore_rs,
    input logic                                                     arb_rat_stall_rn2,
    input logic                                                     arb_perf_conflict_ar,
    input logic        [        DEC_WIDTH-1:0]                      rr_valid_q,
    input ren_uop_t    [        DEC_WIDTH-1:0]                      rr_uop_q,
    input bank_read_t  [        NUM_BANKS-1:0][BANK_READ_PORTS-1:0] rr_int_read_q,
    input bank_read_t  [        NUM_BANKS-1:0][BANK_READ_PORTS-1:0] rr_fp_read_q,
    input read_route_t [        DEC_WIDTH-1:0][        NUM_SRC-1:0] rr_route_q,
    input hist_route_t [        DEC_WIDTH-1:0][        NUM_SRC-1:0] ar_hist_q,
    input hist_route_t [        DEC_WIDTH-1:0][        NUM_SRC-1:0] rr_hist_q,
    input ren_uop_t    [        DEC_WIDTH-1:0]                      ar_uop_q,
    input logic        [DEC_WIDTH*NUM_SRC-1:0]                      req_ar,
    input logic        [DEC_WIDTH*NUM_SRC-1:0]                      fwd_ar,
    input hist_route_t [        DEC_WIDTH-1:0][        NUM_SRC-1:0] hist_rn2,
    input ren_uop_t    [        DEC_WIDTH-1:0]                      rat_all_group_rn2
);

  localparam int EARLY_SRCS = 2;
  localparam int INT_ROWS = CFG.int_pregs / NUM_BANKS;
  localparam int FP_ROWS = CFG.fp_pregs / NUM_BANKS;

  // Sources already read early, tracked into RR, and the first RR cycle
  logic [DEC_WIDTH-1:0] rr_early_q;
  logic                 rr_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_early_q <= '0;
      rr_first_q <= 1'b0;
    end else if (restore_rs) begin
      rr_early_q <= '0;
      rr_first_q <= 1'b0;
    end else begin
      rr_first_q <= rr_accept_ar;
      if (rr_accept_ar) rr_early_q <= ar_early_q & slot_adv_ar;
    end
  end

  // Stall and conflict follow the advance mask
  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_rat_stall_rn2 == |(ar_valid_q & ~slot_adv_ar));

  a_no_adv_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !rr_accept_ar |-> slot_adv_ar == '0);

  a_no_adv_restore :
  assert property (@(posedge clk) disable iff (!rst_n) restore_rs |-> slot_adv_ar == '0);

  a_conflict_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_perf_conflict_ar |-> rr_accept_ar && |(ar_valid_q & ~slot_adv_ar));

  a_split_alone :
  assert property (@(posedge clk) disable iff (!rst_n) |slot_split_ar |-> $onehot(
      slot_split_ar
  ) && slot_adv_ar == '0 && arb_perf_conflict_ar);

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_slot
    // Advance only valid slots, oldest first
    a_adv_valid :
    assert property (@(posedge clk) disable iff (!rst_n) slot_adv_ar[slot] |-> ar_valid_q[slot]);

    for (genvar older = 0; older < slot; older++) begin : g_older
      a_adv_prefix :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_adv_ar[slot] && ar_valid_q[older] |-> slot_adv_ar[older]);

      a_split_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_split_ar[slot] |-> !ar_valid_q[older]);

      a_early_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
          ar_early_q[slot] && ar_valid_q[slot] |-> !ar_valid_q[older]);
    end

    for (genvar src = 0; src < NUM_SRC; src++) begin : g_src
      ren_src_t source;
      read_route_t route;
      bank_read_t port_read;
      logic needs_read;

      assign source = rr_uop_q[slot].src[src];
      assign route = rr_route_q[slot][src];
      assign port_read = (route.rclass == RC_FP) ? rr_fp_read_q[route.bank][route.port] :
          rr_int_read_q[route.bank][route.port];
      assign needs_read = rr_valid_q[slot] && source.ready && !source.zero &&
          (source.tag.rclass inside {RC_INT, RC_FP}) && !tag_is_const(
          CFG, source.tag
      ) && !(rr_early_q[slot] && (src < EARLY_SRCS));

      // Route names the port that reads this source's row
      a_route_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          route.valid |-> source.ready && !source.zero && !tag_is_const(
          CFG, source.tag
      ) && route.rclass == source.tag.rclass && route.bank == preg_bank(
          source.tag.idx
      ) && port_read.valid && port_read.row == preg_row(
          source.tag.idx
      ))
      else $error("slot %0d source %0d: route does not read its register", slot, src);

      // Every ready source of a new RR slot reads its bank or the history, never both
      a_route_present :
      assert property (@(posedge clk) disable iff (!rst_n)
          needs_read && rr_first_q |-> route.valid != rr_hist_q[slot][src].valid)
      else $error("slot %0d source %0d: ready source without exactly one route", slot, src);

      // Route nothing after the first RR cycle
      a_route_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !rr_first_q |-> !route.valid && !rr_hist_q[slot][src].valid)
      else $error("slot %0d source %0d: read routed while RR is held", slot, src);

      // A forward names one entry of the source's own class
      a_hist_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_hist_q[slot][src].valid |-> source.ready && !source.zero && $onehot(
          rr_hist_q[slot][src].level
      ) && $onehot(
          rr_hist_q[slot][src].bus
      ) && ((source.tag.rclass == RC_FP) == (rr_hist_q[slot][src].bus[NUM_INT_BUSES-1:0] == '0)) &&
          rr_hist_q[slot][src].level[HIST_FIRST_LEVEL-2:0] == '0)
      else $error("slot %0d source %0d: forward of the wrong class or entry", slot, src);

      // Keep history hits in AR on ready sources with a register
      a_hist_hit_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          ar_valid_q[slot] && ar_hist_q[slot][src].valid |-> ar_uop_q[slot].src[src].ready &&
          !ar_uop_q[slot].src[src].zero)
      else $error("slot %0d source %0d: history hit on a source not ready", slot, src);

      // Take neither a bank port nor a history entry for a constant
      a_const_no_request :
      assert property (@(posedge clk) disable iff (!rst_n) tag_is_const(
          CFG, ar_uop_q[slot].src[src].tag
      ) |-> !req_ar[slot*NUM_SRC+src] && !fwd_ar[slot*NUM_SRC+src])
      else $error("slot %0d source %0d: constant source requests a read", slot, src);

      a_const_no_hist :
      assert property (@(posedge clk) disable iff (!rst_n) tag_is_const(
          CFG, rat_all_group_rn2[slot].src[src].tag
      ) |-> !hist_rn2[slot][src].valid)
      else $error("slot %0d source %0d: constant source matches the history", slot, src);
    end
  end

  // Each bank port reads one register, and a register takes one port
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_int_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        rr_int_read_q[bank][0].valid && rr_int_read_q[bank][1].valid |->
            rr_int_read_q[bank][0].row != rr_int_read_q[bank][1].row);

    a_fp_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        rr_fp_read_q[bank][0].valid && rr_fp_read_q[bank][1].valid |->
            rr_fp_read_q[bank][0].row != rr_fp_read_q[bank][1].row);

    // Read only rows that hold registers, because the rows above them are the constants
    for (genvar port = 0; port < BANK_READ_PORTS; port++) begin : g_port
      a_int_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_int_read_q[bank][port].valid |-> int'(rr_int_read_q[bank][port].row) < INT_ROWS)
      else $error("bank %0d port %0d: integer read above the registers", bank, port);

      a_fp_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          rr_fp_read_q[bank][port].valid |-> int'(rr_fp_read_q[bank][port].row) < FP_ROWS)
      else $error("bank %0d port %0d: FP read above the registers", bank, port);
    end
  end

endmodule

bind spk_arb spk_arb_chk #(
    .CFG(CFG)
) u_arb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ar_valid_q          (ar_valid_q),
    .ar_early_q          (ar_early_q),
    .slot_adv_ar         (slot_adv_ar),
    .slot_split_ar       (slot_split_ar),
    .rr_accept_ar        (rr_accept_ar),
    .restore_rs          (restore_rs),
    .arb_rat_stall_rn2   (arb_rat_stall_rn2),
    .arb_perf_conflict_ar(arb_perf_conflict_ar),
    .rr_valid_q          (rr_valid_q),
    .rr_uop_q            (rr_uop_q),
    .rr_int_read_q       (rr_int_read_q),
    .rr_fp_read_q        (rr_fp_read_q),
    .rr_route_q          (rr_route_q),
    .ar_hist_q           (ar_hist_q),
    .rr_hist_q           (rr_hist_q),
    .ar_uop_q            (ar_uop_q),
    .req_ar              (req_ar),
    .fwd_ar              (fwd_ar),
    .hist_rn2            (hist_rn2),
    .rat_all_group_rn2   (rat_all_group_rn2)
);
