// Rename checkpoint store

module spk_rat_ckpt
  import spk_pkg::*;
#(
    parameter int LREGS  = 32,
    parameter int SLOTS  = 33,
    parameter int WRITES = MAX_CKPT_PER_GROUP
) (
    input logic clk,
    input logic rst_n,

    // Write ports, never two on one slot in a cycle
    input logic [WRITES-1:0] rat_ckpt_write_rn2,
    input logic [WRITES-1:0][CKPT_W-1:0] rat_ckpt_write_slot_rn2,
    // Integer x0 is never renamed, so its entry of each written map is not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WRITES-1:0][1:0][LREGS-1:0][PREG_W-1:0] rat_ckpt_write_maps_rn2,
    /* verilator lint_on UNUSEDSIGNAL */
    input rob_id_t [WRITES-1:0] rat_ckpt_write_rob_rn2,
    input logic [WRITES-1:0][FTAG_W-1:0] rat_ckpt_write_ftag_rn2,

    // Restore read
    input  logic    [CKPT_W-1:0]                        rcv_ckpt_slot_rs,
    output logic    [       1:0][LREGS-1:0][PREG_W-1:0] ckpt_rat_maps_rs,
    output rob_id_t                                     ckpt_rat_rob_rs,
    output logic    [FTAG_W-1:0]                        ckpt_rat_ftag_rs,

    // Commit read
    input  logic [CKPT_W-1:0] rat_ckpt_commit_slot_rt,
    output logic [FTAG_W-1:0] ckpt_rat_commit_ftag_rt
);

  localparam int CLASSES = 2;
  localparam int ENTRIES = CLASSES * LREGS;

  typedef logic [ENTRIES-1:0][PREG_W-1:0] maps_t;

  maps_t   [WRITES-1:0] write_maps;
  logic    [PREG_W-1:0] ckpt_read_rs     [SLOTS][ENTRIES];
  rob_id_t              point_rob        [SLOTS];
  logic    [FTAG_W-1:0] point_ftag       [SLOTS];

  assign write_maps = rat_ckpt_write_maps_rn2;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [WRITES-1:0] slot_write;

    // Decode the write ports for this slot
    always_comb begin
      for (int w = 0; w < WRITES; w++) begin
        slot_write[w] = rat_ckpt_write_rn2[w] && rat_ckpt_write_slot_rn2[w] == CKPT_W'(slot);
      end
    end

    assign ckpt_read_rs[slot][0] = '0;

    // Keep the restart point of the micro-op that took the slot
    rob_id_t           point_rob_q;
    logic [FTAG_W-1:0] point_ftag_q;
    rob_id_t           point_rob_next;
    logic [FTAG_W-1:0] point_ftag_next;

    always_comb begin
      point_rob_next  = '0;
      point_ftag_next = '0;
      for (int w = 0; w < WRITES; w++) begin
        point_rob_next  |= rat_ckpt_write_rob_rn2[w] & {$bits(rob_id_t){slot_write[w]}};
        point_ftag_next |= rat_ckpt_write_ftag_rn2[w] & {FTAG_W{slot_write[w]}};
      end
    end

    always_ff @(posedge clk) begin
      if (|slot_write) begin
        point_rob_q  <= point_rob_next;
        point_ftag_q <= point_ftag_next;
      end
    end

    assign point_rob[slot]  = point_rob_q;
    assign point_ftag[slot] = point_ftag_q;

    for (genvar entry = 1; entry < ENTRIES; entry++) begin : g_entry
      logic [PREG_W-1:0] entry_q;
      logic [PREG_W-1:0] entry_next;

      always_comb begin
        entry_next = '0;
        for (int w = 0; w < WRITES; w++) begin
          entry_next |= write_maps[w][entry] & {PREG_W{slot_write[w]}};
        end
      end

      if (slot == 0) begin : g_committed
        // Slot 0 is the committed checkpoint after reset and holds the reset map
        localparam logic [PREG_W-1:0] RESET_PREG = PREG_W'(entry % LREGS);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            entry_q <= RESET_PREG;
          end else if (|slot_write) begin
            entry_q <= entry_next;
          end
        end
      end else begin : g_live
        // Other slots are always written before a restore can read them
        always_ff @(posedge clk) begin
          if (|slot_write) begin
            entry_q <= entry_next;
          end
        end
      end

      assign ckpt_read_rs[slot][entry] = entry_q;
    end
  end

  // Read the restored slot
  always_comb begin
    maps_t read_maps;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      read_maps[entry] = ckpt_read_rs[rcv_ckpt_slot_rs][entry];
    end
    ckpt_rat_maps_rs = read_maps;
  end

  // Read the restart points of the restored and the committed slot
  assign ckpt_rat_rob_rs = point_rob[rcv_ckpt_slot_rs];
  assign ckpt_rat_ftag_rs = point_ftag[rcv_ckpt_slot_rs];
  assign ckpt_rat_commit_ftag_rt = point_ftag[rat_ckpt_commit_slot_rt];

endmodule
