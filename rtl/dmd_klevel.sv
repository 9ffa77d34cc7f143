// =============================================================================
// dmd_klevel.sv : child level from slice and rank
// =============================================================================

module dmd_klevel
  import dmd_pkg::*;
#(
    parameter int RANK_W = 4
) (
    input logic [ BITS_W-1:0] klevel_in_bits,
    input logic [SLICE_W-1:0] klevel_in_slice,
    input logic [ RANK_W-1:0] klevel_in_rank,

    output logic [LVL_W-1:0] klevel_out_level
);

  // ---------------------------------------------------------------------------
  // Slice fields
  // ---------------------------------------------------------------------------
  logic                mirror;
  logic [BITS_MAX-1:0] count;
  logic [BITS_MAX-2:0] half;
  logic [BITS_MAX-2:0] above;
  logic [BITS_MAX-2:0] upper_mask;

  assign mirror = klevel_in_slice[SLICE_W-1];
  assign count = klevel_in_slice[BITS_MAX-1:0];
  assign half = count[BITS_MAX-1:1];
  assign upper_mask = (BITS_MAX - 1)'((BITS_MAX'(1) << (klevel_in_bits - BITS_W'(1))) - BITS_MAX'(1));
  assign above = ~half & upper_mask;

  // ---------------------------------------------------------------------------
  // Zig-zag while both sides have levels, then inward
  // ---------------------------------------------------------------------------
  localparam int STEP_W = (RANK_W > 5) ? RANK_W + 1 : 6;

  logic [STEP_W-1:0] rank;
  logic [STEP_W-1:0] outer;
  logic [STEP_W-1:0] step;
  logic              up;
  logic [   LVL_W:0] level;

  assign rank  = STEP_W'(klevel_in_rank);
  assign outer = (rank + 1'b1) >> 1;

  always_comb begin
    if (STEP_W'(above) >= outer) begin
      step = outer;
      up   = rank[0] == count[0];
    end else begin
      step = rank - STEP_W'(above);
      up   = 1'b0;
    end
    level = {2'b00, half, 1'b1};
    if (up) begin
      level = level + ((LVL_W + 1)'(step) << 1);
    end else begin
      level = level - ((LVL_W + 1)'(step) << 1);
    end
    klevel_out_level = mirror ? LVL_W'(-level) : LVL_W'(level);
  end

endmodule
