// Formal reset of the harnesses

module spk_formal_reset (
    input logic clk,
    input logic rst_n
);

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !first_q);
  end

endmodule
