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
    // verilator lint_off UNUSEDSIGNAL
    // Priors are not yet applied
    input ped_t       [    PAR-1:0] stage_llr_prior,
    input apri_pos_t  [NSS_MAX-1:0] stage_llr_pair,
    // verilator lint_on UNUSEDSIGNAL

    output logic     llr_out_valid,
    output llr_rec_t llr_out_rec
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int MAG_W = LLR_W - 1;
  localparam int COUNT_W = 6;
  localparam int NAT_BITS = NSS_MAX * 2 * BITS_MAX;
  localparam int SEL_J_W = $clog2(BITS_MAX);
  localparam int FIRST_SHIFT = 5;
  localparam int LAST_SHIFT = 9;

  // Scale product: the difference splits into two halves of one multiply
  localparam int ROUND_SH = 24;
  localparam int DIFF_LO_W = PED_W / 2;
  localparam int DIFF_HI_W = PED_W - DIFF_LO_W;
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
  // Stages 1 to 4: minimum search
  // ---------------------------------------------------------------------------
  logic     min_valid;
  llr_min_t min_result;

  dmd_llr_min u_min (
      .clk           (clk),
      .rst_n         (rst_n),
      .stage_llr_meta(stage_llr_meta),
      .stage_llr_lat (stage_llr_lat),
      .stage_llr_surv(stage_llr_surv),
      .stage_llr_pen (stage_llr_pen),
      .min_valid     (min_valid),
      .min_result    (min_result)
  );

  // ---------------------------------------------------------------------------
  // Valid of stages 5 to 9
  // ---------------------------------------------------------------------------
  logic [LAST_SHIFT:FIRST_SHIFT] scale_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[LAST_SHIFT-1:FIRST_SHIFT], min_valid};
    end
  end

  assign llr_out_valid = scale_valid_q[LAST_SHIFT];

  // ---------------------------------------------------------------------------
  // Stage 5: differences, classes and output selections
  // ---------------------------------------------------------------------------
  ped_t       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0]               s5_diff;
  llr_class_e [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0]               s5_class;
  llr_bits_t                                                             s5_neg;
  llr_bits_t                                                             s5_used;
  logic       [NAT_BITS-1:0]                                             s5_clip_flags;
  out_sel_t   [ NSS_MAX-1:0][LABEL_BITS-1:0]                             s5_sel;
  logic       [ NSS_MAX-1:0][   NSS_MAX-1:0]                             s5_match;
  side_t                                                                 s5_q;
  ped_t       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0]               s5_diff_q;
  // The factor is registered once per natural bit, so each copy feeds only
  // that bit's products. The copies are kept because synthesis would join
  // them into nets of dozens of loads, which it leaves unbuffered.
  (* keep *)
  logic       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0][FACTOR_W-1:0] s5_factor_q;

  // Both differences are formed and the positive one kept
  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          llr_key_t             l0;
          llr_key_t             l1;
          logic     [  PED_W:0] up;
          logic     [PED_W-1:0] down;
          l0 = min_result.hyp.l0[p][a_x][j];
          l1 = min_result.hyp.l1[p][a_x][j];
          up = {1'b0, l1[PED_W-1:0]} - {1'b0, l0[PED_W-1:0]};
          down = l0[PED_W-1:0] - l1[PED_W-1:0];
          s5_diff[p][a_x][j] = up[PED_W] ? down : up[PED_W-1:0];
          s5_used[p][a_x][j] = (p >= NSS_MAX - int'(min_result.meta.dmode.nss)) &&
              (j < int'(axis_bits(min_result.lat.mods[p])));
          if (!s5_used[p][a_x][j]) begin
            s5_class[p][a_x][j] = CLS_NONE;
            s5_neg[p][a_x][j]   = 1'b0;
          end else if (l0[PED_W]) begin
            s5_class[p][a_x][j] = CLS_CLIP;
            s5_neg[p][a_x][j]   = 1'b1;
          end else if (l1[PED_W]) begin
            s5_class[p][a_x][j] = CLS_CLIP;
            s5_neg[p][a_x][j]   = 1'b0;
          end else begin
            s5_class[p][a_x][j] = CLS_BOTH;
            s5_neg[p][a_x][j]   = up[PED_W];
          end
          s5_clip_flags[(p*2+a_x)*BITS_MAX+j] = (s5_class[p][a_x][j] == CLS_CLIP);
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
        s5_sel[p][k].ok = (source < 2 * bits);
        s5_sel[p][k].axis = (source >= bits);
        s5_sel[p][k].j = SEL_J_W'((source >= bits) ? source - bits : source);
      end
      for (int s = 0; s < NSS_MAX; s++) begin
        s5_match[s][p] = (int'(min_result.lat.perm[p]) == s) &&
            (s < int'(min_result.meta.dmode.nss));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (min_valid) begin
      s5_q.meta <= min_result.meta;
      s5_q.cls <= s5_class;
      s5_q.neg <= s5_neg;
      s5_q.hard <= min_result.best & s5_used;
      s5_q.clip_count <= popcount(s5_clip_flags);
      s5_q.sel <= s5_sel;
      s5_q.match <= s5_match;
      s5_diff_q <= s5_diff;
      s5_factor_q <= {NAT_BITS{min_result.meta.lmode.llr_factor}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: quarter products of the scale
  // ---------------------------------------------------------------------------
  // Each half of the difference meets each half of the factor
  typedef struct packed {
    logic [LL_W-1:0] lo_lo;
    logic [LH_W-1:0] lo_hi;
    logic [HL_W-1:0] hi_lo;
    logic [HH_W-1:0] hi_hi;
  } quarter_t;

  quarter_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] s6_quarter;
  side_t                                     s6_q;
  quarter_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] s6_quarter_q;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          logic [  DIFF_LO_W-1:0] diff_lo;
          logic [  DIFF_HI_W-1:0] diff_hi;
          logic [FACTOR_LO_W-1:0] factor_lo;
          logic [FACTOR_HI_W-1:0] factor_hi;
          diff_lo = s5_diff_q[p][a_x][j][DIFF_LO_W-1:0];
          diff_hi = s5_diff_q[p][a_x][j][PED_W-1:DIFF_LO_W];
          factor_lo = s5_factor_q[p][a_x][j][FACTOR_LO_W-1:0];
          factor_hi = s5_factor_q[p][a_x][j][FACTOR_W-1:FACTOR_LO_W];
          s6_quarter[p][a_x][j].lo_lo = LL_W'(diff_lo) * LL_W'(factor_lo);
          s6_quarter[p][a_x][j].lo_hi = LH_W'(diff_lo) * LH_W'(factor_hi);
          s6_quarter[p][a_x][j].hi_lo = HL_W'(diff_hi) * HL_W'(factor_lo);
          s6_quarter[p][a_x][j].hi_hi = HH_W'(diff_hi) * HH_W'(factor_hi);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[5]) begin
      s6_q         <= s5_q;
      s6_quarter_q <= s6_quarter;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: half products of the scale
  // ---------------------------------------------------------------------------
  // The low product's bits below the high half's weight never carry, so they
  // are dropped here
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][LO_KEEP_W-1:0] s7_lo;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][HI_PROD_W-1:0] s7_hi;
  side_t                                                 s7_q;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][LO_KEEP_W-1:0] s7_lo_q;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][HI_PROD_W-1:0] s7_hi_q;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          logic     [LO_PROD_W-1:0] lo;
          /* verilator lint_on UNUSEDSIGNAL */
          quarter_t                 quarter;
          quarter = s6_quarter_q[p][a_x][j];
          lo = LO_PROD_W'(quarter.lo_lo) + (LO_PROD_W'(quarter.lo_hi) << FACTOR_LO_W);
          s7_lo[p][a_x][j] = lo[LO_PROD_W-1:DIFF_LO_W];
          s7_hi[p][a_x][j] = HI_PROD_W'(quarter.hi_lo) + (HI_PROD_W'(quarter.hi_hi) << FACTOR_LO_W);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[6]) begin
      s7_q    <= s6_q;
      s7_lo_q <= s7_lo;
      s7_hi_q <= s7_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: rounding, saturation and clipping
  // ---------------------------------------------------------------------------
  // Product bits at or above the saturation weight only raise a flag
  logic      [   NSS_MAX-1:0][           1:0][BITS_MAX-1:0][MAG_W-1:0] s8_mag;
  logic      [  NAT_BITS-1:0]                                          s8_sat_flags;
  logic      [     MAG_W-1:0]                                          s8_clip_mag;
  vtag_t                                                               s8_tag_q;
  logic      [LABEL_BITS-1:0]                                          s8_inv_q;
  llr_bits_t                                                           s8_neg_q;
  llr_bits_t                                                           s8_hard_q;
  logic      [   COUNT_W-1:0]                                          s8_clip_count_q;
  out_sel_t  [   NSS_MAX-1:0][LABEL_BITS-1:0]                          s8_sel_q;
  logic      [   NSS_MAX-1:0][   NSS_MAX-1:0]                          s8_match_q;
  logic      [   NSS_MAX-1:0][           1:0][BITS_MAX-1:0][MAG_W-1:0] s8_mag_q;
  logic      [  NAT_BITS-1:0]                                          s8_sat_flags_q;

  if (MAG_W >= CLIP_W) begin : g_clip_fits
    assign s8_clip_mag = MAG_W'(s7_q.meta.lmode.clip);
  end else begin : g_clip_limit
    assign s8_clip_mag = (s7_q.meta.lmode.clip > CLIP_W'(MAG_MAX)) ? MAG_MAX :
        MAG_W'(s7_q.meta.lmode.clip);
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
          lo = s7_lo_q[p][a_x][j];
          hi = s7_hi_q[p][a_x][j];
          over = (lo[LO_KEEP_W-1:KEEP_W] != '0) || (hi[HI_PROD_W-1:KEEP_W] != '0);
          sum = {1'b0, hi[KEEP_W-1:0]} + {1'b0, lo[KEEP_W-1:0]} + ROUND_HALF;
          saturated = over || sum[KEEP_W];
          s8_sat_flags[(p*2+a_x)*BITS_MAX+j] = saturated && (s7_q.cls[p][a_x][j] == CLS_BOTH);
          case (s7_q.cls[p][a_x][j])
            CLS_BOTH: s8_mag[p][a_x][j] = saturated ? MAG_MAX : sum[KEEP_W-1-:MAG_W];
            CLS_CLIP: s8_mag[p][a_x][j] = s8_clip_mag;
            default:  s8_mag[p][a_x][j] = '0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[7]) begin
      s8_tag_q        <= s7_q.meta.tag;
      s8_inv_q        <= s7_q.meta.lmode.label_inv;
      s8_neg_q        <= s7_q.neg;
      s8_hard_q       <= s7_q.hard;
      s8_clip_count_q <= s7_q.clip_count;
      s8_sel_q        <= s7_q.sel;
      s8_match_q      <= s7_q.match;
      s8_mag_q        <= s8_mag;
      s8_sat_flags_q  <= s8_sat_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 9: label map, inversion and stream order
  // ---------------------------------------------------------------------------
  rec_data_t s9_data;
  logic      s9_ok;

  assign s9_ok = (s8_tag_q.status == ST_OK);

  always_comb begin
    s9_data = '0;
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
          sel = s8_sel_q[p][k];
          if (s8_match_q[s][p] && sel.ok) begin
            present = 1'b1;
            mag     = mag | s8_mag_q[p][sel.axis][sel.j];
            neg     = neg | s8_neg_q[p][sel.axis][sel.j];
            hard    = hard | s8_hard_q[p][sel.axis][sel.j];
          end
        end
        if (present && s9_ok) begin
          neg = neg ^ s8_inv_q[k];
          s9_data.llr[s][k] = neg ? -LLR_W'(mag) : LLR_W'(mag);
          s9_data.hard[s][k] = hard ^ s8_inv_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q[8]) begin
      llr_out_rec.tag        <= s8_tag_q;
      llr_out_rec.data       <= s9_data;
      llr_out_rec.sat_count  <= s9_ok ? popcount(s8_sat_flags_q) : '0;
      llr_out_rec.clip_count <= s9_ok ? s8_clip_count_q : '0;
    end
  end

endmodule
