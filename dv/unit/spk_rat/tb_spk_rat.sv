// Rename front-end unit testbench

module tb_spk_rat;
  import spk_pkg::*;

  localparam int CYCLES = 24000;
  localparam int RESET_AT = 9500;

  logic clk;
  logic rst_n;
  logic rat_done;
  logic dq_done;
  int   seed;
  int   clocks;

  tb_rat_bench #(
      .CFG   (CFG_SERVER),
      .CYCLES(CYCLES)
  ) u_rat_bench (
      .clk  (clk),
      .rst_n(rst_n),
      .done (rat_done)
  );

  tb_dq_bench #(
      .CFG   (CFG_SERVER),
      .CYCLES(CYCLES)
  ) u_dq_bench (
      .clk  (clk),
      .rst_n(rst_n),
      .done (dq_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) clocks++;

  // Reset at start and once in mid-traffic
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[tb] seed %0d", seed);
    clocks = 0;
    rst_n  = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (clocks == RESET_AT);
    #1 rst_n = 1'b0;
    $display("[tb] reset asserted in mid-traffic");
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  initial begin
    wait (rat_done === 1'b1 && dq_done === 1'b1);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (clocks == 10 * CYCLES);
    $display("TEST FAILED: timeout");
    $fatal(1, "timeout");
  end

endmodule
