// Ready table and snoop checker

module spk_ready_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input ptag_t    [DEC_WIDTH-1:0][NUM_SRC-1:0] rat_rdy_src_rn1,
    input logic     [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_rat_ready_rn1,
    input logic                                  group_fire_rn2,
    input logic                                  group_move_rr,
    input ren_uop_t [DEC_WIDTH-1:0]              rat_all_group_rn2,
    input logic     [DEC_WIDTH-1:0]              ar_valid_q,
    input logic     [DEC_WIDTH-1:0]              ds_valid_q,
    input logic     [DEC_WIDTH-1:0]              arb_all_adv_ar,
    input logic     [DEC_WIDTH-1:0]              dsp_all_adv_ds,
    input result_t  [NUM_BUSES-1:0]              result_wb,
    // Only the valid bit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input restore_t                              rcv_all_restore_rs
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic set_and_clear;

  // Find a result for a register that the firing group allocates
  always_comb begin
    set_and_clear = 1'b0;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int b = 0; b < NUM_BUSES; b++) begin
        if (group_fire_rn2 && rat_all_group_rn2[s].valid && !rat_all_group_rn2[s].elim &&
            (rat_all_group_rn2[s].dst.rclass != RC_NONE) && result_wb[b].valid &&
            (result_wb[b].dst == rat_all_group_rn2[s].dst)) begin
          set_and_clear = 1'b1;
        end
      end
    end
  end

  // A register allocated this cycle has no producer in flight. An eliminated
  // move names a register that may be written back in the same cycle.
  a_no_set_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !set_and_clear);

  // AR and DS pass on only slots they hold
  a_ar_advance_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid || (arb_all_adv_ar & ~ar_valid_q) == '0);

  a_ds_advance_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_all_restore_rs.valid || (dsp_all_adv_ds & ~ds_valid_q) == '0);

  // A stage takes a new group only when its whole group leaves
  a_ar_whole_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_fire_rn2 |-> (ar_valid_q & ~arb_all_adv_ar) == '0);

  a_ds_whole_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_move_rr |-> (ds_valid_q & ~dsp_all_adv_ds) == '0);

  // Keep constants out of the ready bits
  localparam int FILES = 2;

  logic [FILES-1:0][DEC_WIDTH-1:0] table_clear;

  assign table_clear = {u_fp.group_clear, u_int.group_clear};

  // A constant source matches no ready bit. spk_rat sets it ready itself.
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_slot
    for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
      a_const_low :
      assert property (@(posedge clk) disable iff (!rst_n) tag_is_const(
          CFG, rat_rdy_src_rn1[s][i]
      ) |-> !rdy_rat_ready_rn1[s][i])
      else $error("%m: constant source matches a ready bit");
    end

    for (genvar f = 0; f < FILES; f++) begin : g_file
      localparam rclass_e FILE_CLASS = (f == 0) ? RC_INT : RC_FP;

      a_const_no_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          group_fire_rn2 && table_clear[f][s] |->
          !preg_is_const(
          CFG, FILE_CLASS, rat_all_group_rn2[s].dst.idx
      ))
      else $error("%m: constant destination clears a ready bit");
    end
  end

  for (genvar b = 0; b < NUM_BUSES; b++) begin : g_bus
    a_const_no_set :
    assert property (@(posedge clk) disable iff (!rst_n) result_wb[b].valid |-> !tag_is_const(
        CFG, result_wb[b].dst
    ))
    else $error("%m: result names a constant");
  end

endmodule

bind spk_ready spk_ready_chk #(.CFG(CFG)) u_ready_chk (.*);
