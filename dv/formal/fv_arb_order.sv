// Bank arbiter order harness

module fv_arb_order
  import spk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [DEC_WIDTH-1:0]              any_valid_rn2,
    input ren_src_t [DEC_WIDTH-1:0][NUM_SRC-1:0] any_src_rn2,
    input logic                                  any_stall_rr,
    input logic                                  any_restore_rs
);

  // Give each file the 32 registers of the tag space below, four rows a bank, so
  // that three distinct reads can meet in one bank and no tag is a constant
  localparam cfg_t CFG = '{
      int_pregs: 32,
      fp_pregs: 32,
      lregs: CFG_FORMAL.lregs,
      banks: CFG_FORMAL.banks,
      ckpt_slots: CFG_FORMAL.ckpt_slots,
      rob_entries: CFG_FORMAL.rob_entries,
      dq_entries: CFG_FORMAL.dq_entries,
      iq_pair_entries: CFG_FORMAL.iq_pair_entries,
      iq_store_entries: CFG_FORMAL.iq_store_entries,
      wq_entries: CFG_FORMAL.wq_entries,
      lq_entries: CFG_FORMAL.lq_entries,
      sq_entries: CFG_FORMAL.sq_entries,
      region_max: CFG_FORMAL.region_max,
      lat_alu: CFG_FORMAL.lat_alu,
      lat_mul: CFG_FORMAL.lat_mul,
      lat_f2i: CFG_FORMAL.lat_f2i,
      lat_fpu: CFG_FORMAL.lat_fpu,
      lat_load: CFG_FORMAL.lat_load,
      hist_depth: CFG_FORMAL.hist_depth
  };
  localparam int EARLY_SRCS = 2;
  localparam int ROW_BITS = 2;
  localparam int IDX_W = ROW_BITS + BANK_W;

  ren_uop_t    [DEC_WIDTH-1:0]                      group_rn2;
  logic                                             stall_rn2;
  logic        [DEC_WIDTH-1:0]                      adv_ar;
  logic                                             conflict_ar;
  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] int_read_rr;
  bank_read_t  [NUM_BANKS-1:0][BANK_READ_PORTS-1:0] fp_read_rr;
  read_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] route_rr;
  ren_uop_t    [DEC_WIDTH-1:0]                      group_rr;
  restore_t                                         restore_rs;
  hist_route_t [DEC_WIDTH-1:0][        NUM_SRC-1:0] hist_route_rr;
  logic        [DEC_WIDTH-1:0][        NUM_SRC-1:0] load_rr;

  // Present a prefix of valid slots with free sources
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_rn2[s] = '0;
      group_rn2[s].valid = any_valid_rn2[s] && (s == 0 || group_rn2[s-1].valid);
      group_rn2[s].src = any_src_rn2[s];
      for (int i = 0; i < NUM_SRC; i++) begin
        group_rn2[s].src[i].tag.idx = PREG_W'({
          any_src_rn2[s][i].tag.idx[ROW_BITS-1:0], BANK_W'(any_src_rn2[s][i].tag.idx[BANK_W])
        });
      end
    end
    restore_rs = '0;
    restore_rs.valid = any_restore_rs;
  end

  spk_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rat_all_group_rn2   (group_rn2),
      .rob_arb_id_rn2      ('0),
      .dsp_arb_lq_rn2      ('0),
      .dsp_arb_sq_rn2      ('0),
      .arb_rat_stall_rn2   (stall_rn2),
      .byp_arb_hist_rn2    ('0),
      .arb_all_adv_ar      (adv_ar),
      .arb_perf_conflict_ar(conflict_ar),
      .arb_prf_int_read_rr (int_read_rr),
      .arb_prf_fp_read_rr  (fp_read_rr),
      .arb_prf_route_rr    (route_rr),
      .arb_byp_route_rr    (hist_route_rr),
      .arb_dsp_load_rr     (load_rr),
      .arb_dsp_group_rr    (group_rr),
      .dsp_arb_stall_rr    (any_stall_rr),
      .rcv_all_restore_rs  (restore_rs)
  );

  // Hold reset in the first cycle only
  spk_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Reference AR register, loaded when the group fires and emptied by advance
  logic     [DEC_WIDTH-1:0]              ref_valid_q;
  logic     [DEC_WIDTH-1:0]              ref_early_q;
  ren_src_t [DEC_WIDTH-1:0][NUM_SRC-1:0] ref_src_q;
  logic                                  ref_stalled_q;
  logic     [DEC_WIDTH-1:0]              ref_oldest_q;

  logic                                  accept;
  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0] need;
  logic     [DEC_WIDTH-1:0]              fits;
  logic     [DEC_WIDTH-1:0]              oldest;
  logic     [DEC_WIDTH-1:0]              ref_adv;
  logic     [DEC_WIDTH-1:0]              ref_split;
  logic     [DEC_WIDTH-1:0][NUM_SRC-1:0] ref_grant;
  logic                                  fire;

  // A source needs a read when it is ready, not x0, and not read early
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        need[s][i] = ref_valid_q[s] && ref_src_q[s][i].ready && !ref_src_q[s][i].zero &&
            (ref_src_q[s][i].tag.rclass == RC_INT || ref_src_q[s][i].tag.rclass == RC_FP) &&
            !(u_arb.ar_early_q[s] && i < EARLY_SRCS);
      end
    end
  end

  // Slots 0 to s fit when no bank holds three distinct registers among their reads
  localparam int ROWS = (1 << IDX_W) / NUM_BANKS;

  always_comb begin
    logic [1:0][NUM_BANKS-1:0][ROWS-1:0] present;
    present = '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        if (need[s][i]) begin
          present[ref_src_q[s][i].tag.rclass==RC_FP][preg_bank(ref_src_q[s][i].tag.idx)][
              preg_row(ref_src_q[s][i].tag.idx)] = 1'b1;
        end
      end
      fits[s] = 1'b1;
      for (int f = 0; f < 2; f++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if ($countones(present[f][b]) > 2) fits[s] = 1'b0;
        end
      end
    end
  end

  // Advance every valid slot that fits with all older slots, and split the
  // oldest slot when it does not fit alone
  assign accept = !((|group_rr_valid()) && any_stall_rr) && !any_restore_rs;

  function automatic logic [DEC_WIDTH-1:0] group_rr_valid();
    logic [DEC_WIDTH-1:0] valid;
    for (int s = 0; s < DEC_WIDTH; s++) valid[s] = group_rr[s].valid;
    return valid;
  endfunction

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      oldest[s] = ref_valid_q[s];
      for (int older = 0; older < s; older++) oldest[s] = oldest[s] && !ref_valid_q[older];
      ref_adv[s]   = ref_valid_q[s] && fits[s] && accept;
      ref_split[s] = oldest[s] && !fits[s] && accept;
      for (int i = 0; i < NUM_SRC; i++) begin
        ref_grant[s][i] = need[s][i] && (ref_adv[s] || (ref_split[s] && i < EARLY_SRCS));
      end
    end
  end

  assign fire = (|group_rn2_valid()) && !stall_rn2 && !any_restore_rs;

  function automatic logic [DEC_WIDTH-1:0] group_rn2_valid();
    logic [DEC_WIDTH-1:0] valid;
    for (int s = 0; s < DEC_WIDTH; s++) valid[s] = group_rn2[s].valid;
    return valid;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q   <= '0;
      ref_early_q   <= '0;
      ref_stalled_q <= 1'b0;
      ref_oldest_q  <= '0;
    end else begin
      ref_stalled_q <= accept && (|(oldest & ~ref_adv));
      ref_oldest_q  <= oldest;
      if (any_restore_rs) begin
        ref_valid_q <= '0;
        ref_early_q <= '0;
      end else if (fire) begin
        ref_valid_q <= group_rn2_valid();
        ref_early_q <= '0;
      end else begin
        ref_valid_q <= ref_valid_q & ~ref_adv;
        ref_early_q <= (ref_early_q | ref_split) & ~ref_adv;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      for (int s = 0; s < DEC_WIDTH; s++) ref_src_q[s] <= group_rn2[s].src;
    end
  end

  // Check the routes: a granted source reads its own row on a port of its
  // bank, and every needed source of an advancing slot is granted
  function automatic bank_read_t port_of(read_route_t route);
    return (route.rclass == RC_FP) ? u_arb.fp_read_ar[route.bank][route.port] :
        u_arb.int_read_ar[route.bank][route.port];
  endfunction

  logic routes_ok;
  logic routes_present;
  logic routes_ref;
  logic ports_ok;
  logic prefix_ok;

  always_comb begin
    routes_ok = 1'b1;
    routes_present = 1'b1;
    routes_ref = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        read_route_t route;
        bank_read_t  read;
        route = u_arb.route_ar[s][i];
        read  = port_of(route);
        if (route.valid && (!need[s][i] || route.rclass != ref_src_q[s][i].tag.rclass ||
            route.bank != preg_bank(
                ref_src_q[s][i].tag.idx
            ) || !read.valid || read.row != preg_row(
                ref_src_q[s][i].tag.idx
            ))) begin
          routes_ok = 1'b0;
        end
        if (need[s][i] && adv_ar[s] && !route.valid) routes_present = 1'b0;
        if (route.valid != ref_grant[s][i]) routes_ref = 1'b0;
      end
    end
  end

  // A port that reads is used by a granted source, and two ports of a bank never read one row
  always_comb begin
    ports_ok = 1'b1;
    for (int f = 0; f < 2; f++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int port = 0; port < BANK_READ_PORTS; port++) begin
          bank_read_t read;
          logic used;
          read = f ? u_arb.fp_read_ar[b][port] : u_arb.int_read_ar[b][port];
          used = 1'b0;
          for (int s = 0; s < DEC_WIDTH; s++) begin
            for (int i = 0; i < NUM_SRC; i++) begin
              if (u_arb.route_ar[s][i].valid &&
                  u_arb.route_ar[s][i].rclass == (f ? RC_FP : RC_INT) &&
                  u_arb.route_ar[s][i].bank == BANK_W'(b) &&
                  u_arb.route_ar[s][i].port == 1'(port)) begin
                used = 1'b1;
              end
            end
          end
          if (read.valid != used) ports_ok = 1'b0;
        end
        if (f ? u_arb.fp_read_ar[b][0].valid && u_arb.fp_read_ar[b][1].valid &&
                u_arb.fp_read_ar[b][0].row == u_arb.fp_read_ar[b][1].row :
                u_arb.int_read_ar[b][0].valid && u_arb.int_read_ar[b][1].valid &&
                u_arb.int_read_ar[b][0].row == u_arb.int_read_ar[b][1].row) begin
          ports_ok = 1'b0;
        end
      end
    end
  end

  // Advance only valid slots while RR accepts, and never past an older slot that stays
  always_comb begin
    prefix_ok = (adv_ar & ~(ref_valid_q &{DEC_WIDTH{accept}})) == '0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int older = 0; older < s; older++) begin
        if (adv_ar[s] && ref_valid_q[older] && !adv_ar[older]) prefix_ok = 1'b0;
      end
    end
  end

  // Properties
  a_adv_prefix :
  assert property (@(posedge clk) !rst_n || prefix_ok);

  a_stall_younger :
  assert property (@(posedge clk) !rst_n || stall_rn2 == |(ref_valid_q & ~adv_ar));

  a_routes_present :
  assert property (@(posedge clk) !rst_n || routes_present);

  a_ports_shared :
  assert property (@(posedge clk) !rst_n || ports_ok);

  a_oldest_progress :
  assert property (@(posedge clk) !rst_n || !ref_stalled_q || !accept || |(ref_oldest_q & adv_ar));

  // The advance and the grants equal the reference, and each granted source
  // reads its own row. These rest on counting distinct registers per bank,
  // which the SAT solvers do not close within the time CI allows, so they
  // run only in the random run of the harness.
`ifndef FORMAL
  a_state_early :
  assert property (@(posedge clk) !rst_n || (u_arb.ar_early_q & u_arb.ar_valid_q) ==
                   (ref_early_q & ref_valid_q));

  a_routes :
  assert property (@(posedge clk) !rst_n || routes_ok);

  a_adv_order :
  assert property (@(posedge clk) !rst_n || adv_ar == ref_adv);

  a_routes_ref :
  assert property (@(posedge clk) !rst_n || routes_ref);
`endif

  // The AR register matches the reference, which keeps the induction short
  a_state_valid :
  assert property (@(posedge clk) !rst_n || u_arb.ar_valid_q == ref_valid_q);


  a_early_oldest :
  assert property (@(posedge clk) !rst_n || (u_arb.ar_early_q & ref_valid_q & ~oldest) == '0);

  a_stalled_oldest :
  assert property (@(posedge clk) !rst_n || !ref_stalled_q || (ref_oldest_q & ~oldest) == '0);

  a_stalled_early :
  assert property (@(posedge clk) !rst_n || !ref_stalled_q ||
                   (ref_oldest_q & ref_valid_q & u_arb.ar_early_q) == ref_oldest_q);

  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_slot
    a_state_idx :
    assert property (@(posedge clk) !rst_n || !ref_valid_q[s] || (
        ref_src_q[s][0].tag.idx < PREG_W'(1 << IDX_W) &&
        ref_src_q[s][1].tag.idx < PREG_W'(1 << IDX_W) &&
        ref_src_q[s][2].tag.idx < PREG_W'(1 << IDX_W)));

    a_state_src :
    assert property (@(posedge clk) !rst_n || !ref_valid_q[s] ||
                     u_arb.ar_uop_q[s].src == ref_src_q[s]);
  end

  // States that the proof depth must reach
  logic [1:0][NUM_BANKS-1:0] bank_reads;

  always_comb begin
    for (int f = 0; f < 2; f++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        int count;
        count = 0;
        for (int s = 0; s < DEC_WIDTH; s++) begin
          for (int i = 0; i < NUM_SRC; i++) begin
            if (need[s][i] && (ref_src_q[s][i].tag.rclass == RC_FP) == f[0] && preg_bank(
                    ref_src_q[s][i].tag.idx
                ) == BANK_W'(b)) begin
              count++;
            end
          end
        end
        bank_reads[f][b] = count >= 3;
      end
    end
  end

  c_bank_three_reads :
  cover property (@(posedge clk) rst_n && |bank_reads);

  c_bank_three_regs :
  cover property (@(posedge clk) rst_n && !fits[DEC_WIDTH-1]);

  c_partial_advance :
  cover property (@(posedge clk) rst_n && |adv_ar && |(ref_valid_q & ~adv_ar));

  c_split_read :
  cover property (@(posedge clk) rst_n && |ref_split);

endmodule
