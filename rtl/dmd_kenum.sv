// =============================================================================
// dmd_kenum.sv : exact slice and lane increments of one parent axis
// =============================================================================

module dmd_kenum
  import dmd_pkg::*;
#(
    parameter int LANES  = (K_MAX > BITS_MAX + 1) ? K_MAX : BITS_MAX + 1,
    parameter int NSTEP  = 17,
    parameter int STEP_W = RD_W + 5
) (
    input logic clk,

    // Father term and slot mode
    input logic [   C_W-1:0] enum_e0_c,
    input logic [BITS_W-1:0] enum_e0_bits,
    input logic [  SH_W-1:0] enum_e0_shift,
    input logic              enum_e0_zf,

    // Shared multiples of the diagonal
    input logic       [SLICE_HITS-1:0][ ODD_W-1:0] enum_e0_thr,
    input odd_table_t                              enum_e1_mult,
    input logic       [     NSTEP-1:0][STEP_W-1:0] enum_e2_step,

    // Parent
    input logic             enum_e5_valid,
    input logic [  K_W-1:0] enum_e5_k,
    input logic [PED_W-1:0] enum_e5_ped,
    input logic             enum_e5_bypass,

    // Priors of this axis and the cost changes of its flips
    input apri_pair_t [BITS_MAX-1:0] enum_e5_pair,
    input band_t      [BITS_MAX-1:0] enum_e6_agree,
    input band_t      [BITS_MAX-1:0] enum_e6_differ,

    // Child keys in Schnorr-Euchner order, penalties and the slice
    output logic  [   LANES-1:0][KEY_W-1:0] enum_out_key,
    output band_t [BITS_MAX-1:0]            enum_out_pen,
    output logic  [ SLICE_W-1:0]            enum_out_slice
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // A lane sum holds the distance in lattice units, and m is the sum shifted
  // right by t. PED shifts reach 27, so t never exceeds 13. A valid lane's
  // distance stays below 2^29, so the sums wrap at SUM_W bits.
  localparam int T_MAX = 13;
  localparam int RIGHT_W = $clog2(T_MAX + 1);
  localparam int FOLD_W = C_W - 1;
  localparam int DIST_W = C_W + 1;
  localparam int SUM_W = ODD_W - 1;
  localparam int LOW_W = 15;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int GROUP = 8;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;
  localparam int M_W16 = 16;
  localparam int SQ_W = 2 * M_W16;
  localparam int SQ_SHIFT = 12;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  // Slice digit and level count widths
  localparam int DIGIT_W = $clog2(SLICE_RADIX);
  localparam int LEVELS_W = BITS_MAX + 1;
  localparam int HALF_W = BITS_MAX - 1;

  // ---------------------------------------------------------------------------
  // Lane steps
  // ---------------------------------------------------------------------------
  // Lane k of a K-best layer steps ceil(k/2) to k level pairs away from the
  // first child. Flip lane 1 + j of a zero-forcing layer steps at most
  // 2^(BITS_MAX-1-j) pairs, and lane 1 also takes r for the sign flip.
  function automatic logic [NSTEP-1:0] allowed_steps(input int lane);
    logic [NSTEP-1:0] mask;
    mask = '0;
    if (lane >= 1 && lane < K_MAX) begin
      for (int p = (lane + 1) / 2; p <= lane; p++) begin
        mask[p] = 1'b1;
      end
    end
    if (lane == 1) begin
      mask[0] = 1'b1;
    end
    if (lane >= 2 && lane <= BITS_MAX) begin
      for (int p = 1; p <= (1 << (BITS_MAX - lane)); p++) begin
        mask[p] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Number of ones in a monotone hit vector
  function automatic logic [DIGIT_W-1:0] thermometer_count(input logic [SLICE_HITS-1:0] hit);
    return {
      hit[3],
      hit[1] & ~hit[3] | hit[5],
      hit[0] & ~hit[1] | hit[2] & ~hit[3] | hit[4] & ~hit[5] | hit[6]
    };
  endfunction

  // ===========================================================================
  // Cycle 0: fold c, first slice step
  // ===========================================================================
  logic [FOLD_W-1:0] folded;
  logic [LEVELS_W-1:0] levels_e0;
  logic [SLICE_HITS-1:0] coarse_hit;
  logic [DIGIT_W-1:0] coarse;

  // The fold of a negative c is -c - 1, which slices like c and mirrors it
  assign folded    = enum_e0_c[C_W-1] ? ~enum_e0_c[FOLD_W-1:0] : enum_e0_c[FOLD_W-1:0];
  assign levels_e0 = LEVELS_W'(1) << enum_e0_bits;

  always_comb begin
    for (int i = 0; i < SLICE_HITS; i++) begin
      coarse_hit[i] = (ODD_W'(folded) >= enum_e0_thr[i]) && (LEVELS_W'(SLICE_RADIX * (i + 1)) < levels_e0);
    end
  end

  // The hits are monotone, so their count is read from the edge
  assign coarse = thermometer_count(coarse_hit);

  logic [ FOLD_W-1:0] folded_e1_q;
  logic               sign_e1_q;
  logic [ BITS_W-1:0] bits_e1_q;
  logic               zf_e1_q;
  logic               odd_e1_q;
  logic [RIGHT_W-1:0] right_e1_q;

  always_ff @(posedge clk) begin
    folded_e1_q <= folded;
    sign_e1_q   <= enum_e0_c[C_W-1];
    bits_e1_q   <= enum_e0_bits;
    zf_e1_q     <= enum_e0_zf;
    odd_e1_q    <= enum_e0_shift[0];
    right_e1_q  <= RIGHT_W'(enum_e0_shift >> 1);
  end

  // ===========================================================================
  // Cycle 1: second slice step
  // ===========================================================================
  logic [SLICE_HITS-1:0] fine_hit;
  logic [DIGIT_W-1:0] fine;
  logic [ODD_W-1:0] fine_thr[SLICE_HITS];

  // Each threshold's 8-to-1 select takes its own copy of the coarse count,
  // kept apart because one copy would load 210 select bits.
  logic [DIGIT_W-1:0] coarse_copy[SLICE_RADIX];

  for (genvar l = 0; l < SLICE_RADIX; l++) begin : g_coarse
    (* keep *) logic [DIGIT_W-1:0] coarse_e1_q;

    always_ff @(posedge clk) begin
      coarse_e1_q <= coarse;
    end

    assign coarse_copy[l] = coarse_e1_q;
  end

  always_comb begin
    for (int l = 0; l < SLICE_HITS; l++) begin
      fine_thr[l] = '0;
      for (int h = 0; h < SLICE_RADIX; h++) begin
        if (coarse_copy[l] == DIGIT_W'(h)) begin
          fine_thr[l] = odd_multiple(enum_e1_mult, SLICE_RADIX * h + l + 1);
        end
      end
    end
  end

  logic [LEVELS_W-1:0] levels_e1;

  assign levels_e1 = LEVELS_W'(1) << bits_e1_q;

  always_comb begin
    for (int l = 0; l < SLICE_HITS; l++) begin
      fine_hit[l] = (ODD_W'(folded_e1_q) >= fine_thr[l])
          && (LEVELS_W'(l + 1) < levels_e1 || levels_e1 > LEVELS_W'(SLICE_RADIX));
    end
  end

  assign fine = thermometer_count(fine_hit);

  // The first child is 2 floor(n/2) + 1, whose multiple is one of the odd
  // thresholds of the second step. That multiple never exceeds |c| + r, so
  // its top bits are dropped.
  logic [      3:0] first_select;
  // verilator lint_off UNUSEDSIGNAL
  logic [ODD_W-1:0] first_multiple;
  // verilator lint_on UNUSEDSIGNAL

  assign first_select = {
    fine_hit[5], fine_hit[3] & ~fine_hit[5], fine_hit[1] & ~fine_hit[3], ~fine_hit[1]
  };

  always_comb begin
    first_multiple = '0;
    for (int i = 0; i < 4; i++) begin
      if (first_select[i]) begin
        first_multiple = first_multiple | fine_thr[2*i];
      end
    end
  end

  logic [BITS_MAX-1:0] count_e2_q;
  logic [     C_W-1:0] first_e2_q;
  logic [     C_W-1:0] flip_first_e2_q;
  logic [     C_W-1:0] magnitude_e2_q;
  logic                sign_e2_q;
  logic [  BITS_W-1:0] bits_e2_q;
  logic                zf_e2_q;
  logic                odd_e2_q;
  logic [ RIGHT_W-1:0] right_e2_q;
  logic [ RIGHT_W-1:0] right_e3_q;

  // |c| is the fold plus one for a negative c. It is formed from the fold
  // register, because the negation of c would follow the wire from the
  // previous stage.
  always_ff @(posedge clk) begin
    count_e2_q      <= {coarse_copy[7], fine};
    first_e2_q      <= first_multiple[C_W-1:0];
    flip_first_e2_q <= zf_e1_q ? '0 : first_multiple[C_W-1:0];
    magnitude_e2_q  <= C_W'(folded_e1_q) + C_W'(sign_e1_q);
    sign_e2_q       <= sign_e1_q;
    bits_e2_q       <= bits_e1_q;
    zf_e2_q         <= zf_e1_q;
    odd_e2_q        <= odd_e1_q;
    right_e2_q      <= right_e1_q;
  end

  always_ff @(posedge clk) begin
    right_e3_q <= right_e2_q;
  end

  // ===========================================================================
  // Cycle 2: distance of the first child, lane steps
  // ===========================================================================
  logic signed [DIST_W-1:0] distance;
  logic signed [DIST_W-1:0] flip_distance;

  // Lane 1 of a zero-forcing layer subtracts no first child, so it reads |c|
  assign distance      = $signed({1'b0, magnitude_e2_q}) - $signed({1'b0, first_e2_q});
  assign flip_distance = $signed({1'b0, magnitude_e2_q}) - $signed({1'b0, flip_first_e2_q});

  // Each group of lanes takes its own copy of the distance, kept apart
  // because one copy would load every lane's adder. The copies are
  // sign-extended at the adders, so a sign bit loads one register input. The
  // high part follows a cycle later for the second half of the lane sums.
  logic [SUM_W-1:0] operand_e3[LANES];
  logic [HIGH_W-1:0] operand_high_e4[LANES];

  for (genvar g = 0; g < GROUPS; g++) begin : g_distance
    (* keep *) logic signed [DIST_W-1:0] distance_e3_q;
    logic [SUM_W-1:0] distance_wide;
    logic [HIGH_W-1:0] distance_high_e4_q;

    assign distance_wide = SUM_W'(distance_e3_q);

    always_ff @(posedge clk) begin
      distance_e3_q      <= distance;
      distance_high_e4_q <= distance_wide[SUM_W-1:LOW_W];
    end

    for (genvar k = g * GROUP; k < (g + 1) * GROUP && k < LANES; k++) begin : g_member
      if (k != 1) begin : g_read
        assign operand_e3[k]      = distance_wide;
        assign operand_high_e4[k] = distance_high_e4_q;
      end
    end
  end

  logic signed [DIST_W-1:0] flip_e3_q;
  logic        [ SUM_W-1:0] flip_wide;
  logic        [HIGH_W-1:0] flip_high_e4_q;

  assign flip_wide = SUM_W'(flip_e3_q);

  always_ff @(posedge clk) begin
    flip_e3_q      <= flip_distance;
    flip_high_e4_q <= flip_wide[SUM_W-1:LOW_W];
  end

  assign operand_e3[1]      = flip_wide;
  assign operand_high_e4[1] = flip_high_e4_q;

  // Flip steps of label bits 1 and up
  logic [BITS_MAX-1:1]             flip_up;
  logic [BITS_MAX-1:1][HALF_W-1:0] flip_step;
  logic [  BITS_MAX:0][ PED_W-1:0] lane_inc;
  logic [  BITS_W-1:0]             bits_e7_q;

  dmd_zfl u_zfl (
      .clk          (clk),
      .zfl_in_bits  (bits_e2_q),
      .zfl_in_half  (count_e2_q[5:1]),
      .zfl_in_sign  (sign_e2_q),
      .zfl_out_up   (flip_up),
      .zfl_out_step (flip_step),
      .zfl_e5_pair  (enum_e5_pair),
      .zfl_e6_agree (enum_e6_agree),
      .zfl_e6_differ(enum_e6_differ),
      .zfl_inc_bits (bits_e7_q),
      .zfl_in_inc   (lane_inc),
      .zfl_out_pen  (enum_out_pen)
  );

  // Levels above the first child in the mirrored axis
  logic [HALF_W-1:0] above;

  assign above = ~count_e2_q[5:1] & 5'((6'd1 << (bits_e2_q - 3'd1)) - 6'd1);

  // ===========================================================================
  // Cycles 2 to 4: lane distances
  // ===========================================================================
  logic [LANES-1:0][M_W16-1:0] lane_m_e5_q;
  logic [LANES-1:0]            lane_over_e5_q;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    localparam logic [NSTEP-1:0] ALLOWED = allowed_steps(k);

    logic [HALF_W-1:0] step;
    logic              up;
    logic [HALF_W-1:0] flip_lane_step;
    logic              flip_lane_up;

    // Lane 0 is the first child, lane 1 flips the sign bit through r and |c|,
    // lanes 2 up the others
    if (k >= 2 && k <= BITS_MAX) begin : g_flip
      assign flip_lane_step = flip_step[k-1];
      assign flip_lane_up   = flip_up[k-1];
    end else begin : g_no_flip
      assign flip_lane_step = '0;
      assign flip_lane_up   = 1'b0;
    end

    // Step and side of the lane's level. The first child lies above c when
    // the slice count is even, so lane 0 takes the side from the count too.
    always_comb begin
      logic [HALF_W-1:0] outer;
      outer = HALF_W'((k + 1) / 2);
      if (above >= outer) begin
        step = outer;
        up   = (k % 2 == 1) == count_e2_q[0];
      end else begin
        step = HALF_W'(k) - above;
        up   = 1'b0;
      end
      if (zf_e2_q && k != 0) begin
        step = flip_lane_step;
        up   = flip_lane_up;
      end
    end

    // A level above c is 2 p r - delta away, one below it delta + 2 p r. The
    // step of a level above is stored inverted, so the lane adds the same
    // operand either way and inverts the sum, because ~(~s + d) = s - d.
    logic [STEP_W-1:0] step_value;
    logic [ SUM_W-1:0] step_e3_q;
    logic              up_e3_q;

    always_comb begin
      step_value = '0;
      for (int p = 0; p < NSTEP; p++) begin
        if (ALLOWED[p] && step == HALF_W'(p)) begin
          step_value = step_value | enum_e2_step[p];
        end
      end
    end

    always_ff @(posedge clk) begin
      step_e3_q <= SUM_W'(step_value) ^ {SUM_W{up}};
      up_e3_q   <= up;
    end

    // The sum is split over two cycles at bit LOW_W, and the second one also
    // shifts and checks the overflow
    logic [   LOW_W:0] low_sum;
    logic [ LOW_W-1:0] low_e4_q;
    logic              carry_e4_q;
    logic [HIGH_W-1:0] step_high_e4_q;
    logic              up_e4_q;
    logic [ SUM_W-1:0] lane_sum;

    assign low_sum = {1'b0, step_e3_q[LOW_W-1:0]} + {1'b0, operand_e3[k][LOW_W-1:0]};

    always_ff @(posedge clk) begin
      low_e4_q       <= low_sum[LOW_W-1:0];
      carry_e4_q     <= low_sum[LOW_W];
      step_high_e4_q <= step_e3_q[SUM_W-1:LOW_W];
      up_e4_q        <= up_e3_q;
    end

    assign lane_sum = {step_high_e4_q + operand_high_e4[k] + HIGH_W'(carry_e4_q), low_e4_q};

    // The shift takes its own copy of t, kept apart because one copy would
    // load the selects of every lane.
    (* keep *) logic [RIGHT_W-1:0] right_e4_q;

    always_ff @(posedge clk) begin
      right_e4_q <= right_e3_q;
    end

    // verilator lint_off UNUSEDSIGNAL
    // Bits below t only carry into m.
    logic [SUM_W-1:0] lane_shifted;
    // verilator lint_on UNUSEDSIGNAL
    logic [SUM_W-1:0] high_mask;

    assign lane_shifted = lane_sum >> right_e4_q;
    assign high_mask    = {SUM_W{1'b1}} << (M_W16 + 32'(right_e4_q));

    // m and its overflow, clamped in front of the square
    always_ff @(posedge clk) begin
      lane_m_e5_q[k]    <= lane_shifted[M_W16-1:0] ^ {M_W16{up_e4_q}};
      lane_over_e5_q[k] <= |((lane_sum ^ {SUM_W{up_e4_q}}) & high_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Mode and slice alongside
  // ---------------------------------------------------------------------------
  logic [SLICE_W-1:0] slice_e3_q;
  logic [SLICE_W-1:0] slice_e4_q;
  logic [SLICE_W-1:0] slice_e5_q;
  logic [SLICE_W-1:0] slice_e6_q;
  logic [ BITS_W-1:0] bits_e3_q;
  logic [ BITS_W-1:0] bits_e4_q;
  logic [ BITS_W-1:0] bits_e5_q;
  logic [ BITS_W-1:0] bits_e6_q;
  logic               zf_e3_q;
  logic               zf_e4_q;
  logic               zf_e5_q;
  logic               zf_e6_q;
  logic               odd_e3_q;
  logic               odd_e4_q;
  logic               odd_e5_q;

  always_ff @(posedge clk) begin
    slice_e3_q <= {sign_e2_q, count_e2_q};
    slice_e4_q <= slice_e3_q;
    slice_e5_q <= slice_e4_q;
    slice_e6_q <= slice_e5_q;
    bits_e3_q  <= bits_e2_q;
    bits_e4_q  <= bits_e3_q;
    bits_e5_q  <= bits_e4_q;
    bits_e6_q  <= bits_e5_q;
    bits_e7_q  <= bits_e6_q;
    zf_e3_q    <= zf_e2_q;
    zf_e4_q    <= zf_e3_q;
    zf_e5_q    <= zf_e4_q;
    zf_e6_q    <= zf_e5_q;
    odd_e3_q   <= odd_e2_q;
    odd_e4_q   <= odd_e3_q;
    odd_e5_q   <= odd_e4_q;
  end

  // ===========================================================================
  // Cycles 5 and 6: clamp, square and key
  // ===========================================================================
  // The parent PED joins the square as ped << s, so one sum gives
  // ped + (m^2 >> s). A saturated increment saturates the key too, so the
  // key needs no saturation of its own increment.
  logic [PED_W-1:0] ped_e6_q;
  logic [SQ_W-1:0] addend_e6_q;
  logic [SQ_W-1:0] flip_addend_e6_q;
  logic valid_e6_q;
  logic [K_W-1:0] k_e6_q;
  logic bypass_e6_q;

  always_ff @(posedge clk) begin
    ped_e6_q         <= enum_e5_ped;
    addend_e6_q      <= SQ_W'(enum_e5_ped) << (SQ_SHIFT + 32'(odd_e5_q));
    flip_addend_e6_q <= zf_e5_q ? '0 : SQ_W'(enum_e5_ped) << (SQ_SHIFT + 32'(odd_e5_q));
    valid_e6_q       <= enum_e5_valid;
    k_e6_q           <= enum_e5_k;
    bypass_e6_q      <= enum_e5_bypass;
  end

  logic [LEVELS_W-1:0] levels_e6;

  assign levels_e6 = LEVELS_W'(1) << bits_e6_q;

  // Each lane takes its own copy of the odd shift, kept apart because one
  // copy would load every lane's sum.
  logic odd_copy[LANES];

  for (genvar k = 0; k < LANES; k++) begin : g_odd
    (* keep *) logic odd_e6_q;

    always_ff @(posedge clk) begin
      odd_e6_q <= odd_e5_q;
    end

    assign odd_copy[k] = odd_e6_q;
  end

  // Increments of the flip lanes and of the first child, for the penalties
  logic [BITS_MAX:0][PED_W-1:0] inc_e7_q;

  for (genvar k = 0; k < LANES; k++) begin : g_key
    logic [M_W16-1:0] clamped;
    logic [   SQ_W:0] sum;
    logic [   SQ_W:0] reduced;
    logic [PED_W-1:0] value;
    logic             ok;

    assign clamped = lane_over_e5_q[k] ? {M_W16{1'b1}} : lane_m_e5_q[k];

    // verilator lint_off UNUSEDSIGNAL
    // Only the first lane reads the square without the PED.
    logic [SQ_W-1:0] bare_square;
    // verilator lint_on UNUSEDSIGNAL

    dmd_sqr #(
        .IN_W (M_W16),
        .ADD_W(SQ_W)
    ) u_sqr (
        .clk       (clk),
        .sqr_in_m  (clamped),
        .sqr_e1_add((k == 0) ? addend_e6_q : flip_addend_e6_q),
        .sqr_e1_sq (bare_square),
        .sqr_e1_sum(sum)
    );

    assign reduced = sum >> (SQ_SHIFT + 32'(odd_copy[k]));
    assign value = (|reduced[SQ_W:PED_W]) ? PED_MAX : reduced[PED_W-1:0];
    assign ok = valid_e6_q && (7'(k) < levels_e6) && (32'(k) < 32'(k_e6_q)) && (!zf_e6_q || k == 0);

    always_ff @(posedge clk) begin
      if (bypass_e6_q) begin
        enum_out_key[k] <= (k == 0 && valid_e6_q) ? {1'b0, ped_e6_q} : KEY_NONE;
      end else begin
        enum_out_key[k] <= ok ? {1'b0, value} : KEY_NONE;
      end
    end

    if (k == 0) begin : g_first_inc
      logic [SQ_W-1:0] bare;

      assign bare = bare_square >> (SQ_SHIFT + 32'(odd_copy[k]));

      always_ff @(posedge clk) begin
        inc_e7_q[0] <= (|bare[SQ_W-1:PED_W]) ? PED_MAX : bare[PED_W-1:0];
      end
    end else if (k <= BITS_MAX) begin : g_flip_inc
      // A zero-forcing layer adds no PED to its flip lanes
      always_ff @(posedge clk) begin
        inc_e7_q[k] <= value;
      end
    end
  end

  always_ff @(posedge clk) begin
    enum_out_slice <= slice_e6_q;
  end

  assign lane_inc = inc_e7_q;

endmodule
