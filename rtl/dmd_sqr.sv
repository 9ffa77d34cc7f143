// =============================================================================
// dmd_sqr.sv : two-stage 16-bit squarer
// =============================================================================

module dmd_sqr #(
    parameter int IN_W = 16
) (
    input logic clk,

    input  logic [  IN_W-1:0] sqr_in_m,
    output logic [2*IN_W-1:0] sqr_out_sq
);

  localparam int HALF_W = IN_W / 2;

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  logic [HALF_W-1:0] high;
  logic [HALF_W-1:0] low;
  logic [  IN_W-1:0] high_high_q;
  logic [  IN_W-1:0] high_low_q;
  logic [  IN_W-1:0] low_low_q;

  assign high = sqr_in_m[IN_W-1:HALF_W];
  assign low  = sqr_in_m[HALF_W-1:0];

  always_ff @(posedge clk) begin
    high_high_q <= high * high;
    high_low_q  <= high * low;
    low_low_q   <= low * low;
  end

  // ---------------------------------------------------------------------------
  // Sum, outer terms do not overlap
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    sqr_out_sq <= {high_high_q, low_low_q} + ((2 * IN_W)'(high_low_q) << (HALF_W + 1));
  end

endmodule
