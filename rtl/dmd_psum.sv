// =============================================================================
// dmd_psum.sv : prior sum after one decided level
// =============================================================================

module dmd_psum
  import dmd_pkg::*;
(
    input logic clk,

    // Decided level, its axis priors (costs cleared past the axis) and the
    // prior sum before it
    input level_t                    psum_in_level,
    input logic       [  BITS_W-1:0] psum_in_bits,
    input apri_pair_t [BITS_MAX-1:0] psum_in_pair,
    input ped_t                      psum_in_base,

    // Sum with the level's cost, saturated, one cycle later
    output ped_t psum_e1_sum
);

  localparam int SUM_W = PCOST_W + 3;

  // ---------------------------------------------------------------------------
  // Gray label of the level
  // ---------------------------------------------------------------------------
  // The level index is the level with bit B inverted, shifted right by one,
  // and label bit j (MSB first) is index bit B - 1 - j against the one above.
  logic [   LVL_W:0] index_bits;
  logic [BITS_MAX-1:0] label;

  assign index_bits = {psum_in_level[LVL_W-1], psum_in_level} ^ ((LVL_W + 1)'(1) << psum_in_bits);

  always_comb begin
    for (int j = 0; j < BITS_MAX; j++) begin
      logic own;
      logic upper;
      own   = index_bits[BITS_W'(psum_in_bits-BITS_W'(j))];
      upper = 1'b0;
      if (j > 0) begin
        upper = index_bits[BITS_W'(psum_in_bits+BITS_W'(1)-BITS_W'(j))];
      end
      label[j] = own ^ upper;
    end
  end

  // ---------------------------------------------------------------------------
  // Cost of the bits that differ from h
  // ---------------------------------------------------------------------------
  logic [BITS_MAX-1:0][PCOST_W-1:0] paid;

  always_comb begin
    for (int j = 0; j < BITS_MAX; j++) begin
      paid[j] = (label[j] ^ psum_in_pair[j].h) ? psum_in_pair[j].cost : '0;
    end
  end

  logic [SUM_W:0] upper_e1_q;
  logic [SUM_W:0] lower_e1_q;

  always_ff @(posedge clk) begin
    upper_e1_q <= ((SUM_W + 1)'(psum_in_base) + (SUM_W + 1)'(paid[0])) + (SUM_W + 1)'(paid[1]);
    lower_e1_q <= (SUM_W + 1)'(paid[2]) + (SUM_W + 1)'(paid[3])
        + ((SUM_W + 1)'(paid[4]) + (SUM_W + 1)'(paid[5]));
  end

  // ---------------------------------------------------------------------------
  // Sum, saturated at the PED ceiling
  // ---------------------------------------------------------------------------
  logic [SUM_W:0] total;

  assign total       = upper_e1_q + lower_e1_q;
  assign psum_e1_sum = (|total[SUM_W:PED_W]) ? PED_MAX : total[PED_W-1:0];

endmodule
