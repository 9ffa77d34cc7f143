// =============================================================================
// dmd_zfl.sv : zero-forcing label bit flip penalties
// =============================================================================

module dmd_zfl
  import dmd_pkg::*;
#(
    parameter int NODD  = 32,
    parameter int MUL_W = RO_W + 6
) (
    input logic clk,

    // Slice of the best child, mirrored, cycle 3
    input logic [     5:0] zfl_in_count,
    input logic [   C_W:0] zfl_in_mag,
    input logic [     2:0] zfl_in_bits,
    input logic [SH_W-1:0] zfl_in_shift,

    // Diagonal multiples, cycle 3
    input logic [NODD-1:0][MUL_W-1:0] zfl_e3_mult,

    // Increment of the best child, cycle 7
    input logic [PED_W-1:0] zfl_e7_inc,

    // Penalties by label bit, most significant first, cycle 9
    output logic [BITS_MAX-1:0][PED_W-1:0] zfl_out_pen
);

  localparam int ABS_W = MUL_W;
  localparam int DIFF_W = MUL_W + 2;
  localparam int M_W16 = 16;
  localparam int SQ_W = 2 * M_W16;
  localparam int NMUL = 2 * NODD;

  // ---------------------------------------------------------------------------
  // Flip table: nearest levels with label bit j flipped, on both sides of the
  // run of equal bit values that holds the best child
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       on;
    logic       left_ok;
    logic       left_negative;
    logic [4:0] left_index;
    logic       right_ok;
    logic       right_negative;
    logic [4:0] right_index;
  } flip_t;

  typedef logic [$bits(flip_t)-1:0] flip_rom_t[(BITS_MAX+1)*NMUL*BITS_MAX];

  // Gray bit q of index i is floor((i + 2^q) / 2^(q+1)) mod 2, so its runs
  // start where i + 2^q is a multiple of 2^(q+1). Mirroring keeps the runs.
  function automatic flip_rom_t build_flips();
    flip_rom_t rom;
    for (int bits = 0; bits <= BITS_MAX; bits++) begin
      for (int n = 0; n < NMUL; n++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          int levels;
          int first_index;
          int q;
          int run;
          int low;
          int high;
          int left;
          int right;
          flip_t entry;
          entry = '0;
          if (j < bits) begin
            levels               = 1 << bits;
            first_index          = levels / 2 + n / 2;
            q                    = bits - 1 - j;
            run                  = 1 << q;
            low                  = ((first_index + run) / (2 * run)) * (2 * run) - run;
            high                 = low + 2 * run - 1;
            left                 = 2 * (low - 1) - (levels - 1);
            right                = 2 * (high + 1) - (levels - 1);
            entry.on             = 1'b1;
            entry.left_ok        = low > 0;
            entry.left_negative  = left < 0;
            entry.left_index     = 5'((((left < 0) ? -left : left) - 1) / 2);
            entry.right_ok       = high < levels - 1;
            entry.right_negative = right < 0;
            entry.right_index    = 5'((((right < 0) ? -right : right) - 1) / 2);
            if (low <= 0) entry.left_index = '0;
            if (high >= levels - 1) entry.right_index = '0;
          end
          rom[(bits*NMUL+n)*BITS_MAX+j] = entry;
        end
      end
    end
    return rom;
  endfunction

  localparam flip_rom_t FLIP_ROM = build_flips();

  // ---------------------------------------------------------------------------
  // Cycle 3: multiples of both candidates
  // ---------------------------------------------------------------------------
  logic [   MUL_W-1:0] left_e4_q      [BITS_MAX];
  logic [   MUL_W-1:0] right_e4_q     [BITS_MAX];
  logic [BITS_MAX-1:0] left_neg_e4_q;
  logic [BITS_MAX-1:0] right_neg_e4_q;
  logic [BITS_MAX-1:0] left_ok_e4_q;
  logic [BITS_MAX-1:0] right_ok_e4_q;
  logic [BITS_MAX-1:0] bit_on_e4_q;
  logic [       C_W:0] mag_e4_q;
  logic [    SH_W-1:0] shift_e4_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      flip_t flip;
      flip = flip_t'(FLIP_ROM[(int'(zfl_in_bits)*NMUL+int'(zfl_in_count))*BITS_MAX+j]);
      left_e4_q[j]      <= zfl_e3_mult[flip.left_index];
      right_e4_q[j]     <= zfl_e3_mult[flip.right_index];
      left_neg_e4_q[j]  <= flip.left_negative;
      right_neg_e4_q[j] <= flip.right_negative;
      left_ok_e4_q[j]   <= flip.left_ok;
      right_ok_e4_q[j]  <= flip.right_ok;
      bit_on_e4_q[j]    <= flip.on;
    end
    mag_e4_q   <= zfl_in_mag;
    shift_e4_q <= zfl_in_shift;
  end

  // ---------------------------------------------------------------------------
  // Cycle 4: exact distances of both candidates, scaled
  // ---------------------------------------------------------------------------
  function automatic logic [ABS_W-1:0] distance(input logic [MUL_W-1:0] product,
                                                input logic negative, input logic [C_W:0] mag,
                                                input logic [SH_W-1:0] shift);
    logic signed [DIFF_W-1:0] below;
    // verilator lint_off UNUSEDSIGNAL
    // The far side is at most r, so its top bits are never needed.
    logic signed [DIFF_W-1:0] above;
    // verilator lint_on UNUSEDSIGNAL
    logic        [ ABS_W-1:0] value;
    below = DIFF_W'(mag) - DIFF_W'(product);
    above = DIFF_W'(product) - DIFF_W'(mag);
    if (negative) value = ABS_W'(DIFF_W'(mag) + DIFF_W'(product));
    else if (below[DIFF_W-1]) value = ABS_W'(above);
    else value = ABS_W'(below);
    return value >> (shift >> 1);
  endfunction

  logic [   ABS_W-1:0] left_e5_q      [BITS_MAX];
  logic [   ABS_W-1:0] right_e5_q     [BITS_MAX];
  logic [BITS_MAX-1:0] left_ok_e5_q;
  logic [BITS_MAX-1:0] right_ok_e5_q;
  logic [BITS_MAX-1:0] bit_on_e5_q;
  logic                odd_shift_e5_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      left_e5_q[j]  <= distance(left_e4_q[j], left_neg_e4_q[j], mag_e4_q, shift_e4_q);
      right_e5_q[j] <= distance(right_e4_q[j], right_neg_e4_q[j], mag_e4_q, shift_e4_q);
    end
    left_ok_e5_q   <= left_ok_e4_q;
    right_ok_e5_q  <= right_ok_e4_q;
    bit_on_e5_q    <= bit_on_e4_q;
    odd_shift_e5_q <= shift_e4_q[0];
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: clamp, keep the nearer side
  // ---------------------------------------------------------------------------
  function automatic logic [M_W16-1:0] clamp(input logic [ABS_W-1:0] value);
    return (|value[ABS_W-1:M_W16]) ? {M_W16{1'b1}} : value[M_W16-1:0];
  endfunction

  logic [   M_W16-1:0] near_e6_q      [BITS_MAX];
  logic [BITS_MAX-1:0] bit_on_e6_q;
  logic [BITS_MAX-1:0] bit_on_e7_q;
  logic [BITS_MAX-1:0] bit_on_e8_q;
  logic                odd_shift_e6_q;
  logic                odd_shift_e7_q;
  logic                odd_shift_e8_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      logic [M_W16-1:0] left_m;
      logic [M_W16-1:0] right_m;
      left_m  = clamp(left_e5_q[j]);
      right_m = clamp(right_e5_q[j]);
      if (!left_ok_e5_q[j]) near_e6_q[j] <= right_m;
      else if (!right_ok_e5_q[j]) near_e6_q[j] <= left_m;
      else near_e6_q[j] <= (left_m < right_m) ? left_m : right_m;
    end
    bit_on_e6_q <= bit_on_e5_q;
    bit_on_e7_q <= bit_on_e6_q;
    bit_on_e8_q <= bit_on_e7_q;
    odd_shift_e6_q <= odd_shift_e5_q;
    odd_shift_e7_q <= odd_shift_e6_q;
    odd_shift_e8_q <= odd_shift_e7_q;
  end

  // ---------------------------------------------------------------------------
  // Cycles 6 and 7: square
  // ---------------------------------------------------------------------------
  logic [SQ_W-1:0] square_e8[BITS_MAX];

  for (genvar j = 0; j < BITS_MAX; j++) begin : g_square
    dmd_sqr #(
        .IN_W(M_W16)
    ) u_sqr (
        .clk       (clk),
        .sqr_in_m  (near_e6_q[j]),
        .sqr_out_sq(square_e8[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Cycle 8: penalty
  // ---------------------------------------------------------------------------
  logic [PED_W-1:0] inc0_e8_q;

  always_ff @(posedge clk) begin
    inc0_e8_q <= zfl_e7_inc;
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      logic [ SQ_W-1:0] reduced;
      logic [PED_W-1:0] inc;
      reduced = square_e8[j] >> (12 + 32'(odd_shift_e8_q));
      inc = (|reduced[SQ_W-1:PED_W]) ? PED_MAX : reduced[PED_W-1:0];
      zfl_out_pen[j] <= bit_on_e8_q[j] ? inc - inc0_e8_q : '0;
    end
  end

endmodule
