// Ready bits of one register file

module spk_ready_table
  import spk_pkg::*;
#(
    parameter cfg_t    CFG        = CFG_SERVER,
    parameter rclass_e FILE_CLASS = RC_INT,
    parameter int      ENTRIES    = 224,
    parameter int      WRITERS    = NUM_INT_BUSES
) (
    input logic clk,
    input logic rst_n,

    // Lookup in RN1
    input  ptag_t [DEC_WIDTH-1:0][NUM_SRC-1:0] rat_rdy_src_rn1,
    output logic  [DEC_WIDTH-1:0][NUM_SRC-1:0] rdy_rat_ready_rn1,

    // Allocation in RN2
    input logic                     group_fire_rn2,
    input ren_uop_t [DEC_WIDTH-1:0] rat_all_group_rn2,

    // Result registers
    input result_t [WRITERS-1:0] byp_all_result_wb
);

  typedef logic [ENTRIES-1:0] regs_t;

  function automatic regs_t reset_ready();
    regs_t ready;
    for (int p = 0; p < ENTRIES; p++) begin
      ready[p] = (p < int'(CFG.lregs));
    end
    return ready;
  endfunction

  localparam regs_t RESET_READY = reset_ready();

  regs_t ready_q;
  regs_t ready_d;
  logic ready_en;
  regs_t result_set;
  regs_t group_dst;
  regs_t ready_now;
  logic [DEC_WIDTH-1:0] group_clear;
  logic [DEC_WIDTH-1:0][NUM_SRC-1:0] lookup_read;

  // Skip eliminated slots, whose destination is a constant with no ready bit
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      group_clear[s] = rat_all_group_rn2[s].valid && !rat_all_group_rn2[s].elim &&
          (rat_all_group_rn2[s].dst.rclass == FILE_CLASS);
    end
  end

  // Decode the result registers and the destinations in RN2
  always_comb begin
    result_set = '0;
    group_dst  = '0;
    for (int p = 0; p < ENTRIES; p++) begin
      for (int i = 0; i < WRITERS; i++) begin
        if (byp_all_result_wb[i].valid && (byp_all_result_wb[i].dst.rclass == FILE_CLASS) &&
            (byp_all_result_wb[i].dst.idx == PREG_W'(p))) begin
          result_set[p] = 1'b1;
        end
      end
      for (int s = 0; s < DEC_WIDTH; s++) begin
        if (group_clear[s] && (rat_all_group_rn2[s].dst.idx == PREG_W'(p))) begin
          group_dst[p] = 1'b1;
        end
      end
    end
  end

  // Set at WB and clear when the group fires
  always_comb begin
    ready_d  = (ready_q | result_set) & ~(group_fire_rn2 ? group_dst : '0);
    ready_en = (|result_set) || group_fire_rn2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= RESET_READY;
    end else if (ready_en) begin
      ready_q <= ready_d;
    end
  end

  // Look up with the same-cycle results. Registers that RN2 still holds for
  // allocation read not ready even before their bits are cleared.
  assign ready_now = (ready_q | result_set) & ~group_dst;

  // Look up each source of this file
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        lookup_read[s][i] = rat_rdy_src_rn1[s][i].rclass == FILE_CLASS;
        rdy_rat_ready_rn1[s][i] = 1'b0;
        for (int p = 0; p < ENTRIES; p++) begin
          if (lookup_read[s][i] && (rat_rdy_src_rn1[s][i].idx == PREG_W'(p))) begin
            rdy_rat_ready_rn1[s][i] = ready_now[p];
          end
        end
      end
    end
  end

endmodule
