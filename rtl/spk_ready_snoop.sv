// Operand snoop of one pipeline stage

module spk_ready_snoop
  import spk_pkg::*;
#(
    parameter cfg_t CFG = CFG_SERVER
) (
    input logic clk,
    input logic rst_n,

    // Sources held in the stage
    input ren_src_t [DEC_WIDTH-1:0][NUM_SRC-1:0] stage_src,

    // New contents and clear
    input logic  [DEC_WIDTH-1:0]              stage_load,
    input opnd_t [DEC_WIDTH-1:0][NUM_SRC-1:0] stage_load_opnd,
    input logic                               stage_clear,

    // Broadcasts and result registers
    input wake_t   [NUM_BUSES-1:0] iq_all_wake_is,
    input result_t [NUM_BUSES-1:0] byp_all_result_wb,
    input logic    [NUM_LOAD_PORTS-1:0] byp_all_cancel_is,

    // Snoop state including this cycle
    output opnd_t [DEC_WIDTH-1:0][NUM_SRC-1:0] stage_opnd
);

  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]           woken_q;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]           captured_q;
  ldep_t [DEC_WIDTH-1:0][NUM_SRC-1:0]           ldep_q;
  ldep_t [DEC_WIDTH-1:0][NUM_SRC-1:0]           ldep_d;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] value_q;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]           woken_d;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]           captured_d;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] value_d;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]           value_en;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0]           watch_hit;
  logic  [DEC_WIDTH-1:0][NUM_SRC-1:0][XLEN-1:0] result_value;

  // Compare each waiting source with the broadcasts and the result registers
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        logic  watch;
        logic  wake_hit;
        logic  result_hit;
        logic  cancel_hit;
        logic  kept;
        ldep_t wake_ldep;
        watch = (stage_src[s][i].tag.rclass != RC_NONE) && !stage_src[s][i].zero &&
            !stage_src[s][i].ready && !tag_is_const(CFG, stage_src[s][i].tag);
        wake_hit = 1'b0;
        result_hit = 1'b0;
        result_value[s][i] = '0;
        wake_ldep = '0;
        for (int b = 0; b < NUM_BUSES; b++) begin
          if (iq_all_wake_is[b].valid && (iq_all_wake_is[b].tag == stage_src[s][i].tag)) begin
            wake_hit  = 1'b1;
            wake_ldep = wake_ldep | iq_all_wake_is[b].ldep;
          end
          if (byp_all_result_wb[b].valid && (byp_all_result_wb[b].dst == stage_src[s][i].tag)) begin
            result_hit = 1'b1;
            result_value[s][i] = result_value[s][i] | byp_all_result_wb[b].value;
          end
        end
        // Drop a wakeup that the registered cancel hits
        cancel_hit = ldep_cancelled(ldep_q[s][i], byp_all_cancel_is);
        kept = woken_q[s][i] && !cancel_hit;

        stage_opnd[s][i].tag = stage_src[s][i].tag;
        stage_opnd[s][i].captured = captured_q[s][i] || (watch && result_hit);
        stage_opnd[s][i].ready = kept || captured_q[s][i] || (watch && (wake_hit || result_hit));
        stage_opnd[s][i].value = captured_q[s][i] ? value_q[s][i] : result_value[s][i];
        stage_opnd[s][i].ldep = '0;
        if (!stage_opnd[s][i].captured) begin
          stage_opnd[s][i].ldep = (kept ? ldep_age(ldep_q[s][i]) : '0) |
              (watch && wake_hit ? wake_ldep : '0);
        end
        watch_hit[s][i] = watch && result_hit;
      end
    end
  end

  // Take new contents, or keep what this cycle adds. The load is a separate
  // block because a stage can be loaded from its own snoop state.
  always_comb begin
    for (int s = 0; s < DEC_WIDTH; s++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        if (stage_load[s]) begin
          woken_d[s][i] = stage_load_opnd[s][i].ready;
          captured_d[s][i] = stage_load_opnd[s][i].captured;
          ldep_d[s][i] = stage_load_opnd[s][i].ldep;
          value_d[s][i] = stage_load_opnd[s][i].value;
          value_en[s][i] = stage_load_opnd[s][i].captured;
        end else begin
          woken_d[s][i] = stage_opnd[s][i].ready;
          captured_d[s][i] = stage_opnd[s][i].captured;
          ldep_d[s][i] = stage_opnd[s][i].ldep;
          value_d[s][i] = result_value[s][i];
          value_en[s][i] = watch_hit[s][i] && !captured_q[s][i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      woken_q    <= '0;
      captured_q <= '0;
      ldep_q     <= '0;
    end else begin
      woken_q    <= stage_clear ? '0 : woken_d;
      captured_q <= stage_clear ? '0 : captured_d;
      ldep_q     <= stage_clear ? '0 : ldep_d;
    end
  end

  // Operand values are data and carry no reset. The output masks them until captured.
  for (genvar s = 0; s < DEC_WIDTH; s++) begin : g_slot
    for (genvar i = 0; i < NUM_SRC; i++) begin : g_src
      always_ff @(posedge clk) begin
        if (value_en[s][i]) value_q[s][i] <= value_d[s][i];
      end
    end
  end

endmodule
