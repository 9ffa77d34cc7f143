// =============================================================================
// dmd_sqr.sv : two-stage 16-bit squarer with an addend
// =============================================================================

module dmd_sqr #(
    parameter int IN_W  = 16,
    parameter int ADD_W = 2 * IN_W
) (
    input logic clk,

    input logic [IN_W-1:0] sqr_in_m,

    // Second cycle: addend and both sums, not registered
    input logic [ADD_W-1:0] sqr_e1_add,
    output logic [2*IN_W-1:0] sqr_e1_sq,
    output logic [ADD_W:0] sqr_e1_sum
);

  // The addend is at least as wide as the square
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
  // Sums, outer terms do not overlap
  // ---------------------------------------------------------------------------
  logic [2*IN_W-1:0] outer;
  logic [2*IN_W-1:0] middle;

  assign outer      = {high_high_q, low_low_q};
  assign middle     = (2 * IN_W)'(high_low_q) << (HALF_W + 1);
  assign sqr_e1_sq  = outer + middle;
  assign sqr_e1_sum = (ADD_W + 1)'(outer) + (ADD_W + 1)'(middle) + (ADD_W + 1)'(sqr_e1_add);

endmodule
