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

    // Diagonal multiples again, cycle 3
    input logic [NODD-1:0][MUL_W-1:0] enum_e3_mult,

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
  localparam int MIR_W = LVL_W + 2;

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
  // Cycle 2: comparisons of |c| with m r, count, children
  // ---------------------------------------------------------------------------
  logic                    sign;
  logic        [  C_W-2:0] folded;
  logic        [ NMUL-1:0] therm;
  logic        [      5:0] count;
  logic        [      6:0] levels;
  logic        [      6:0] half;
  logic        [      5:0] pairs;
  logic                    odd_count;
  logic        [      6:0] outward;
  logic        [      6:0] inward;
  logic        [      6:0] first_side;
  logic        [      6:0] second_side;
  logic        [      6:0] shorter;
  logic signed [MIR_W-1:0] first_level;
  logic signed [MIR_W-1:0] child_level [K_MAX];
  logic        [K_MAX-1:0] child_ok;
  logic        [    C_W:0] mag;

  assign sign   = enum_in_c[C_W-1];
  assign folded = sign ? ~enum_in_c[C_W-2:0] : enum_in_c[C_W-2:0];
  assign mag    = sign ? (C_W + 1)'(-$signed(enum_in_c)) : (C_W + 1)'(enum_in_c);
  assign levels = 7'd1 << enum_in_bits;
  assign half   = levels >> 1;

  always_comb begin
    therm[0] = 1'b1;
    for (int m = 1; m < NMUL; m++) begin
      therm[m] = (MUL_W'(folded) >= multiple(enum_in_mult, m)) && (7'(m) < levels);
    end
  end

  // The thermometer is monotone, so its length is found by a binary search
  always_comb begin
    count = '0;
    for (int b = 5; b >= 0; b--) begin
      if (therm[count|6'(1<<b)]) count = count | 6'(1 << b);
    end
  end

  assign pairs       = count >> 1;
  assign odd_count   = count[0];
  assign first_level = MIR_W'(2 * pairs + 1);
  assign outward     = half - 7'd1 - 7'(pairs);
  assign inward      = half + 7'(pairs);
  assign first_side  = odd_count ? outward : inward;
  assign second_side = odd_count ? inward : outward;
  assign shorter     = (first_side < second_side) ? first_side : second_side;

  always_comb begin
    for (int k = 0; k < K_MAX; k++) begin
      logic [6:0] step;
      logic       on_first;
      logic       goes_out;
      if (7'(k) <= 7'(2 * shorter)) begin
        step     = 7'((k + 1) >> 1);
        on_first = (k % 2) == 1;
      end else begin
        step     = 7'(k) - shorter;
        on_first = first_side > second_side;
      end
      goes_out       = on_first ? odd_count : !odd_count;
      child_ok[k]    = enum_in_valid && (7'(k) < levels) && (K_W'(k) < enum_in_k);
      child_level[k] = goes_out ? first_level + MIR_W'(2 * step) : first_level - MIR_W'(2 * step);
      if (k == 0 || !child_ok[k]) child_level[k] = first_level;
    end
  end

  logic signed [MIR_W-1:0] level_e3_q [K_MAX];
  logic        [K_MAX-1:0] ok_e3_q;
  logic                    sign_e3_q;
  logic        [    C_W:0] mag_e3_q;
  logic        [      5:0] count_e3_q;
  logic        [ SH_W-1:0] shift_e3_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < K_MAX; k++) level_e3_q[k] <= child_level[k];
    ok_e3_q    <= child_ok;
    sign_e3_q  <= sign;
    mag_e3_q   <= mag;
    count_e3_q <= count;
    shift_e3_q <= enum_in_shift;
  end

  assign enum_out_count = count_e3_q;
  assign enum_out_mag   = mag_e3_q;

  // ---------------------------------------------------------------------------
  // Cycle 3: exact |c - r a| of every child
  // ---------------------------------------------------------------------------
  logic [ABS_W-1:0] abs_e4_q[K_MAX];
  logic [LVL_W-1:0] level_e4_q[K_MAX];
  logic [K_MAX-1:0] ok_e4_q;
  logic [SH_W-1:0] shift_e4_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < K_MAX; k++) begin
      logic [MIR_W-1:0] level_mag;
      logic signed [DIFF_W-1:0] product;
      logic signed [DIFF_W-1:0] near;
      // verilator lint_off UNUSEDSIGNAL
      // The top bits of the far side are never needed, it is at most r.
      logic signed [DIFF_W-1:0] far;
      // verilator lint_on UNUSEDSIGNAL
      level_mag = level_e3_q[k][MIR_W-1] ? MIR_W'(-level_e3_q[k]) : MIR_W'(level_e3_q[k]);
      product = DIFF_W'(enum_e3_mult[5'((level_mag-MIR_W'(1))>>1)]);
      near = level_e3_q[k][MIR_W-1] ? DIFF_W'(mag_e3_q) + product : DIFF_W'(mag_e3_q) - product;
      far = product - DIFF_W'(mag_e3_q);
      abs_e4_q[k]   <= (!level_e3_q[k][MIR_W-1] && near[DIFF_W-1]) ? ABS_W'(far) : ABS_W'(near);
      level_e4_q[k] <= sign_e3_q ? LVL_W'(-level_e3_q[k]) : LVL_W'(level_e3_q[k]);
    end
    ok_e4_q    <= ok_e3_q;
    shift_e4_q <= shift_e3_q;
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
    logic [ABS_W-1:0] scaled;
    logic [M_W16-1:0] clamped;

    assign scaled  = abs_e4_q[k] >> (shift_e4_q >> 1);
    assign clamped = (|scaled[ABS_W-1:M_W16]) ? {M_W16{1'b1}} : scaled[M_W16-1:0];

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
    odd_shift_e5_q <= shift_e4_q[0];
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
