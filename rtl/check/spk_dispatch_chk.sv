// Dispatch checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_dispatch_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic      [DEC_WIDTH-1:0]                valid_ds,
    input logic      [DEC_WIDTH-1:0]                dsp_all_adv_ds,
    input logic                                     dsp_arb_stall_rr,
    input iq_write_t [NUM_PORTS-1:0][IQ_WRITES-1:0] dsp_iq_write_ds,
    input logic      [NUM_PORTS-1:0][          4:0] iq_dsp_count_ds,
    input logic      [DEC_WIDTH-1:0][NUM_PORTS-1:0] target_ds,
    input logic                                     restore_valid_rs,
    input logic      [       LQ_W:0]                dsp_rat_lq_free_rn1,
    input logic      [       SQ_W:0]                dsp_rat_sq_free_rn1,
    input logic                                     rn2_first_valid,
    input logic                                     fire_rn2
);

  logic [DEC_WIDTH-1:0] prefix_ds;
  logic [NUM_PORTS-1:0][2:0] writes_ds;
  logic [NUM_PORTS-1:0][2:0] steered_ds;
  logic [NUM_PORTS-1:0] order_ok_ds;
  logic [DEC_WIDTH-1:0] one_target_ds;

  // Compute the reference prefix and the write counts
  always_comb begin
    logic older;
    older = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      prefix_ds[s] = older && dsp_all_adv_ds[s];
      if (valid_ds[s] && !dsp_all_adv_ds[s]) older = 1'b0;
      one_target_ds[s] = $countones(target_ds[s]) <= 1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      writes_ds[p]  = '0;
      steered_ds[p] = '0;
      for (int w = 0; w < IQ_WRITES; w++) begin
        writes_ds[p] = writes_ds[p] + 3'(dsp_iq_write_ds[p][w].valid);
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        steered_ds[p] = steered_ds[p] + 3'(dsp_all_adv_ds[s] && target_ds[s][p]);
      end
      order_ok_ds[p] = !dsp_iq_write_ds[p][1].valid || dsp_iq_write_ds[p][0].valid;
    end
  end

  // Advance only valid slots, as a prefix
  a_adv_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (dsp_all_adv_ds & ~valid_ds) == '0);

  a_adv_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_ds == dsp_all_adv_ds);

  a_stall_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !restore_valid_rs |-> dsp_arb_stall_rr == |(valid_ds & ~dsp_all_adv_ds));

  a_restore_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid_rs |-> dsp_all_adv_ds == '0);

  // Steer each slot to at most one queue
  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) &one_target_ds);

  // Write each queue at most twice, older first, and never past its free entries
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_write_order :
    assert property (@(posedge clk) disable iff (!rst_n) order_ok_ds[p]);

    a_write_count :
    assert property (@(posedge clk) disable iff (!rst_n) writes_ds[p] == steered_ds[p]);

    a_write_room :
    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(writes_ds[p]) + 32'(iq_dsp_count_ds[p]) <= CFG.iq_entries);

    for (genvar w = 0; w < IQ_WRITES; w++) begin : g_write
      a_write_accepts :
      assert property (@(posedge clk) disable iff (!rst_n)
                       dsp_iq_write_ds[p][w].valid |->
                       port_accepts(
          port_e'(p), dsp_iq_write_ds[p][w].uop.ctl.uclass
      ));
    end
  end

  // Keep the free counts in range
  a_lq_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dsp_rat_lq_free_rn1) <= CFG.lq_entries);

  a_sq_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dsp_rat_sq_free_rn1) <= CFG.sq_entries);

  // Fire only a prefix group from RN2
  a_rn2_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) fire_rn2 |-> rn2_first_valid);

endmodule

bind spk_dispatch spk_dispatch_chk #(
    .CFG(CFG)
) u_dispatch_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid_ds           (valid_ds),
    .dsp_all_adv_ds     (dsp_all_adv_ds),
    .dsp_arb_stall_rr   (dsp_arb_stall_rr),
    .dsp_iq_write_ds    (dsp_iq_write_ds),
    .iq_dsp_count_ds    (iq_dsp_count_ds),
    .target_ds          (target_ds),
    .restore_valid_rs   (rcv_all_restore_rs.valid),
    .dsp_rat_lq_free_rn1(dsp_rat_lq_free_rn1),
    .dsp_rat_sq_free_rn1(dsp_rat_sq_free_rn1),
    .rn2_first_valid    (rat_all_group_rn2[0].valid),
    .fire_rn2           (fire_rn2)
);
// verilator lint_on SYNCASYNCNET
