// Register bank testbench

module tb_spk_prf_bank;
  import spk_pkg::*;

  logic clk;
  logic int_done;
  logic fp_done;
  int   int_errors;
  int   fp_errors;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_spk_prf_bank: seed %0d", seed);
  end

  // Integer bank shape and FP bank shape
  spk_prf_bank_harness #(
      .NAME            ("int"),
      .DEPTH           (CFG_SERVER.int_pregs / NUM_BANKS),
      .WRITERS         (NUM_INT_BUSES),
      .FIRST_VARIABLE  (4),
      // I0 to I2 at 1, I3 at 1, 2 and 3, L0 and L1 at 3
      .SELECT_LATENCIES({8'b0000_1000, 8'b0000_1000, 8'b0000_1110, 8'b0000_0010,
                         8'b0000_0010, 8'b0000_0010})
  ) u_int (
      .clk   (clk),
      .done  (int_done),
      .errors(int_errors)
  );

  spk_prf_bank_harness #(
      .NAME            ("fp"),
      .DEPTH           (CFG_SERVER.fp_pregs / NUM_BANKS),
      .WRITERS         (NUM_FP_BUSES),
      .FIRST_VARIABLE  (2),
      // F0 and F1 at 4, L0 and L1 at 3
      .SELECT_LATENCIES({8'b0000_1000, 8'b0000_1000, 8'b0001_0000, 8'b0001_0000})
  ) u_fp (
      .clk   (clk),
      .done  (fp_done),
      .errors(fp_errors)
  );

  initial begin
    #1;
    wait (int_done === 1'b1 && fp_done === 1'b1);
    if (int_errors + fp_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d integer and %0d FP bank errors", int_errors, fp_errors);
      $fatal(1, "tb_spk_prf_bank failed");
    end
  end

  initial begin
    #20_000_000;
    $display("TEST FAILED: timeout");
    $fatal(1, "tb_spk_prf_bank timeout");
  end

endmodule
