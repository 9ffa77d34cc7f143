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

    // Parent axis and mode, cycle 2
    input logic                       enum_in_valid,
    input logic [ C_W-1:0]            enum_in_c,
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
  typedef struct packed {
    logic                    negative;
    logic [4:0]              index;
    logic signed [LVL_W-1:0] level;
  } child_t;

  typedef child_t [BITS_MAX:0][NMUL-1:0][K_MAX-1:0] child_rom_t;

  // Count n of thresholds below |c| gives the first level 2 (n >> 1) + 1, and
  // an odd n means the second child lies further out. Ranks past the level
  // count repeat the first level.
  function automatic child_rom_t build_children();
    child_rom_t rom;
    for (int code = 0; code <= BITS_MAX; code++) begin
      for (int n = 0; n < NMUL; n++) begin
        for (int k = 0; k < K_MAX; k++) begin
          int bits;
          int levels;
          int first;
          int outward;
          int inward;
          int first_side;
          int second_side;
          int shorter;
          int step;
          int level;
          bit on_first;
          bit goes_out;
          bits        = (code == 0) ? 1 : code;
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
          level    = goes_out ? first + 2 * step : first - 2 * step;
          if (k == 0 || k >= levels || n >= levels) level = first;
          rom[code][n][k].negative = level < 0;
          rom[code][n][k].index    = 5'(((level < 0 ? -level : level) - 1) / 2);
          rom[code][n][k].level    = LVL_W'(level);
        end
      end
    end
    return rom;
  endfunction

  localparam child_rom_t CHILD_ROM = build_children();

  // ---------------------------------------------------------------------------
  // Cycle 2: comparisons of |c| with m r, children and their multiples
  // ---------------------------------------------------------------------------
  logic             sign;
  logic [  C_W-2:0] folded;
  logic [   NMUL:0] therm;
  logic [ NMUL-1:0] edge_at;
  logic [      5:0] count;
  logic [      6:0] levels;
  logic [    C_W:0] mag;
  logic [K_MAX-1:0] child_ok;

  assign sign   = enum_in_c[C_W-1];
  assign folded = sign ? ~enum_in_c[C_W-2:0] : enum_in_c[C_W-2:0];
  assign mag    = sign ? (C_W + 1)'(-$signed(enum_in_c)) : (C_W + 1)'(enum_in_c);
  assign levels = 7'd1 << enum_in_bits;

  always_comb begin
    therm[0]    = 1'b1;
    therm[NMUL] = 1'b0;
    for (int m = 1; m < NMUL; m++) begin
      therm[m] = (MUL_W'(folded) >= multiple(enum_in_mult, m)) && (7'(m) < levels);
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

  always_ff @(posedge clk) begin
    for (int k = 0; k < K_MAX; k++) begin
      child_t child;
      child = CHILD_ROM[enum_in_bits][count][k];
      product_e3_q[k]  <= enum_in_mult[child.index];
      negative_e3_q[k] <= child.negative;
      level_e3_q[k]    <= child.level;
    end
    ok_e3_q    <= child_ok;
    sign_e3_q  <= sign;
    mag_e3_q   <= mag;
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
