// Dispatch checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_dispatch_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic      [ DEC_WIDTH-1:0]                    valid_ds,
    input ren_uop_t  [ DEC_WIDTH-1:0]                    uop_ds,
    input ren_uop_t  [ DEC_WIDTH-1:0]                    rat_all_group_rn2,
    input logic      [ DEC_WIDTH-1:0]                    dsp_all_adv_ds,
    input logic                                          dsp_arb_stall_rr,
    input logic      [ DEC_WIDTH-1:0]                    valid_rr,
    input logic      [ DEC_WIDTH-1:0][      NUM_SRC-1:0] arb_dsp_load_rr,
    input iq_write_t [NUM_QUEUES-1:0][MAX_IQ_WRITES-1:0] dsp_iq_write_ds,
    input logic      [NUM_QUEUES-1:0][     IQ_OCC_W-1:0] iq_dsp_count_ds,
    input logic      [ DEC_WIDTH-1:0][   NUM_QUEUES-1:0] target_ds,
    input logic                                          restore_valid_rs,
    input logic      [        LQ_W:0]                    dsp_rat_lq_free_rn1,
    input logic      [        SQ_W:0]                    dsp_rat_sq_free_rn1,
    input logic                                          rn2_first_valid,
    input logic                                          fire_rn2
);

  localparam int WRITE_W = $clog2(DEC_WIDTH + 1);

  // Classes that some port of a queue executes
  function automatic logic queue_accepts(queue_e queue, uclass_e uclass);
    logic accepted = 1'b0;
    for (int pick = 0; pick < int'(queue_picks(queue)); pick++) begin
      accepted |= port_accepts(queue_port(queue, pick), uclass);
    end
    return accepted;
  endfunction

  logic [ DEC_WIDTH-1:0]              prefix_ds;
  logic [NUM_QUEUES-1:0][WRITE_W-1:0] writes_ds;
  logic [NUM_QUEUES-1:0][WRITE_W-1:0] steered_ds;
  logic [NUM_QUEUES-1:0]              order_ok_ds;
  logic [ DEC_WIDTH-1:0]              one_target_ds;

  // Compute the reference prefix and the write counts
  always_comb begin
    logic older;
    older = 1'b1;
    for (int s = 0; s < DEC_WIDTH; s++) begin
      prefix_ds[s] = older && dsp_all_adv_ds[s];
      if (valid_ds[s] && !dsp_all_adv_ds[s]) older = 1'b0;
      one_target_ds[s] = $countones(target_ds[s]) <= 1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic earlier;
      writes_ds[q] = '0;
      steered_ds[q] = '0;
      order_ok_ds[q] = 1'b1;
      earlier = 1'b1;
      for (int w = 0; w < MAX_IQ_WRITES; w++) begin
        writes_ds[q] = writes_ds[q] + WRITE_W'(dsp_iq_write_ds[q][w].valid);
        if (dsp_iq_write_ds[q][w].valid && !earlier) order_ok_ds[q] = 1'b0;
        earlier = dsp_iq_write_ds[q][w].valid;
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        steered_ds[q] = steered_ds[q] + WRITE_W'(dsp_all_adv_ds[s] && target_ds[s][q]);
      end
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

  // Write each queue as a prefix of its write ports, within its write count and free entries
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam queue_e QUEUE = queue_e'(q);

    a_write_order :
    assert property (@(posedge clk) disable iff (!rst_n) order_ok_ds[q]);

    a_write_count :
    assert property (@(posedge clk) disable iff (!rst_n) writes_ds[q] == steered_ds[q]);

    a_write_limit :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(writes_ds[q]) <= queue_writes(QUEUE));

    a_write_room :
    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(writes_ds[q]) + 32'(iq_dsp_count_ds[q]) <= queue_entries(
        CFG, QUEUE
    ));

    for (genvar w = 0; w < MAX_IQ_WRITES; w++) begin : g_write
      a_write_accepts :
      assert property (@(posedge clk) disable iff (!rst_n)
                       dsp_iq_write_ds[q][w].valid |->
                       queue_accepts(
          QUEUE, dsp_iq_write_ds[q][w].uop.ctl.uclass
      ));
    end
  end

  // Write no eliminated micro-op to a queue, and allocate it no LSQ entry
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_slot
    a_elim_no_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_ds[s] && uop_ds[s].elim |-> target_ds[s] == '0)
    else $error("%m: eliminated micro-op in slot %0d steered to a queue", s);

    a_elim_no_lsq :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rat_all_group_rn2[s].valid && rat_all_group_rn2[s].elim |->
                     !(rat_all_group_rn2[s].uclass inside {UC_LOAD, UC_STORE}))
    else $error("%m: eliminated load or store in RN2 slot %0d", s);
  end

  // Keep the free counts in range
  a_lq_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dsp_rat_lq_free_rn1) <= CFG.lq_entries);

  a_sq_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dsp_rat_sq_free_rn1) <= CFG.sq_entries);

  // Load no operand into a held RR group, whose bank or history read is over
  a_rr_held_no_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      |valid_rr && dsp_arb_stall_rr && !restore_valid_rs |=> arb_dsp_load_rr == '0)
  else $error("%m: operand loaded while RR is held");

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
    .uop_ds             (uop_ds),
    .rat_all_group_rn2  (rat_all_group_rn2),
    .dsp_all_adv_ds     (dsp_all_adv_ds),
    .dsp_arb_stall_rr   (dsp_arb_stall_rr),
    .valid_rr           (valid_rr),
    .arb_dsp_load_rr    (arb_dsp_load_rr),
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
