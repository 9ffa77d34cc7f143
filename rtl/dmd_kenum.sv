// =============================================================================
// dmd_kenum.sv : exact slice and children of one parent axis
// =============================================================================

module dmd_kenum
  import dmd_pkg::*;
#(
    parameter int NODD  = 32,
    parameter int MUL_W = RO_W + 6
) (
    input logic clk,

    // Parent father term, cycle 1
    input logic [C_W-1:0] enum_e1_c,

    // Parent validity and mode, cycle 2
    input logic                       enum_in_valid,
    input logic [     2:0]            enum_in_bits,
    input logic [ K_W-1:0]            enum_in_k,
    input logic [SH_W-1:0]            enum_in_shift,
    input logic [NODD-1:0][MUL_W-1:0] enum_in_mult,

    // Parent PED and pass-through flag, cycle 6
    input logic             enum_e6_valid,
    input logic [PED_W-1:0] enum_e6_ped,
    input logic             enum_e6_bypass,

    // Slice, cycle 3, mirrored so that the first child is positive
    output logic [  5:0] enum_out_count,
    output logic [C_W:0] enum_out_mag,

    // Children in Schnorr-Euchner order, cycle 7
    output logic [K_MAX-1:0][LVL_W-1:0] enum_out_level,
    output logic [K_MAX-1:0]            enum_out_ok,
    output logic [K_MAX-1:0][PED_W-1:0] enum_out_inc,
    output logic [K_MAX-1:0][KEY_W-1:0] enum_out_key
);

  localparam int NMUL = 2 * NODD;
  localparam int ABS_W = MUL_W;
  localparam int DIFF_W = MUL_W + 2;
  localparam int M_W16 = 16;
  localparam int SQ_W = 2 * M_W16;

  // An invalid key is all ones, so every list stays sorted over its whole key
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  // ---------------------------------------------------------------------------
  // Thresholds m r for m = 1..63, from the odd multiples by shifting
  // ---------------------------------------------------------------------------
  function automatic logic [MUL_W-1:0] multiple(input logic [NODD-1:0][MUL_W-1:0] table_in,
                                                input int m);
    int odd;
    int shift;
    odd   = m;
    shift = 0;
    while ((odd % 2) == 0) begin
      odd   = odd / 2;
      shift = shift + 1;
    end
    multiple = table_in[(odd-1)/2] << shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Child table: mirrored level of rank k for each bit count and slice count
  // ---------------------------------------------------------------------------
  // Count n of thresholds below |c| gives the first level 2 (n >> 1) + 1, and
  // an odd n means the second child lies further out. Ranks past the level
  // count repeat the first level.
  function automatic int child_level(input int bits, input int n, input int k);
    int levels;
    int first;
    int outward;
    int inward;
    int first_side;
    int second_side;
    int shorter;
    int step;
    bit on_first;
    bit goes_out;
    levels      = 1 << bits;
    first       = 2 * (n / 2) + 1;
    outward     = levels / 2 - 1 - n / 2;
    inward      = levels / 2 + n / 2;
    first_side  = (n % 2 == 1) ? outward : inward;
    second_side = (n % 2 == 1) ? inward : outward;
    shorter     = (first_side < second_side) ? first_side : second_side;
    if (k <= 2 * shorter) begin
      step     = (k + 1) / 2;
      on_first = (k % 2) == 1;
    end else begin
      step     = k - shorter;
      on_first = first_side > second_side;
    end
    goes_out = on_first ? (n % 2 == 1) : (n % 2 == 0);
    if (k == 0 || k >= levels || n >= levels) return first;
    return goes_out ? first + 2 * step : first - 2 * step;
  endfunction

  // One table row per rank and slice count, one entry per bit count: the
  // multiple index as a one-hot select, and the sign above the level
  typedef logic [BITS_MAX:0][NODD-1:0] row_select_t;
  typedef logic [BITS_MAX:0][LVL_W:0] row_level_t;

  function automatic row_select_t build_select(input int n, input int k);
    row_select_t row;
    row = '0;
    for (int bits = 1; bits <= BITS_MAX; bits++) begin
      int level;
      level = child_level(bits, n, k);
      row[bits][((level<0)?-level : level)/2] = 1'b1;
    end
    return row;
  endfunction

  function automatic row_level_t build_level(input int n, input int k);
    row_level_t row;
    row = '0;
    for (int bits = 1; bits <= BITS_MAX; bits++) begin
      int level;
      level     = child_level(bits, n, k);
      row[bits] = {level < 0, LVL_W'(level)};
    end
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle 2: comparisons of |c| with m r, children and their multiples
  // ---------------------------------------------------------------------------
  logic             sign_e2_q;
  logic [  C_W-2:0] folded_e2_q;
  logic [    C_W:0] mag_e2_q;
  logic [   NMUL:0] therm;
  logic [ NMUL-1:0] edge_at;
  logic [      5:0] count;
  logic [      6:0] levels;
  logic [K_MAX-1:0] child_ok;

  // Cycle 1: fold the father term
  always_ff @(posedge clk) begin
    sign_e2_q   <= enum_e1_c[C_W-1];
    folded_e2_q <= enum_e1_c[C_W-1] ? ~enum_e1_c[C_W-2:0] : enum_e1_c[C_W-2:0];
    mag_e2_q    <= enum_e1_c[C_W-1] ? (C_W + 1)'(-$signed(enum_e1_c)) : (C_W + 1)'(enum_e1_c);
  end

  assign levels = 7'd1 << enum_in_bits;

  always_comb begin
    therm[0]    = 1'b1;
    therm[NMUL] = 1'b0;
    for (int m = 1; m < NMUL; m++) begin
      therm[m] = (MUL_W'(folded_e2_q) >= multiple(enum_in_mult, m)) && (7'(m) < levels);
    end
  end

  // The thermometer is monotone, so its one edge encodes the count
  always_comb begin
    count = '0;
    for (int m = 0; m < NMUL; m++) begin
      edge_at[m] = therm[m] && !therm[m+1];
      if (edge_at[m]) count = count | 6'(m);
    end
  end

  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      child_ok[k] = enum_in_valid && (7'(k) < levels) && (K_W'(k) < enum_in_k);
    end
  end

  logic        [MUL_W-1:0] product_e3_q  [K_MAX];
  logic        [K_MAX-1:0] negative_e3_q;
  logic signed [LVL_W-1:0] level_e3_q    [K_MAX];
  logic        [K_MAX-1:0] ok_e3_q;
  logic                    sign_e3_q;
  logic        [    C_W:0] mag_e3_q;
  logic        [      5:0] count_e3_q;
  logic        [ SH_W-1:0] shift_e3_q;

  // The edge of the thermometer picks one table row per child; the row's
  // entry for the bit count is chosen beside the comparisons
  for (genvar k = 0; k < K_MAX; k++) begin : g_child
    logic [NMUL-1:0][NODD-1:0] select_at;
    logic [NMUL-1:0][ LVL_W:0] level_at;

    for (genvar n = 0; n < NMUL; n++) begin : g_count
      localparam row_select_t SELECT = build_select(n, k);
      localparam row_level_t LEVEL = build_level(n, k);

      assign select_at[n] = edge_at[n] ? SELECT[enum_in_bits] : '0;
      assign level_at[n]  = edge_at[n] ? LEVEL[enum_in_bits] : '0;
    end

    always_ff @(posedge clk) begin
      logic [ NODD-1:0] select;
      logic [  LVL_W:0] level;
      logic [MUL_W-1:0] product;
      select = '0;
      level  = '0;
      for (int n = 0; n < NMUL; n++) begin
        select = select | select_at[n];
        level  = level | level_at[n];
      end
      product = '0;
      for (int o = 0; o < NODD; o++) begin
        if (select[o]) product = product | enum_in_mult[o];
      end
      product_e3_q[k]  <= product;
      level_e3_q[k]    <= level[LVL_W-1:0];
      negative_e3_q[k] <= level[LVL_W];
    end
  end

  always_ff @(posedge clk) begin
    ok_e3_q    <= child_ok;
    sign_e3_q  <= sign_e2_q;
    mag_e3_q   <= mag_e2_q;
    count_e3_q <= count;
    shift_e3_q <= enum_in_shift;
  end

  assign enum_out_count = count_e3_q;
  assign enum_out_mag   = mag_e3_q;

  // ---------------------------------------------------------------------------
  // Cycle 3: exact |c - r a| of every child, scaled
  // ---------------------------------------------------------------------------
  logic [ABS_W-1:0] abs_e4_q       [K_MAX];
  logic [LVL_W-1:0] level_e4_q     [K_MAX];
  logic [K_MAX-1:0] ok_e4_q;
  logic             odd_shift_e4_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < K_MAX; k++) begin
      logic signed [DIFF_W-1:0] below;
      // verilator lint_off UNUSEDSIGNAL
      // The far side is at most r, so its top bits are never needed.
      logic signed [DIFF_W-1:0] above;
      // verilator lint_on UNUSEDSIGNAL
      logic        [ ABS_W-1:0] distance;
      // A child below zero is always further than c, so one sum serves it
      below = DIFF_W'(mag_e3_q) - DIFF_W'(product_e3_q[k]);
      above = DIFF_W'(product_e3_q[k]) - DIFF_W'(mag_e3_q);
      if (negative_e3_q[k]) distance = ABS_W'(DIFF_W'(mag_e3_q) + DIFF_W'(product_e3_q[k]));
      else if (below[DIFF_W-1]) distance = ABS_W'(above);
      else distance = ABS_W'(below);
      abs_e4_q[k]   <= distance >> (shift_e3_q >> 1);
      level_e4_q[k] <= sign_e3_q ? -level_e3_q[k] : level_e3_q[k];
    end
    ok_e4_q        <= ok_e3_q;
    odd_shift_e4_q <= shift_e3_q[0];
  end

  // ---------------------------------------------------------------------------
  // Cycles 4 and 5: scale and square
  // ---------------------------------------------------------------------------
  logic [ SQ_W-1:0] square_e6      [K_MAX];
  logic [LVL_W-1:0] level_e5_q     [K_MAX];
  logic [LVL_W-1:0] level_e6_q     [K_MAX];
  logic [K_MAX-1:0] ok_e5_q;
  logic [K_MAX-1:0] ok_e6_q;
  logic             odd_shift_e5_q;
  logic             odd_shift_e6_q;

  for (genvar k = 0; k < K_MAX; k++) begin : g_square
    logic [M_W16-1:0] clamped;

    assign clamped = (|abs_e4_q[k][ABS_W-1:M_W16]) ? {M_W16{1'b1}} : abs_e4_q[k][M_W16-1:0];

    dmd_sqr #(
        .IN_W(M_W16)
    ) u_sqr (
        .clk       (clk),
        .sqr_in_m  (clamped),
        .sqr_out_sq(square_e6[k])
    );
  end

  always_ff @(posedge clk) begin
    level_e5_q <= level_e4_q;
    level_e6_q <= level_e5_q;
    ok_e5_q    <= ok_e4_q;
    ok_e6_q    <= ok_e5_q;
    odd_shift_e5_q <= odd_shift_e4_q;
    odd_shift_e6_q <= odd_shift_e5_q;
  end

  // ---------------------------------------------------------------------------
  // Cycle 6: increment and child key
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int k = 0; k < K_MAX; k++) begin
      logic [ SQ_W-1:0] reduced;
      logic [PED_W-1:0] inc;
      logic [  PED_W:0] sum;
      reduced = square_e6[k] >> (12 + 32'(odd_shift_e6_q));
      inc = (|reduced[SQ_W-1:PED_W]) ? PED_MAX : reduced[PED_W-1:0];
      sum = {1'b0, enum_e6_ped} + {1'b0, inc};
      enum_out_level[k] <= level_e6_q[k];
      enum_out_inc[k]   <= inc;
      enum_out_ok[k]    <= ok_e6_q[k];
      enum_out_key[k]   <= ok_e6_q[k] ? {1'b0, sum[PED_W] ? PED_MAX : sum[PED_W-1:0]} : KEY_NONE;
      if (enum_e6_bypass) begin
        enum_out_inc[k] <= '0;
        enum_out_ok[k]  <= (k == 0);
        enum_out_key[k] <= (k == 0 && enum_e6_valid) ? {1'b0, enum_e6_ped} : KEY_NONE;
      end
    end
  end

endmodule
