// =============================================================================
// dmd_qrd_delay.sv : frame-rate delay line
// =============================================================================

// The line shifts on the strobe, once per frame, and the strobe must fall in
// the cycle in which the source presents its word. The word then sits at the
// output for the four cycles that include the cycle DELAY cycles later.
module dmd_qrd_delay
  import dmd_qrd_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DELAY = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             delay_strobe,
    input  logic             delay_valid_in,
    input  logic [WIDTH-1:0] delay_data_in,
    output logic             delay_valid_out,
    output logic [WIDTH-1:0] delay_data_out
);

  localparam int DEPTH = (DELAY - 1) / FRAME + 1;

  logic [DEPTH-1:0] valid_q;
  logic [WIDTH-1:0] data_q  [DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (delay_strobe) begin
      valid_q[0] <= delay_valid_in;
      for (int s = 1; s < DEPTH; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (delay_strobe) begin
      data_q[0] <= delay_data_in;
      for (int s = 1; s < DEPTH; s++) begin
        data_q[s] <= data_q[s-1];
      end
    end
  end

  assign delay_valid_out = valid_q[DEPTH-1];
  assign delay_data_out  = data_q[DEPTH-1];

endmodule
