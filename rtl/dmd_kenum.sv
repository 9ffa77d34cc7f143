// =============================================================================
// dmd_kenum.sv : exact slice and lane increments of one parent axis
// =============================================================================

module dmd_kenum
  import dmd_pkg::*;
#(
    parameter int NODD   = 32,
    parameter int MUL_W  = RO_W + 6,
    parameter int LANES  = (K_MAX > BITS_MAX + 1) ? K_MAX : BITS_MAX + 1,
    parameter int NSTEP  = 17,
    parameter int STEP_W = RD_W + 18
) (
    input logic clk,

    // Father term and slot mode
    input logic [ C_W-1:0] enum_e0_c,
    input logic [     2:0] enum_e0_bits,
    input logic [SH_W-1:0] enum_e0_shift,
    input logic            enum_e0_zf,

    // Shared multiples of the diagonal
    input logic [      6:0][ MUL_W-1:0] enum_e0_thr,
    input logic [ NODD-1:0][ MUL_W-1:0] enum_e1_mult,
    input logic [NSTEP-1:0][STEP_W-1:0] enum_e2_step,

    // Parent
    input logic             enum_e4_valid,
    input logic [  K_W-1:0] enum_e4_k,
    input logic [PED_W-1:0] enum_e4_ped,
    input logic             enum_e4_bypass,

    // Child keys in Schnorr-Euchner order, penalties and the slice
    output logic [   LANES-1:0][KEY_W-1:0] enum_out_key,
    output logic [BITS_MAX-1:0][PED_W-1:0] enum_out_pen,
    output logic [         6:0]            enum_out_slice
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // A lane sum holds |e| shifted left by 13 - t, so m always sits at bits
  // 28:13. PED shifts reach 27, so t never exceeds 13.
  localparam int T_MAX = 13;
  localparam int LEFT_W = $clog2(T_MAX + 1);
  localparam int FOLD_W = C_W - 1;
  localparam int SUM_W = STEP_W + 1;
  localparam int M_W16 = 16;
  localparam int SQ_W = 2 * M_W16;
  localparam int SQ_SHIFT = 12;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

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
      for (int p = (lane + 1) / 2; p <= lane; p++) mask[p] = 1'b1;
    end
    if (lane == 1) mask[0] = 1'b1;
    if (lane >= 2 && lane <= BITS_MAX) begin
      for (int p = 1; p <= (1 << (BITS_MAX - lane)); p++) mask[p] = 1'b1;
    end
    return mask;
  endfunction

  // Number of ones in a monotone hit vector
  function automatic logic [2:0] thermometer_count(input logic [6:0] hit);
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
  logic [   C_W-1:0] magnitude;
  logic [       6:0] levels_e0;
  logic [       6:0] coarse_hit;
  logic [       2:0] coarse;

  // The fold of a negative c is -c - 1, which slices like c and mirrors it
  assign folded    = enum_e0_c[C_W-1] ? ~enum_e0_c[FOLD_W-1:0] : enum_e0_c[FOLD_W-1:0];
  assign magnitude = enum_e0_c[C_W-1] ? -enum_e0_c : enum_e0_c;
  assign levels_e0 = 7'd1 << enum_e0_bits;

  always_comb begin
    for (int i = 0; i < 7; i++) begin
      coarse_hit[i] = (MUL_W'(folded) >= enum_e0_thr[i]) && (7'(8 * (i + 1)) < levels_e0);
    end
  end

  // The hits are monotone, so their count is read from the edge
  assign coarse = thermometer_count(coarse_hit);

  logic [FOLD_W-1:0] folded_e1_q;
  logic [   C_W-1:0] magnitude_e1_q;
  logic              sign_e1_q;
  logic [       2:0] bits_e1_q;
  logic              zf_e1_q;
  logic              odd_e1_q;
  logic [LEFT_W-1:0] scale_e1_q;

  always_ff @(posedge clk) begin
    folded_e1_q    <= folded;
    magnitude_e1_q <= magnitude;
    sign_e1_q      <= enum_e0_c[C_W-1];
    bits_e1_q      <= enum_e0_bits;
    zf_e1_q        <= enum_e0_zf;
    odd_e1_q       <= enum_e0_shift[0];
    scale_e1_q     <= LEFT_W'(T_MAX) - LEFT_W'(enum_e0_shift >> 1);
  end

  // ===========================================================================
  // Cycle 1: second slice step
  // ===========================================================================
  logic [6:0] fine_hit;
  logic [2:0] fine;
  logic [MUL_W-1:0] fine_thr[7];

  // Each threshold's 8-to-1 select takes its own copy of the coarse count,
  // kept apart because one copy would load 210 select bits.
  logic [2:0] coarse_copy[8];

  for (genvar l = 0; l < 8; l++) begin : g_coarse
    (* keep *) logic [2:0] coarse_e1_q;

    always_ff @(posedge clk) coarse_e1_q <= coarse;

    assign coarse_copy[l] = coarse_e1_q;
  end

  always_comb begin
    for (int l = 0; l < 7; l++) begin
      fine_thr[l] = '0;
      for (int h = 0; h < 8; h++) begin
        if (coarse_copy[l] == 3'(h))
          fine_thr[l] = MUL_W'(odd_multiple(enum_e1_mult, 8 * h + l + 1));
      end
    end
  end

  logic [6:0] levels_e1;

  assign levels_e1 = 7'd1 << bits_e1_q;

  always_comb begin
    for (int l = 0; l < 7; l++) begin
      fine_hit[l] = (MUL_W'(folded_e1_q) >= fine_thr[l]) && (7'(l + 1) < levels_e1 || levels_e1 > 7'd8);
    end
  end

  assign fine = thermometer_count(fine_hit);

  // The first child is 2 floor(n/2) + 1, whose multiple is one of the odd
  // thresholds of the second step. That multiple never exceeds |c| + r, so
  // its top bits are dropped.
  logic [      3:0] first_select;
  // verilator lint_off UNUSEDSIGNAL
  logic [MUL_W-1:0] first_multiple;
  // verilator lint_on UNUSEDSIGNAL

  assign first_select = {
    fine_hit[5], fine_hit[3] & ~fine_hit[5], fine_hit[1] & ~fine_hit[3], ~fine_hit[1]
  };

  always_comb begin
    first_multiple = '0;
    for (int i = 0; i < 4; i++) begin
      if (first_select[i]) first_multiple = first_multiple | fine_thr[2*i];
    end
  end

  logic [      5:0] count_e2_q;
  logic [SUM_W-1:0] first_e2_q;
  logic [SUM_W-1:0] magnitude_e2_q;
  logic             sign_e2_q;
  logic [      2:0] bits_e2_q;
  logic             zf_e2_q;
  logic             odd_e2_q;

  always_ff @(posedge clk) begin
    count_e2_q     <= {coarse_copy[7], fine};
    first_e2_q     <= SUM_W'(first_multiple[C_W-1:0]) << scale_e1_q;
    magnitude_e2_q <= SUM_W'(magnitude_e1_q) << scale_e1_q;
    sign_e2_q      <= sign_e1_q;
    bits_e2_q      <= bits_e1_q;
    zf_e2_q        <= zf_e1_q;
    odd_e2_q       <= odd_e1_q;
  end

  // ===========================================================================
  // Cycle 2: distance of the first child, lane steps
  // ===========================================================================
  logic signed [SUM_W-1:0] distance_e3_q;
  logic signed [SUM_W-1:0] negated_e3_q;
  logic signed [SUM_W-1:0] magnitude_e3_q;

  always_ff @(posedge clk) begin
    distance_e3_q  <= $signed(magnitude_e2_q) - $signed(first_e2_q);
    negated_e3_q   <= $signed(first_e2_q) - $signed(magnitude_e2_q);
    magnitude_e3_q <= magnitude_e2_q;
  end

  // Flip steps of label bits 1 and up
  logic [BITS_MAX-1:1]            flip_up;
  logic [BITS_MAX-1:1][      4:0] flip_step;
  logic [  BITS_MAX:0][PED_W-1:0] lane_inc;
  logic [         2:0]            bits_e6_q;

  dmd_zfl u_zfl (
      .clk         (clk),
      .zfl_in_bits (bits_e2_q),
      .zfl_in_half (count_e2_q[5:1]),
      .zfl_out_up  (flip_up),
      .zfl_out_step(flip_step),
      .zfl_inc_bits(bits_e6_q),
      .zfl_in_inc  (lane_inc),
      .zfl_out_pen (enum_out_pen)
  );

  // Levels above the first child in the mirrored axis
  logic [4:0] above;

  assign above = ~count_e2_q[5:1] & 5'((6'd1 << (bits_e2_q - 3'd1)) - 6'd1);

  // ===========================================================================
  // Cycles 2 and 3: lane distances
  // ===========================================================================
  logic [LANES-1:0][M_W16-1:0] lane_m_e4_q;
  logic [LANES-1:0]            lane_over_e4_q;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    localparam logic [NSTEP-1:0] ALLOWED = allowed_steps(k);

    // verilator lint_off UNUSEDSIGNAL
    // Bits below m only carry into it, and a valid lane's sum is never negative.
    logic signed [SUM_W-1:0] lane_sum;
    // verilator lint_on UNUSEDSIGNAL

    if (k == 0) begin : g_first
      // Lane 0 is the first child itself, on whichever side c lies
      assign lane_sum = distance_e3_q[SUM_W-1] ? negated_e3_q : distance_e3_q;
    end else begin : g_other
      logic [4:0] step;
      logic       up;
      logic       use_magnitude;
      logic [4:0] flip_lane_step;
      logic       flip_lane_up;

      // Lane 1 flips the sign bit through r and |c|, lanes 2 up the others
      if (k >= 2 && k <= BITS_MAX) begin : g_flip
        assign flip_lane_step = flip_step[k-1];
        assign flip_lane_up   = flip_up[k-1];
      end else begin : g_no_flip
        assign flip_lane_step = '0;
        assign flip_lane_up   = 1'b0;
      end

      // Step and side of the lane's level
      always_comb begin
        logic [4:0] outer;
        outer         = 5'((k + 1) / 2);
        use_magnitude = 1'b0;
        if (above >= outer) begin
          step = outer;
          up   = (k % 2 == 1) == count_e2_q[0];
        end else begin
          step = 5'(k) - above;
          up   = 1'b0;
        end
        if (zf_e2_q) begin
          step          = flip_lane_step;
          up            = flip_lane_up;
          use_magnitude = k == 1;
        end
      end

      // A level above c is 2 p r - delta away, one below it delta + 2 p r
      logic        [STEP_W-1:0] step_value;
      logic        [STEP_W-1:0] step_e3_q;
      logic                     up_e3_q;
      logic                     magnitude_sel_e3_q;
      logic signed [ SUM_W-1:0] operand;

      always_comb begin
        step_value = '0;
        for (int p = 0; p < NSTEP; p++) begin
          if (ALLOWED[p] && step == 5'(p)) step_value = step_value | enum_e2_step[p];
        end
      end

      always_ff @(posedge clk) begin
        step_e3_q          <= step_value;
        up_e3_q            <= up;
        magnitude_sel_e3_q <= use_magnitude;
      end

      always_comb begin
        if (magnitude_sel_e3_q) operand = magnitude_e3_q;
        else if (up_e3_q) operand = negated_e3_q;
        else operand = distance_e3_q;
      end

      assign lane_sum = $signed({1'b0, step_e3_q}) + operand;
    end

    // m and its overflow, clamped in front of the square
    always_ff @(posedge clk) begin
      lane_m_e4_q[k]    <= lane_sum[T_MAX+M_W16-1:T_MAX];
      lane_over_e4_q[k] <= |lane_sum[SUM_W-2:T_MAX+M_W16];
    end
  end

  // ---------------------------------------------------------------------------
  // Mode and slice alongside
  // ---------------------------------------------------------------------------
  logic [6:0] slice_e3_q;
  logic [6:0] slice_e4_q;
  logic [6:0] slice_e5_q;
  logic [2:0] bits_e3_q;
  logic [2:0] bits_e4_q;
  logic [2:0] bits_e5_q;
  logic       zf_e3_q;
  logic       zf_e4_q;
  logic       zf_e5_q;
  logic       odd_e3_q;
  logic       odd_e4_q;

  always_ff @(posedge clk) begin
    slice_e3_q <= {sign_e2_q, count_e2_q};
    slice_e4_q <= slice_e3_q;
    slice_e5_q <= slice_e4_q;
    bits_e3_q  <= bits_e2_q;
    bits_e4_q  <= bits_e3_q;
    bits_e5_q  <= bits_e4_q;
    bits_e6_q  <= bits_e5_q;
    zf_e3_q    <= zf_e2_q;
    zf_e4_q    <= zf_e3_q;
    zf_e5_q    <= zf_e4_q;
    odd_e3_q   <= odd_e2_q;
    odd_e4_q   <= odd_e3_q;
  end

  // ===========================================================================
  // Cycles 4 and 5: clamp, square and key
  // ===========================================================================
  // The parent PED joins the square as ped << s, so one sum gives
  // ped + (m^2 >> s). A saturated increment saturates the key too, so the
  // key needs no saturation of its own increment.
  logic [PED_W-1:0] ped_e5_q;
  logic [SQ_W-1:0] addend_e5_q;
  logic [SQ_W-1:0] flip_addend_e5_q;
  logic valid_e5_q;
  logic [K_W-1:0] k_e5_q;
  logic bypass_e5_q;

  always_ff @(posedge clk) begin
    ped_e5_q         <= enum_e4_ped;
    addend_e5_q      <= SQ_W'(enum_e4_ped) << (SQ_SHIFT + 32'(odd_e4_q));
    flip_addend_e5_q <= zf_e4_q ? '0 : SQ_W'(enum_e4_ped) << (SQ_SHIFT + 32'(odd_e4_q));
    valid_e5_q       <= enum_e4_valid;
    k_e5_q           <= enum_e4_k;
    bypass_e5_q      <= enum_e4_bypass;
  end

  logic [6:0] levels_e5;

  assign levels_e5 = 7'd1 << bits_e5_q;

  // Each lane takes its own copy of the odd shift, kept apart because one
  // copy would load every lane's sum.
  logic odd_copy[LANES];

  for (genvar k = 0; k < LANES; k++) begin : g_odd
    (* keep *) logic odd_e5_q;

    always_ff @(posedge clk) odd_e5_q <= odd_e4_q;

    assign odd_copy[k] = odd_e5_q;
  end

  // Increments of the flip lanes and of the first child, for the penalties
  logic [BITS_MAX:0][PED_W-1:0] inc_e6_q;

  for (genvar k = 0; k < LANES; k++) begin : g_key
    logic [M_W16-1:0] clamped;
    logic [   SQ_W:0] sum;
    logic [   SQ_W:0] reduced;
    logic [PED_W-1:0] value;
    logic             ok;

    assign clamped = lane_over_e4_q[k] ? {M_W16{1'b1}} : lane_m_e4_q[k];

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
        .sqr_e1_add((k == 0) ? addend_e5_q : flip_addend_e5_q),
        .sqr_e1_sq (bare_square),
        .sqr_e1_sum(sum)
    );

    assign reduced = sum >> (SQ_SHIFT + 32'(odd_copy[k]));
    assign value = (|reduced[SQ_W:PED_W]) ? PED_MAX : reduced[PED_W-1:0];
    assign ok = valid_e5_q && (7'(k) < levels_e5) && (32'(k) < 32'(k_e5_q)) && (!zf_e5_q || k == 0);

    always_ff @(posedge clk) begin
      if (bypass_e5_q) begin
        enum_out_key[k] <= (k == 0 && valid_e5_q) ? {1'b0, ped_e5_q} : KEY_NONE;
      end else begin
        enum_out_key[k] <= ok ? {1'b0, value} : KEY_NONE;
      end
    end

    if (k == 0) begin : g_first_inc
      logic [SQ_W-1:0] bare;

      assign bare = bare_square >> (SQ_SHIFT + 32'(odd_copy[k]));

      always_ff @(posedge clk) begin
        inc_e6_q[0] <= (|bare[SQ_W-1:PED_W]) ? PED_MAX : bare[PED_W-1:0];
      end
    end else if (k <= BITS_MAX) begin : g_flip_inc
      // A zero-forcing layer adds no PED to its flip lanes
      always_ff @(posedge clk) inc_e6_q[k] <= value;
    end
  end

  always_ff @(posedge clk) begin
    enum_out_slice <= slice_e5_q;
  end

  assign lane_inc = inc_e6_q;

endmodule
