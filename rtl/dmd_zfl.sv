// =============================================================================
// dmd_zfl.sv : zero-forcing flip levels and penalties
// =============================================================================

module dmd_zfl
  import dmd_pkg::*;
(
    input logic clk,

    // Slice of the best child, mirrored
    input logic [2:0] zfl_in_bits,
    input logic [4:0] zfl_in_half,

    // Step of the flipped level of label bits 1 and up, in level pairs
    output logic [BITS_MAX-1:1]      zfl_out_up,
    output logic [BITS_MAX-1:1][4:0] zfl_out_step,

    // Increments of the best child (lane 0) and of each flip lane
    input logic [       2:0]            zfl_inc_bits,
    input logic [BITS_MAX:0][PED_W-1:0] zfl_in_inc,

    output logic [BITS_MAX-1:0][PED_W-1:0] zfl_out_pen
);

  // ---------------------------------------------------------------------------
  // Flip table
  // ---------------------------------------------------------------------------
  // Gray bit q = B - 1 - j of the level index changes every 2^(q+1) levels,
  // offset by 2^q. Below the run edge is always inside the axis, above it
  // only if the run is not the last. The two sides are never equally far.
  typedef struct packed {
    logic       up;
    logic [4:0] step;
  } flip_t;

  localparam int ROWS = 8 * 32;

  typedef flip_t [BITS_MAX-1:1] flip_row_t;
  typedef flip_row_t [ROWS-1:0] flip_rom_t;

  function automatic flip_rom_t build_flips();
    flip_rom_t rom;
    for (int bits = 0; bits < 8; bits++) begin
      for (int half = 0; half < 32; half++) begin
        flip_row_t row;
        row = '0;
        for (int j = 1; j < BITS_MAX; j++) begin
          int q;
          int offset;
          int down_gap;
          int up_gap;
          bit up;
          if (j < bits && bits <= BITS_MAX && half < (1 << (bits - 1))) begin
            q           = bits - 1 - j;
            offset      = (half + (1 << q)) % (1 << (q + 1));
            down_gap    = offset + 1;
            up_gap      = (1 << (q + 1)) - offset;
            up          = (half + up_gap <= (1 << (bits - 1)) - 1) && (up_gap < down_gap);
            row[j].up   = up;
            row[j].step = 5'(up ? up_gap : down_gap);
          end
        end
        rom[bits*32+half] = row;
      end
    end
    return rom;
  endfunction

  localparam flip_rom_t FLIP_ROM = build_flips();

  flip_row_t flip;

  assign flip = FLIP_ROM[{zfl_in_bits, zfl_in_half}];

  for (genvar j = 1; j < BITS_MAX; j++) begin : g_flip
    assign zfl_out_up[j]   = flip[j].up;
    assign zfl_out_step[j] = flip[j].step;
  end

  // ---------------------------------------------------------------------------
  // Penalties, zero for bits the axis does not have
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      zfl_out_pen[j] <= (3'(j) < zfl_inc_bits) ? zfl_in_inc[1+j] - zfl_in_inc[0] : '0;
    end
  end

endmodule
