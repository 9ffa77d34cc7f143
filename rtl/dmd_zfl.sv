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

    // Diagonal multiples, cycle 4
    input logic [NODD-1:0][MUL_W-1:0] zfl_e4_mult,

    // Increment of the best child, cycle 7
    input logic [PED_W-1:0] zfl_e7_inc,

    // Penalties by label bit, most significant first, cycle 9
    output logic [BITS_MAX-1:0][PED_W-1:0] zfl_out_pen
);

  localparam int MIR_W = LVL_W + 2;
  localparam int ABS_W = MUL_W;
  localparam int DIFF_W = MUL_W + 2;
  localparam int M_W16 = 16;
  localparam int SQ_W = 2 * M_W16;

  // ---------------------------------------------------------------------------
  // Cycle 3: nearest flipped level on each side of the best child's run
  // ---------------------------------------------------------------------------
  logic signed [   MIR_W-1:0] left_e4_q     [BITS_MAX];
  logic signed [   MIR_W-1:0] right_e4_q    [BITS_MAX];
  logic        [BITS_MAX-1:0] left_ok_e4_q;
  logic        [BITS_MAX-1:0] right_ok_e4_q;
  logic        [BITS_MAX-1:0] bit_on_e4_q;
  logic        [       C_W:0] mag_e4_q;
  logic        [    SH_W-1:0] shift_e4_q;

  always_ff @(posedge clk) begin
    logic [7:0] levels;
    logic [7:0] first_index;
    levels      = 8'd1 << zfl_in_bits;
    first_index = (levels >> 1) + 8'(zfl_in_count >> 1);
    for (int j = 0; j < BITS_MAX; j++) begin
      logic [2:0] b;
      logic signed [9:0] run_size;
      logic signed [9:0] low;
      logic signed [9:0] high;
      b = 3'(zfl_in_bits - 3'd1 - 3'(j));
      run_size = 10'sd1 <<< b;
      low = ((($signed({2'b0, first_index}) + run_size) >>> (b + 3'd1)) <<< (b + 3'd1)) - run_size;
      high = low + (run_size <<< 1) - 10'sd1;
      bit_on_e4_q[j] <= 3'(j) < zfl_in_bits;
      left_ok_e4_q[j] <= low > 10'sd0;
      right_ok_e4_q[j] <= high < $signed({2'b0, levels}) - 10'sd1;
      left_e4_q[j] <= MIR_W'(10'sd2 * (low - 10'sd1) - ($signed({2'b0, levels}) - 10'sd1));
      right_e4_q[j] <= MIR_W'(10'sd2 * (high + 10'sd1) - ($signed({2'b0, levels}) - 10'sd1));
    end
    mag_e4_q   <= zfl_in_mag;
    shift_e4_q <= zfl_in_shift;
  end

  // ---------------------------------------------------------------------------
  // Cycle 4: exact distances of both candidates
  // ---------------------------------------------------------------------------
  function automatic logic [ABS_W-1:0] distance(input logic signed [MIR_W-1:0] level,
                                                input logic [C_W:0] mag,
                                                input logic [NODD-1:0][MUL_W-1:0] table_in);
    logic [MIR_W-1:0] level_mag;
    logic signed [DIFF_W-1:0] product;
    logic signed [DIFF_W-1:0] near;
    // verilator lint_off UNUSEDSIGNAL
    // The top bits of the far side are never needed, it is at most r.
    logic signed [DIFF_W-1:0] far;
    // verilator lint_on UNUSEDSIGNAL
    level_mag = level[MIR_W-1] ? MIR_W'(-level) : MIR_W'(level);
    product   = DIFF_W'(table_in[5'((level_mag-MIR_W'(1))>>1)]);
    near      = level[MIR_W-1] ? DIFF_W'(mag) + product : DIFF_W'(mag) - product;
    far       = product - DIFF_W'(mag);
    distance  = (!level[MIR_W-1] && near[DIFF_W-1]) ? ABS_W'(far) : ABS_W'(near);
  endfunction

  logic [   ABS_W-1:0] left_e5_q     [BITS_MAX];
  logic [   ABS_W-1:0] right_e5_q    [BITS_MAX];
  logic [BITS_MAX-1:0] left_ok_e5_q;
  logic [BITS_MAX-1:0] right_ok_e5_q;
  logic [BITS_MAX-1:0] bit_on_e5_q;
  logic [    SH_W-1:0] shift_e5_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < BITS_MAX; j++) begin
      left_e5_q[j]  <= distance(left_e4_q[j], mag_e4_q, zfl_e4_mult);
      right_e5_q[j] <= distance(right_e4_q[j], mag_e4_q, zfl_e4_mult);
    end
    left_ok_e5_q  <= left_ok_e4_q;
    right_ok_e5_q <= right_ok_e4_q;
    bit_on_e5_q   <= bit_on_e4_q;
    shift_e5_q    <= shift_e4_q;
  end

  // ---------------------------------------------------------------------------
  // Cycle 5: scale, keep the nearer side
  // ---------------------------------------------------------------------------
  function automatic logic [M_W16-1:0] scale(input logic [ABS_W-1:0] value,
                                             input logic [SH_W-1:0] shift);
    logic [ABS_W-1:0] scaled;
    scaled = value >> (shift >> 1);
    scale  = (|scaled[ABS_W-1:M_W16]) ? {M_W16{1'b1}} : scaled[M_W16-1:0];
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
      left_m  = scale(left_e5_q[j], shift_e5_q);
      right_m = scale(right_e5_q[j], shift_e5_q);
      if (!left_ok_e5_q[j]) near_e6_q[j] <= right_m;
      else if (!right_ok_e5_q[j]) near_e6_q[j] <= left_m;
      else near_e6_q[j] <= (left_m < right_m) ? left_m : right_m;
    end
    bit_on_e6_q <= bit_on_e5_q;
    bit_on_e7_q <= bit_on_e6_q;
    bit_on_e8_q <= bit_on_e7_q;
    odd_shift_e6_q <= shift_e5_q[0];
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
