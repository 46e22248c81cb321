// Two-read two-write flop array

module spk_ram_2r2w #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 28,
    parameter int ADDR_W = 5
) (
    input logic clk,

    input logic [1:0]             write_en,
    input logic [1:0][ADDR_W-1:0] write_addr,
    input logic [1:0][ WIDTH-1:0] write_data,

    input  logic [1:0][ADDR_W-1:0] read_addr,
    output logic [1:0][ WIDTH-1:0] read_data
);

  localparam int PORTS = 2;

  logic [WIDTH-1:0] row_data_q[DEPTH];

  // Write rows, port 1 over port 0
  // Port 1 carries the younger write when both name one row, so it wins.
  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    logic [PORTS-1:0] row_hit;

    for (genvar port = 0; port < PORTS; port++) begin : g_hit
      assign row_hit[port] = write_en[port] && (write_addr[port] == ADDR_W'(row));
    end

    always_ff @(posedge clk) begin
      if (row_hit[1]) begin
        row_data_q[row] <= write_data[1];
      end else if (row_hit[0]) begin
        row_data_q[row] <= write_data[0];
      end
    end
  end

  // Read rows, zero past the last row
  for (genvar port = 0; port < PORTS; port++) begin : g_read
    assign read_data[port] = ({1'b0, read_addr[port]} < (ADDR_W + 1)'(DEPTH)) ?
        row_data_q[read_addr[port]] : '0;
  end

endmodule
