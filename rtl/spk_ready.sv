// Ready table and operand snoop

module spk_ready
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Ready lookup in RN1
    input  ptag_t [DEC_WIDTH-1:0][NUM_SRC-1:0]                rat_rdy_src_rn1,
    output logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]                rdy_rat_ready_rn1,
    input  logic  [DEC_WIDTH-1:0]                             rat_fl_take_rn1,
    input  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0][DEC_WIDTH-1:0] rat_rdy_inherit_rn1,

    // Stage movement from RN2 to DS
    input ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,
    input logic                     arb_rat_stall_rn2,
    input logic     [DEC_WIDTH-1:0] arb_all_adv_ar,
    input logic                     dsp_arb_stall_rr,
    input ren_uop_t [DEC_WIDTH-1:0] arb_dsp_group_rr,
    input logic     [DEC_WIDTH-1:0] dsp_all_adv_ds,

    // Broadcasts and result registers
    input wake_t   [     NUM_BUSES-1:0] iq_all_wake_is,
    input result_t [ NUM_INT_BUSES-1:0] byp_all_int_wb,
    input result_t [  NUM_FP_BUSES-1:0] byp_all_fp_wb,
    input logic    [NUM_LOAD_PORTS-1:0] byp_all_cancel_is,

    // Snoop state of the DS stage
    output opnd_t [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_dsp_opnd_ds,
    // Any restore empties every stage, so only its valid bit is read
    /* verilator lint_off UNUSEDSIGNAL */

    input restore_t rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef ren_src_t [DEC_WIDTH-1:0][NUM_SRC-1:0] group_src_t;
  typedef opnd_t [DEC_WIDTH-1:0][NUM_SRC-1:0] group_opnd_t;

  logic                                     group_fire_rn2;
  logic                                     group_take_rn1;
  logic                                     group_move_rr;
  logic        [DEC_WIDTH-1:0][NUM_SRC-1:0] int_ready_rn1;
  logic        [DEC_WIDTH-1:0][NUM_SRC-1:0] fp_ready_rn1;
  result_t     [NUM_BUSES-1:0]              result_wb;

  logic        [DEC_WIDTH-1:0]              ar_valid_q;
  group_src_t                               ar_src_q;
  logic        [DEC_WIDTH-1:0]              ds_valid_q;
  group_src_t                               ds_src_q;
  logic        [DEC_WIDTH-1:0]              rn2_valid;
  logic        [DEC_WIDTH-1:0]              rr_valid;

  group_src_t                               rn2_src;
  group_src_t                               rn2_watch;
  group_opnd_t                              rn2_inherit;
  group_opnd_t                              ar_load;
  group_src_t                               rr_src;
  group_opnd_t                              rn2_opnd;
  group_opnd_t                              ar_opnd;
  group_opnd_t                              rr_opnd;
  group_opnd_t                              ds_opnd;
  logic        [DEC_WIDTH-1:0]              ds_load;

  // Decide the stage moves of this cycle
  always_comb begin
    group_fire_rn2 = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_fire_rn2 = group_fire_rn2 | rat_all_group_rn2[s].valid;
      rn2_valid[s] = rat_all_group_rn2[s].valid;
      rr_valid[s] = arb_dsp_group_rr[s].valid;
      rn2_src[s] = rat_all_group_rn2[s].src;
      rr_src[s] = arb_dsp_group_rr[s].src;
    end
    group_fire_rn2 = group_fire_rn2 && !arb_rat_stall_rn2 && !rcv_all_restore_rs.valid;
    group_take_rn1 = (|rat_fl_take_rn1) && !rcv_all_restore_rs.valid;
    group_move_rr  = (|rr_valid) && !dsp_arb_stall_rr && !rcv_all_restore_rs.valid;
    ds_load        = group_move_rr ? rr_valid : '0;
  end

  // Watch the register of an eliminated move from its source-0 slot while RN2
  // holds it, so that a reader in the next group can take its state
  always_comb begin
    rn2_watch = rn2_src;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (rat_all_group_rn2[s].move) begin
        rn2_watch[s][0] = '{
            tag: rat_all_group_rn2[s].dst,
            zero: 1'b0,
            ready: rat_all_group_rn2[s].move_ready
        };
      end
    end
  end

  // Take the woken state of the move's source, never its value. A source that
  // was ready at the move's rename is not watched, so its ready bit is added.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        rn2_inherit[s][i] = '0;
        for (int m = 0; m < DEC_WIDTH; m++) begin
          if (rat_rdy_inherit_rn1[s][i][m]) begin
            rn2_inherit[s][i].ready = rn2_inherit[s][i].ready | rn2_opnd[m][0].ready |
                rat_all_group_rn2[m].move_ready;
            rn2_inherit[s][i].ldep = rn2_inherit[s][i].ldep | rn2_opnd[m][0].ldep;
          end
        end
      end
    end
  end

  // Give AR an empty entry for the unused sources of a move
  always_comb begin
    ar_load = rn2_opnd;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      if (rat_all_group_rn2[s].move) ar_load[s][0] = '0;
    end
  end

  // Gather the result registers of both files
  always_comb begin
    for (int b = 0; b < NUM_INT_BUSES; b++) begin
      result_wb[b] = byp_all_int_wb[b];
    end
    for (int b = 0; b < NUM_FP_BUSES; b++) begin
      result_wb[NUM_INT_BUSES+b] = byp_all_fp_wb[b];
    end
  end

  // Ready bits
  spk_ready_table #(
      .CFG       (CFG),
      .FILE_CLASS(RC_INT),
      .ENTRIES   (CFG.int_pregs),
      .WRITERS   (NUM_INT_BUSES)
  ) u_int (
      .clk              (clk),
      .rst_n            (rst_n),
      .rat_rdy_src_rn1  (rat_rdy_src_rn1),
      .rdy_rat_ready_rn1(int_ready_rn1),
      .group_fire_rn2   (group_fire_rn2),
      .rat_all_group_rn2(rat_all_group_rn2),
      .byp_all_result_wb(byp_all_int_wb)
  );

  spk_ready_table #(
      .CFG       (CFG),
      .FILE_CLASS(RC_FP),
      .ENTRIES   (CFG.fp_pregs),
      .WRITERS   (NUM_FP_BUSES)
  ) u_fp (
      .clk              (clk),
      .rst_n            (rst_n),
      .rat_rdy_src_rn1  (rat_rdy_src_rn1),
      .rdy_rat_ready_rn1(fp_ready_rn1),
      .group_fire_rn2   (group_fire_rn2),
      .rat_all_group_rn2(rat_all_group_rn2),
      .byp_all_result_wb(byp_all_fp_wb)
  );

  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        rdy_rat_ready_rn1[s][i] = (rat_rdy_src_rn1[s][i].rclass == RC_NONE) ||
            int_ready_rn1[s][i] || fp_ready_rn1[s][i];
      end
    end
  end

  // Keep the sources of AR and DS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= '0;
      ds_valid_q <= '0;
    end else if (rcv_all_restore_rs.valid) begin
      ar_valid_q <= '0;
      ds_valid_q <= '0;
    end else begin
      ar_valid_q <= group_fire_rn2 ? rn2_valid : ar_valid_q & ~arb_all_adv_ar;
      ds_valid_q <= group_move_rr ? rr_valid : ds_valid_q & ~dsp_all_adv_ds;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_src_q <= '0;
      ds_src_q <= '0;
    end else begin
      if (group_fire_rn2) ar_src_q <= rn2_src;
      if (group_move_rr) ds_src_q <= rr_src;
    end
  end

  // Snoop in RN2, AR, RR and DS
  spk_ready_snoop #(
      .CFG(CFG)
  ) u_snoop_rn2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_src        (rn2_watch),
      .stage_load       ({DEC_WIDTH{group_take_rn1}}),
      .stage_load_opnd  (rn2_inherit),
      .stage_clear      (rcv_all_restore_rs.valid),
      .iq_all_wake_is   (iq_all_wake_is),
      .byp_all_result_wb(result_wb),
      .byp_all_cancel_is(byp_all_cancel_is),
      .stage_opnd       (rn2_opnd)
  );

  spk_ready_snoop #(
      .CFG(CFG)
  ) u_snoop_ar (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_src        (ar_src_q),
      .stage_load       ({DEC_WIDTH{group_fire_rn2}}),
      .stage_load_opnd  (ar_load),
      .stage_clear      (rcv_all_restore_rs.valid),
      .iq_all_wake_is   (iq_all_wake_is),
      .byp_all_result_wb(result_wb),
      .byp_all_cancel_is(byp_all_cancel_is),
      .stage_opnd       (ar_opnd)
  );

  spk_ready_snoop #(
      .CFG(CFG)
  ) u_snoop_rr (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_src        (rr_src),
      .stage_load       (arb_all_adv_ar),
      .stage_load_opnd  (ar_opnd),
      .stage_clear      (rcv_all_restore_rs.valid),
      .iq_all_wake_is   (iq_all_wake_is),
      .byp_all_result_wb(result_wb),
      .byp_all_cancel_is(byp_all_cancel_is),
      .stage_opnd       (rr_opnd)
  );

  spk_ready_snoop #(
      .CFG(CFG)
  ) u_snoop_ds (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_src        (ds_src_q),
      .stage_load       (ds_load),
      .stage_load_opnd  (rr_opnd),
      .stage_clear      (rcv_all_restore_rs.valid),
      .iq_all_wake_is   (iq_all_wake_is),
      .byp_all_result_wb(result_wb),
      .byp_all_cancel_is(byp_all_cancel_is),
      .stage_opnd       (ds_opnd)
  );

  // Present the DS operands. Sources ready at rename, constants among them, are
  // filled by dispatch.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        rdy_dsp_opnd_ds[s][i].tag = ds_src_q[s][i].tag;
        if ((ds_src_q[s][i].tag.rclass == RC_NONE) || ds_src_q[s][i].zero) begin
          rdy_dsp_opnd_ds[s][i].ready = 1'b1;
          rdy_dsp_opnd_ds[s][i].captured = 1'b1;
          rdy_dsp_opnd_ds[s][i].ldep = '0;
          rdy_dsp_opnd_ds[s][i].value = '0;
        end else if (ds_src_q[s][i].ready) begin
          rdy_dsp_opnd_ds[s][i].ready = 1'b1;
          rdy_dsp_opnd_ds[s][i].captured = 1'b0;
          rdy_dsp_opnd_ds[s][i].ldep = '0;
          rdy_dsp_opnd_ds[s][i].value = '0;
        end else begin
          rdy_dsp_opnd_ds[s][i].ready = ds_opnd[s][i].ready;
          rdy_dsp_opnd_ds[s][i].captured = ds_opnd[s][i].captured;
          rdy_dsp_opnd_ds[s][i].ldep = ds_opnd[s][i].ldep;
          rdy_dsp_opnd_ds[s][i].value = ds_opnd[s][i].captured ? ds_opnd[s][i].value : '0;
        end
      end
    end
  end

endmodule
