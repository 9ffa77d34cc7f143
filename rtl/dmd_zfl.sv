// =============================================================================
// dmd_zfl.sv : zero-forcing flip levels and penalty band
// =============================================================================

module dmd_zfl
  import dmd_pkg::*;
(
    input logic clk,

    // Slice of the best child, mirrored, and its side
    input logic [2:0] zfl_in_bits,
    input logic [4:0] zfl_in_half,
    input logic       zfl_in_sign,

    // Step of the flipped level of label bits 1 and up, in level pairs
    output logic [BITS_MAX-1:1]      zfl_out_up,
    output logic [BITS_MAX-1:1][4:0] zfl_out_step,

    // Priors of this axis, costs cleared past the axis, and the cost change
    // of each flip for a best child that agrees or differs with h in that bit
    input apri_pair_t [BITS_MAX-1:0] zfl_e5_pair,
    input band_t      [BITS_MAX-1:0] zfl_e6_agree,
    input band_t      [BITS_MAX-1:0] zfl_e6_differ,

    // Increments of the best child (lane 0) and of each flip lane
    input logic [       2:0]            zfl_inc_bits,
    input logic [BITS_MAX:0][PED_W-1:0] zfl_in_inc,

    output band_t [BITS_MAX-1:0] zfl_out_pen
);

  // ---------------------------------------------------------------------------
  // Flip table
  // ---------------------------------------------------------------------------
  // Gray bit q = B - 1 - j of the level index changes every 2^(q+1) levels,
  // offset by 2^q. Below the run edge is always inside the axis, above it
  // only if the run is not the last. The two sides are never equally far.
  // Each row also holds the label bits below the sign of the positive level
  // at the slice, which a mirrored level shares.
  typedef struct packed {
    logic       up;
    logic [4:0] step;
  } flip_t;

  localparam int ROWS = 8 * 32;

  typedef struct packed {
    flip_t [BITS_MAX-1:1] flip;
    logic [BITS_MAX-1:1]  label;
  } flip_row_t;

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
          int index;
          bit up;
          if (j < bits && bits <= BITS_MAX && half < (1 << (bits - 1))) begin
            q                = bits - 1 - j;
            offset           = (half + (1 << q)) % (1 << (q + 1));
            down_gap         = offset + 1;
            up_gap           = (1 << (q + 1)) - offset;
            up               = (half + up_gap <= (1 << (bits - 1)) - 1) && (up_gap < down_gap);
            row.flip[j].up   = up;
            row.flip[j].step = 5'(up ? up_gap : down_gap);
            index            = half + (1 << (bits - 1));
            row.label[j]     = 1'(((index ^ (index >> 1)) >> q) & 1);
          end
        end
        rom[bits*32+half] = row;
      end
    end
    return rom;
  endfunction

  localparam flip_rom_t FLIP_ROM = build_flips();

  flip_row_t row;

  assign row = FLIP_ROM[{zfl_in_bits, zfl_in_half}];

  for (genvar j = 1; j < BITS_MAX; j++) begin : g_flip
    assign zfl_out_up[j]   = row.flip[j].up;
    assign zfl_out_step[j] = row.flip[j].step;
  end

  // ---------------------------------------------------------------------------
  // Label of the best child
  // ---------------------------------------------------------------------------
  // A flipped level keeps the bits above j, inverts bit j and carries
  // 1, 0, 0, ... below it, so its cost change needs only the best child's
  // label and the suffix sums of its costs.
  logic [BITS_MAX-1:0] label_e3_q;
  logic [BITS_MAX-1:0] label_e4_q;
  logic [BITS_MAX-1:0] label_e5_q;

  always_ff @(posedge clk) begin
    label_e3_q <= {row.label, ~zfl_in_sign};
    label_e4_q <= label_e3_q;
    label_e5_q <= label_e4_q;
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: costs of the best child's differing bits, suffix sums
  // ---------------------------------------------------------------------------
  localparam int SUM_W = PCOST_W + 3;

  logic [BITS_MAX-1:0]              differ;
  logic [BITS_MAX-1:1][PCOST_W-1:0] paid;

  always_comb begin
    for (int j = 0; j < BITS_MAX; j++) begin
      differ[j] = label_e5_q[j] ^ zfl_e5_pair[j].h;
    end
    for (int j = 1; j < BITS_MAX; j++) begin
      paid[j] = differ[j] ? zfl_e5_pair[j].cost : '0;
    end
  end

  logic [BITS_MAX-1:0] differ_e6_q;
  logic [   SUM_W-1:0] tail5_e6_q;
  logic [   SUM_W-1:0] tail4_e6_q;
  logic [   SUM_W-1:0] tail3_e6_q;
  logic [   SUM_W-1:0] pair12_e6_q;
  logic [   SUM_W-1:0] paid2_e6_q;

  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] tail4;
    tail4 = SUM_W'(paid[4]) + SUM_W'(paid[5]);
    differ_e6_q <= differ;
    tail5_e6_q  <= SUM_W'(paid[5]);
    tail4_e6_q  <= tail4;
    tail3_e6_q  <= SUM_W'(paid[3]) + tail4;
    pair12_e6_q <= SUM_W'(paid[1]) + SUM_W'(paid[2]);
    paid2_e6_q  <= SUM_W'(paid[2]);
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: cost change of every flip
  // ---------------------------------------------------------------------------
  logic  [BITS_MAX-1:0][SUM_W-1:0] tail_below;
  band_t [BITS_MAX-1:0]            delta_e7_q;

  assign tail_below[0] = pair12_e6_q + tail3_e6_q;
  assign tail_below[1] = paid2_e6_q + tail3_e6_q;
  assign tail_below[2] = tail3_e6_q;
  assign tail_below[3] = tail4_e6_q;
  assign tail_below[4] = tail5_e6_q;
  assign tail_below[5] = '0;

  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      band_t base;
      base = differ_e6_q[j] ? zfl_e6_differ[j] : zfl_e6_agree[j];
      delta_e7_q[j] <= base - $signed(BAND_W'(tail_below[j]));
    end
  end

  // ---------------------------------------------------------------------------
  // Penalty band, zero for bits the axis does not have
  // ---------------------------------------------------------------------------
  // A flip whose increment saturated takes the ceiling, whatever its prior
  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      logic signed [BAND_W:0] pen;
      logic signed [BAND_W:0] sum;
      pen = $signed((BAND_W + 1)'(zfl_in_inc[1+j])) - $signed((BAND_W + 1)'(zfl_in_inc[0]));
      sum = pen + (BAND_W + 1)'(delta_e7_q[j]);
      if (BITS_W'(j) >= zfl_inc_bits) begin
        zfl_out_pen[j] <= '0;
      end else if (zfl_in_inc[1+j] == PED_MAX || sum > $signed((BAND_W + 1)'(PED_MAX))) begin
        zfl_out_pen[j] <= BAND_W'(PED_MAX);
      end else begin
        zfl_out_pen[j] <= BAND_W'(sum);
      end
    end
  end

endmodule
