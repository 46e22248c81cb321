// Branch resolution deadline checker

// The reset only disables the assertions here, it is not a synchronous flop input
// verilator lint_off SYNCASYNCNET

module spk_resolve_chk
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic                            clk,
    input logic                            rst_n,
    input resolve_t [NUM_BRANCH_PORTS-1:0] bru_spk_resolve_ex,
    input result_t  [   NUM_INT_BUSES-1:0] byp_all_int_wb,
    input rob_id_t                         rob_head_q,
    input rob_id_t                         rob_tail_q,
    input logic     [ CFG.rob_entries-1:0] rob_done_view,
    input logic                            rcv_all_precise_rt
);

  localparam int unsigned ENTRIES = CFG.rob_entries;

  typedef logic [ROB_W:0] dist_t;

  function automatic dist_t id_dist(rob_id_t from, rob_id_t to);
    dist_t diff;
    diff = {1'b0, to.idx} - {1'b0, from.idx};
    if (to.wrap != from.wrap) diff = diff + dist_t'(ENTRIES);
    return diff;
  endfunction

  dist_t occupancy;
  dist_t [NUM_BRANCH_PORTS-1:0] resolve_dist;
  logic [NUM_BRANCH_PORTS-1:0] resolve_late;

  // Find resolutions of branches whose result was presented in an earlier cycle
  //
  // A result presented in cycle t is on the WB registers in t+1 and sets the done bit for t+2,
  // so both are searched.
  always_comb begin
    occupancy = id_dist(rob_head_q, rob_tail_q);
    for (int b = 0; b < NUM_BRANCH_PORTS; b++) begin
      resolve_late[b] = 1'b0;
      resolve_dist[b] = id_dist(rob_head_q, bru_spk_resolve_ex[b].rob);
      if (bru_spk_resolve_ex[b].valid && resolve_dist[b] < occupancy) begin
        resolve_late[b] = rob_done_view[bru_spk_resolve_ex[b].rob.idx];
        for (int i = 0; i < NUM_INT_BUSES; i++) begin
          if (byp_all_int_wb[i].valid && byp_all_int_wb[i].rob == bru_spk_resolve_ex[b].rob) begin
            resolve_late[b] = 1'b1;
          end
        end
      end
    end
  end

  // Present each resolution no later than the branch's result
  a_resolve_by_result :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_late == '0);

  // Bind no branch to the committed checkpoint in precise mode
  //
  // Rename ensures this, because precise mode begins with a restore that frees every slot and
  // the first branch renamed after it takes one.
  for (genvar b = 0; b < NUM_BRANCH_PORTS; b++) begin : g_precise_bound
    a_precise_unbound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bru_spk_resolve_ex[b].valid && bru_spk_resolve_ex[b].bound &&
                     rcv_all_precise_rt |-> !bru_spk_resolve_ex[b].bound_pt.committed);
  end

endmodule

bind spk_top spk_resolve_chk #(
    .CFG(CFG)
) u_resolve_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .bru_spk_resolve_ex(bru_spk_resolve_ex),
    .byp_all_int_wb    (byp_all_int_wb),
    .rob_head_q        (u_rob.head_q),
    .rob_tail_q        (u_rob.tail_q),
    .rob_done_view     (u_rob.done_view),
    .rcv_all_precise_rt(rcv_all_precise_rt)
);
// verilator lint_on SYNCASYNCNET
