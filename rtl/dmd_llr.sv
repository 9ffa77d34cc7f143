// =============================================================================
// dmd_llr.sv : max-log LLRs, labels and hard decisions
// =============================================================================

module dmd_llr
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_meta_t               stage_llr_meta,
    input lattice_t                 stage_llr_lat,
    input surv_t      [    PAR-1:0] stage_llr_surv,
    input zfpen_t     [    PAR-1:0] stage_llr_pen,
    input ped_t       [    PAR-1:0] stage_llr_prior,
    input apri_pos_t  [NSS_MAX-1:0] stage_llr_pair,

    output logic     llr_out_valid,
    output llr_rec_t llr_out_rec
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int MAG_W = LLR_W - 1;
  localparam int NAT_BITS = NSS_MAX * 2 * BITS_MAX;
  localparam int SEL_J_W = $clog2(BITS_MAX);
  localparam int FIRST_SHIFT = 6;
  localparam int LAST_SHIFT = 10;

  // A difference with the prior cost removed reaches PED_MAX + 2^PCOST_W - 1
  localparam int DIFF_W = PED_W + 1;
  localparam int SUM_W = DIFF_W + 1;

  // Scale product: the difference splits into two halves of one multiply
  localparam int ROUND_SH = 24;
  localparam int DIFF_LO_W = DIFF_W / 2;
  localparam int DIFF_HI_W = DIFF_W - DIFF_LO_W;
  localparam int LO_PROD_W = DIFF_LO_W + FACTOR_W;
  localparam int HI_PROD_W = DIFF_HI_W + FACTOR_W;
  localparam int LO_KEEP_W = LO_PROD_W - DIFF_LO_W;
  localparam int FACTOR_LO_W = (FACTOR_W + 1) / 2;
  localparam int FACTOR_HI_W = FACTOR_W - FACTOR_LO_W;
  localparam int LL_W = DIFF_LO_W + FACTOR_LO_W;
  localparam int LH_W = DIFF_LO_W + FACTOR_HI_W;
  localparam int HL_W = DIFF_HI_W + FACTOR_LO_W;
  localparam int HH_W = DIFF_HI_W + FACTOR_HI_W;
  localparam int QUOT_SH = ROUND_SH - DIFF_LO_W;
  localparam int KEEP_W = QUOT_SH + MAG_W;

  localparam logic [KEEP_W:0] ROUND_HALF = (KEEP_W + 1)'(1) << (QUOT_SH - 1);
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef enum logic [1:0] {
    CLS_NONE = 2'd0,
    CLS_BOTH = 2'd1,
    CLS_CLIP = 2'd2
  } llr_class_e;

  // Selection of one output bit from the natural bits of a position
  typedef struct packed {
    logic               ok;
    logic               axis;
    logic [SEL_J_W-1:0] j;
  } out_sel_t;

  typedef struct packed {
    slot_meta_t                                  meta;
    llr_class_e [NSS_MAX-1:0][1:0][BITS_MAX-1:0] cls;
    llr_bits_t                                   neg;
    llr_bits_t                                   hard;
    logic [COUNT_W-1:0]                          clip_count;
    out_sel_t [NSS_MAX-1:0][LABEL_BITS-1:0]      sel;
    logic [NSS_MAX-1:0][NSS_MAX-1:0]             match;
  } side_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Count per axis first, then add the axis counts
  function automatic logic [COUNT_W-1:0] popcount(logic [NAT_BITS-1:0] flags);
    logic [COUNT_W-1:0] group [2*NSS_MAX];
    logic [COUNT_W-1:0] count;
    for (int g = 0; g < 2 * NSS_MAX; g++) begin
      group[g] = '0;
      for (int j = 0; j < BITS_MAX; j++) begin
        group[g] = group[g] + COUNT_W'(flags[g*BITS_MAX+j]);
      end
    end
    count = '0;
    for (int g = 0; g < 2 * NSS_MAX; g++) begin
      count = count + group[g];
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stages 1 to 5: totals and minimum search
  // ---------------------------------------------------------------------------
  logic                        min_valid;
  logic     [NSS_MAX-1:0][1:0] min_lane_valid;
  llr_min_t                    min_result;

  dmd_llr_min u_min (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_llr_meta (stage_llr_meta),
      .stage_llr_lat  (stage_llr_lat),
      .stage_llr_surv (stage_llr_surv),
      .stage_llr_pen  (stage_llr_pen),
      .stage_llr_prior(stage_llr_prior),
      .stage_llr_pair (stage_llr_pair),
      .min_valid      (min_valid),
      .min_lane_valid (min_lane_valid),
      .min_result     (min_result)
  );

  // ---------------------------------------------------------------------------
  // Valids of stages 6 to 10
  // ---------------------------------------------------------------------------
  logic [LAST_SHIFT:FIRST_SHIFT] scale_valid_q;
  // The products of each position and axis load on valid copies of their own,
  // so one flop enables under a thousand flops. Synthesis would merge the
  // copies, so they are kept.
  (* keep *)
  logic [NSS_MAX-1:0][1:0] s6_lane_valid_q;
  (* keep *)
  logic [NSS_MAX-1:0][1:0] s7_lane_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[LAST_SHIFT-1:FIRST_SHIFT], min_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_lane_valid_q <= '0;
      s7_lane_valid_q <= '0;
    end else begin
      s6_lane_valid_q <= {(2 * NSS_MAX) {min_valid}};
      s7_lane_valid_q <= {(2 * NSS_MAX) {scale_valid_q[6]}};
    end
  end

  assign llr_out_valid = scale_valid_q[LAST_SHIFT];

  // ---------------------------------------------------------------------------
  // Stage 6: differences, classes, hard decisions and output selections
  // ---------------------------------------------------------------------------
  logic       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0][  DIFF_W-1:0] s6_diff;
  llr_class_e [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0]               s6_class;
  llr_bits_t                                                             s6_neg;
  llr_bits_t                                                             s6_hard;
  llr_bits_t                                                             s6_used;
  logic       [NAT_BITS-1:0]                                             s6_clip_flags;
  out_sel_t   [ NSS_MAX-1:0][LABEL_BITS-1:0]                             s6_sel;
  logic       [ NSS_MAX-1:0][   NSS_MAX-1:0]                             s6_match;
  side_t                                                                 s6_q;
  logic       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0][  DIFF_W-1:0] s6_diff_q;
  // The factor is registered once per natural bit, so each copy feeds only
  // that bit's products
  (* keep *)
  logic       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0][FACTOR_W-1:0] s6_factor_q;

  // With EXT set, the side whose value differs from the prior's hard decision
  // pays the bit's own cost in every hypothesis, so the cost is taken off it
  // unless that side's minimum sits at the ceiling. The difference then reads
  // L1 - L0 - cost, and both signs are formed so that the positive one is
  // kept. The hard decision follows the a posteriori difference.
  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          llr_key_t                 l0;
          llr_key_t                 l1;
          apri_pair_t               pair;
          logic signed [ SUM_W-1:0] cost;
          logic signed [ SUM_W-1:0] up;
          logic        [DIFF_W-1:0] down;
          logic                     post_neg;
          logic                     post_zero;
          l0   = min_result.hyp.l0[p][a_x][j];
          l1   = min_result.hyp.l1[p][a_x][j];
          pair = min_result.pair[p][a_x][j];
          cost = '0;
          if (min_result.meta.lmode.ext) begin
            if (pair.h && (l0[PED_W-1:0] != PED_MAX)) begin
              cost = -$signed({{(SUM_W - PCOST_W) {1'b0}}, pair.cost});
            end else if (!pair.h && (l1[PED_W-1:0] != PED_MAX)) begin
              cost = $signed({{(SUM_W - PCOST_W) {1'b0}}, pair.cost});
            end
          end
          up = $signed({2'b00, l1[PED_W-1:0]}) - $signed({2'b00, l0[PED_W-1:0]}) - cost;
          down = DIFF_W'($signed({2'b00, l0[PED_W-1:0]}) - $signed({2'b00, l1[PED_W-1:0]}) + cost);
          s6_diff[p][a_x][j] = up[SUM_W-1] ? down : up[DIFF_W-1:0];
          post_neg = (l1[PED_W-1:0] < l0[PED_W-1:0]);
          post_zero = (l1[PED_W-1:0] == l0[PED_W-1:0]);
          s6_used[p][a_x][j] = (p >= NSS_MAX - int'(min_result.meta.dmode.nss)) &&
              (j < int'(axis_bits(min_result.lat.mods[p])));
          if (!s6_used[p][a_x][j]) begin
            s6_class[p][a_x][j] = CLS_NONE;
            s6_neg[p][a_x][j]   = 1'b0;
            s6_hard[p][a_x][j]  = 1'b0;
          end else if (l0[PED_W]) begin
            s6_class[p][a_x][j] = CLS_CLIP;
            s6_neg[p][a_x][j]   = 1'b1;
            s6_hard[p][a_x][j]  = min_result.best[p][a_x][j];
          end else if (l1[PED_W]) begin
            s6_class[p][a_x][j] = CLS_CLIP;
            s6_neg[p][a_x][j]   = 1'b0;
            s6_hard[p][a_x][j]  = min_result.best[p][a_x][j];
          end else begin
            s6_class[p][a_x][j] = CLS_BOTH;
            s6_neg[p][a_x][j]   = up[SUM_W-1];
            s6_hard[p][a_x][j]  = post_zero ? min_result.best[p][a_x][j] : post_neg;
          end
          s6_clip_flags[(p*2+a_x)*BITS_MAX+j] = (s6_class[p][a_x][j] == CLS_CLIP);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      int unsigned bits;
      bits = axis_bits(min_result.lat.mods[p]);
      for (int k = 0; k < LABEL_BITS; k++) begin
        int unsigned source;
        source = int'(min_result.meta.lmode.label_map[k]);
        s6_sel[p][k].ok = (source < 2 * bits);
        s6_sel[p][k].axis = (source >= bits);
        s6_sel[p][k].j = SEL_J_W'((source >= bits) ? source - bits : source);
      end
      for (int s = 0; s < NSS_MAX; s++) begin
        s6_match[s][p] = (int'(min_result.lat.perm[p]) == s) &&
            (s < int'(min_result.meta.dmode.nss));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (min_valid) begin
      s6_q.meta <= min_result.meta;
      s6_q.cls <= s6_class;
      s6_q.neg <= s6_neg;
      s6_q.hard <= s6_hard;
      s6_q.clip_count <= popcount(s6_clip_flags);
      s6_q.sel <= s6_sel;
      s6_q.match <= s6_match;
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (min_lane_valid[p][a_x]) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            s6_diff_q[p][a_x][j]   <= s6_diff[p][a_x][j];
            s6_factor_q[p][a_x][j] <= min_result.meta.lmode.llr_factor;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: quarter products of the scale
  // ---------------------------------------------------------------------------
  // Each half of the difference meets each half of the factor
  typedef struct packed {
    logic [LL_W-1:0] lo_lo;
    logic [LH_W-1:0] lo_hi;
    logic [HL_W-1:0] hi_lo;
    logic [HH_W-1:0] hi_hi;
  } quarter_t;

  quarter_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] s7_quarter;
  side_t                                     s7_q;
  quarter_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] s7_quarter_q;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          logic [  DIFF_LO_W-1:0] diff_lo;
          logic [  DIFF_HI_W-1:0] diff_hi;
          logic [FACTOR_LO_W-1:0] factor_lo;
          logic [FACTOR_HI_W-1:0] factor_hi;
          diff_lo = s6_diff_q[p][a_x][j][DIFF_LO_W-1:0];
          diff_hi = s6_diff_q[p][a_x][j][DIFF_W-1:DIFF_LO_W];
          factor_lo = s6_factor_q[p][a_x][j][FACTOR_LO_W-1:0];
          factor_hi = s6_factor_q[p][a_x][j][FACTOR_W-1:FACTOR_LO_W];
          s7_quarter[p][a_x][j].lo_lo = LL_W'(diff_lo) * LL_W'(factor_lo);
          s7_quarter[p][a_x][j].lo_hi = LH_W'(diff_lo) * LH_W'(factor_hi);
          s7_quarter[p][a_x][j].hi_lo = HL_W'(diff_hi) * HL_W'(factor_lo);
          s7_quarter[p][a_x][j].hi_hi = HH_W'(diff_hi) * HH_W'(factor_hi);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[6]) begin
      s7_q <= s6_q;
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (s6_lane_valid_q[p][a_x]) begin
          s7_quarter_q[p][a_x] <= s7_quarter[p][a_x];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: half products of the scale
  // ---------------------------------------------------------------------------
  // The low product's bits below the high half's weight never carry, so they
  // are dropped here
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][LO_KEEP_W-1:0] s8_lo;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][HI_PROD_W-1:0] s8_hi;
  side_t                                                 s8_q;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][LO_KEEP_W-1:0] s8_lo_q;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][HI_PROD_W-1:0] s8_hi_q;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          logic     [LO_PROD_W-1:0] lo;
          /* verilator lint_on UNUSEDSIGNAL */
          quarter_t                 quarter;
          quarter = s7_quarter_q[p][a_x][j];
          lo = LO_PROD_W'(quarter.lo_lo) + (LO_PROD_W'(quarter.lo_hi) << FACTOR_LO_W);
          s8_lo[p][a_x][j] = lo[LO_PROD_W-1:DIFF_LO_W];
          s8_hi[p][a_x][j] = HI_PROD_W'(quarter.hi_lo) + (HI_PROD_W'(quarter.hi_hi) << FACTOR_LO_W);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[7]) begin
      s8_q <= s7_q;
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (s7_lane_valid_q[p][a_x]) begin
          s8_lo_q[p][a_x] <= s8_lo[p][a_x];
          s8_hi_q[p][a_x] <= s8_hi[p][a_x];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: rounding, saturation and clipping
  // ---------------------------------------------------------------------------
  // Product bits at or above the saturation weight only raise a flag
  logic      [   NSS_MAX-1:0][           1:0][BITS_MAX-1:0][MAG_W-1:0] s9_mag;
  logic      [  NAT_BITS-1:0]                                          s9_sat_flags;
  logic      [     MAG_W-1:0]                                          s9_clip_mag;
  vtag_t                                                               s9_tag_q;
  logic      [LABEL_BITS-1:0]                                          s9_inv_q;
  llr_bits_t                                                           s9_neg_q;
  llr_bits_t                                                           s9_hard_q;
  logic      [   COUNT_W-1:0]                                          s9_clip_count_q;
  out_sel_t  [   NSS_MAX-1:0][LABEL_BITS-1:0]                          s9_sel_q;
  logic      [   NSS_MAX-1:0][   NSS_MAX-1:0]                          s9_match_q;
  logic      [   NSS_MAX-1:0][           1:0][BITS_MAX-1:0][MAG_W-1:0] s9_mag_q;
  logic      [  NAT_BITS-1:0]                                          s9_sat_flags_q;

  if (MAG_W >= CLIP_W) begin : g_clip_fits
    assign s9_clip_mag = MAG_W'(s8_q.meta.lmode.clip);
  end else begin : g_clip_limit
    assign s9_clip_mag = (s8_q.meta.lmode.clip > CLIP_W'(MAG_MAX)) ? MAG_MAX :
        MAG_W'(s8_q.meta.lmode.clip);
  end

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          logic [LO_KEEP_W-1:0] lo;
          logic [HI_PROD_W-1:0] hi;
          logic [     KEEP_W:0] sum;
          logic                 over;
          logic                 saturated;
          lo = s8_lo_q[p][a_x][j];
          hi = s8_hi_q[p][a_x][j];
          over = (lo[LO_KEEP_W-1:KEEP_W] != '0) || (hi[HI_PROD_W-1:KEEP_W] != '0);
          sum = {1'b0, hi[KEEP_W-1:0]} + {1'b0, lo[KEEP_W-1:0]} + ROUND_HALF;
          saturated = over || sum[KEEP_W];
          s9_sat_flags[(p*2+a_x)*BITS_MAX+j] = saturated && (s8_q.cls[p][a_x][j] == CLS_BOTH);
          case (s8_q.cls[p][a_x][j])
            CLS_BOTH: s9_mag[p][a_x][j] = saturated ? MAG_MAX : sum[KEEP_W-1-:MAG_W];
            CLS_CLIP: s9_mag[p][a_x][j] = s9_clip_mag;
            default:  s9_mag[p][a_x][j] = '0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[8]) begin
      s9_tag_q        <= s8_q.meta.tag;
      s9_inv_q        <= s8_q.meta.lmode.label_inv;
      s9_neg_q        <= s8_q.neg;
      s9_hard_q       <= s8_q.hard;
      s9_clip_count_q <= s8_q.clip_count;
      s9_sel_q        <= s8_q.sel;
      s9_match_q      <= s8_q.match;
      s9_mag_q        <= s9_mag;
      s9_sat_flags_q  <= s9_sat_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 10: label map, inversion and stream order
  // ---------------------------------------------------------------------------
  rec_data_t s10_data;
  logic      s10_ok;

  // Bits padded to the range of the select. The spare entries repeat the
  // last ones, so the select needs no gate for them.
  localparam int SEL_J_N = 2 ** SEL_J_W;
  localparam int SEL_J_SPARE = SEL_J_N - BITS_MAX;

  logic [NSS_MAX-1:0][1:0][SEL_J_N-1:0][MAG_W-1:0] s9_mag_pad;
  logic [NSS_MAX-1:0][1:0][SEL_J_N-1:0]            s9_neg_pad;
  logic [NSS_MAX-1:0][1:0][SEL_J_N-1:0]            s9_hard_pad;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        s9_mag_pad[p][a_x][BITS_MAX-1:0]  = s9_mag_q[p][a_x];
        s9_neg_pad[p][a_x][BITS_MAX-1:0]  = s9_neg_q[p][a_x];
        s9_hard_pad[p][a_x][BITS_MAX-1:0] = s9_hard_q[p][a_x];
        for (int j = BITS_MAX; j < SEL_J_N; j++) begin
          s9_mag_pad[p][a_x][j]  = s9_mag_q[p][a_x][j-SEL_J_SPARE];
          s9_neg_pad[p][a_x][j]  = s9_neg_q[p][a_x][j-SEL_J_SPARE];
          s9_hard_pad[p][a_x][j] = s9_hard_q[p][a_x][j-SEL_J_SPARE];
        end
      end
    end
  end

  assign s10_ok = (s9_tag_q.status == ST_OK);

  always_comb begin
    s10_data = '0;
    for (int s = 0; s < NSS_MAX; s++) begin
      for (int k = 0; k < LABEL_BITS; k++) begin
        logic             present;
        logic [MAG_W-1:0] mag;
        logic             neg;
        logic             hard;
        present = 1'b0;
        mag = '0;
        neg = 1'b0;
        hard = 1'b0;
        for (int p = 0; p < NSS_MAX; p++) begin
          out_sel_t sel;
          sel = s9_sel_q[p][k];
          if (s9_match_q[s][p] && sel.ok) begin
            present = 1'b1;
            mag     = mag | s9_mag_pad[p][sel.axis][sel.j];
            neg     = neg | s9_neg_pad[p][sel.axis][sel.j];
            hard    = hard | s9_hard_pad[p][sel.axis][sel.j];
          end
        end
        if (present && s10_ok) begin
          neg = neg ^ s9_inv_q[k];
          s10_data.llr[s][k] = neg ? -LLR_W'(mag) : LLR_W'(mag);
          s10_data.hard[s][k] = hard ^ s9_inv_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[9]) begin
      llr_out_rec.tag        <= s9_tag_q;
      llr_out_rec.data       <= s10_data;
      llr_out_rec.sat_count  <= s10_ok ? popcount(s9_sat_flags_q) : '0;
      llr_out_rec.clip_count <= s10_ok ? s9_clip_count_q : '0;
    end
  end

endmodule
