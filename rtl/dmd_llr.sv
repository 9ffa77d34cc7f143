// =============================================================================
// dmd_llr.sv : max-log LLRs, labels and hard decisions
// =============================================================================

module dmd_llr
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_meta_t           stage_llr_meta,
    // Only the permutation and the modulations are needed after detection
    /* verilator lint_off UNUSEDSIGNAL */
    input lattice_t             stage_llr_lat,
    /* verilator lint_on UNUSEDSIGNAL */
    input surv_t      [PAR-1:0] stage_llr_surv,
    input zfpen_t     [PAR-1:0] stage_llr_pen,

    output logic     llr_out_valid,
    output llr_rec_t llr_out_rec
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int LEVELS = $clog2(PAR);
  localparam int CAND_POW = 1 << LEVELS;
  localparam int EARLY_LEVELS = (LEVELS < 2) ? LEVELS : 2;
  localparam int EARLY_OUT = CAND_POW >> EARLY_LEVELS;
  localparam int GROUP = 1 << EARLY_LEVELS;
  localparam int MAG_W = LLR_W - 1;
  localparam int COUNT_W = 6;
  localparam int NAT_BITS = NSS_MAX * 2 * BITS_MAX;
  localparam int SEL_J_W = $clog2(BITS_MAX);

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

  typedef logic [KEY_W-1:0] key_t;
  localparam key_t KEY_NONE = '1;

  // One entry per natural bit: [position][axis][label bit, MSB first]
  typedef logic [NSS_MAX-1:0][1:0][BITS_MAX-1:0] nat_bits_t;
  typedef key_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] nat_keys_t;

  typedef struct packed {
    nat_keys_t l0;
    nat_keys_t l1;
  } hyp_t;

  typedef struct packed {
    key_t      key;
    nat_bits_t bits;
  } best_t;

  // Flipped sum of one natural bit: the key's top bit, the saturation flag
  // and the low bits of the sum
  typedef struct packed {
    logic             none;
    logic             sat;
    logic [PED_W-1:0] sum;
  } flip_t;

  typedef flip_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] nat_flips_t;

  typedef enum logic [1:0] {
    CLS_NONE = 2'd0,
    CLS_BOTH = 2'd1,
    CLS_CLIP = 2'd2
  } llr_class_e;

  typedef struct packed {
    logic [NSS_MAX-1:0][1:0]       perm;
    logic [NSS_MAX-1:0][MOD_W-1:0] mods;
  } lat_part_t;

  // Selection of one output bit from the natural bits of a position
  typedef struct packed {
    logic               ok;
    logic               axis;
    logic [SEL_J_W-1:0] j;
  } out_sel_t;

  typedef struct packed {
    slot_meta_t                                  meta;
    llr_class_e [NSS_MAX-1:0][1:0][BITS_MAX-1:0] cls;
    nat_bits_t                                   neg;
    nat_bits_t                                   hard;
    logic [COUNT_W-1:0]                          clip_count;
    out_sel_t [NSS_MAX-1:0][LABEL_BITS-1:0]      sel;
    logic [NSS_MAX-1:0][NSS_MAX-1:0]             match;
  } side_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned axis_bits(logic [MOD_W-1:0] mod);
    return (mod > MOD_W'(BITS_MAX - 1)) ? BITS_MAX : int'(mod) + 1;
  endfunction

  // Gray label bits of a level in range, MSB first. With x = level >>> 1,
  // bit 0 is the inverted sign and bit j is x[B-1-j] ^ x[B-j], inverted for
  // j = 1.
  function automatic logic [BITS_MAX-1:0] gray_label(level_t level, logic [MOD_W-1:0] mod);
    logic [BITS_MAX-1:0] half;
    logic [BITS_MAX-1:0] label;
    int                  bits;
    bits     = int'(axis_bits(mod));
    half     = BITS_MAX'(level >>> 1);
    label    = '0;
    label[0] = !half[BITS_MAX-1];
    for (int j = 1; j < BITS_MAX; j++) begin
      if (j < bits) begin
        label[j] = half[bits-1-j] ^ half[bits-j] ^ (j == 1);
      end
    end
    return label;
  endfunction

  function automatic hyp_t hyp_min(hyp_t a, hyp_t b);
    hyp_t result;
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          result.l0[p][a_x][j] = (b.l0[p][a_x][j] < a.l0[p][a_x][j]) ? b.l0[p][a_x][j] :
              a.l0[p][a_x][j];
          result.l1[p][a_x][j] = (b.l1[p][a_x][j] < a.l1[p][a_x][j]) ? b.l1[p][a_x][j] :
              a.l1[p][a_x][j];
        end
      end
    end
    return result;
  endfunction

  // The left entry holds the lower rank and wins a tie
  function automatic best_t best_min(best_t a, best_t b);
    return (b.key < a.key) ? b : a;
  endfunction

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
  // Stage 1: labels and flipped sums of every candidate
  // ---------------------------------------------------------------------------
  logic       [NSS_MAX-1:0][1:0] s1_zf_layer;
  key_t                          s1_own      [CAND_POW];
  nat_bits_t                     s1_label    [CAND_POW];
  nat_flips_t                    s1_flip     [CAND_POW];
  logic                          s1_valid_q;
  slot_meta_t                    s1_meta_q;
  lat_part_t                     s1_lat_q;
  nat_flips_t                    s1_flip_q   [CAND_POW];
  // Every position reads its own copy of a candidate's PED, and the two
  // hypotheses read separate copies of the labels, because each would
  // otherwise load dozens of selects. The copies are kept so that synthesis
  // does not join them again.
  (* keep *)
  key_t                          s1_own_q    [CAND_POW] [NSS_MAX];
  (* keep *)
  nat_bits_t                     s1_label_q  [CAND_POW] [      2];

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        int layer;
        int nss;
        int m;
        layer = 2 * (NSS_MAX - 1 - p) + a_x;
        nss = int'(stage_llr_meta.dmode.nss);
        m = int'(stage_llr_meta.dmode.m);
        s1_zf_layer[p][a_x] = (layer < 2 * nss) && (layer >= 2 * nss - m);
      end
    end
  end

  // Only a zero-forcing layer offers the flipped sum, and a sum past the PED
  // range becomes the largest PED
  always_comb begin
    for (int c = 0; c < CAND_POW; c++) begin
      s1_own[c]   = KEY_NONE;
      s1_label[c] = '0;
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            s1_flip[c][p][a_x][j].none = 1'b1;
            s1_flip[c][p][a_x][j].sat  = 1'b1;
            s1_flip[c][p][a_x][j].sum  = '0;
          end
        end
      end
    end
    for (int c = 0; c < PAR; c++) begin
      s1_own[c] = stage_llr_surv[c].valid ? {1'b0, stage_llr_surv[c].ped} : KEY_NONE;
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          logic offer;
          offer = stage_llr_surv[c].valid && s1_zf_layer[p][a_x];
          s1_label[c][p][a_x] = gray_label(stage_llr_surv[c].sym[p][a_x], stage_llr_lat.mods[p]);
          for (int j = 0; j < BITS_MAX; j++) begin
            logic [PED_W:0] total;
            total = {1'b0, stage_llr_surv[c].ped} + {1'b0, stage_llr_pen[c][p][a_x][j]};
            s1_flip[c][p][a_x][j].none = !offer;
            s1_flip[c][p][a_x][j].sat = total[PED_W] || !offer;
            s1_flip[c][p][a_x][j].sum = total[PED_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= stage_llr_meta.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_llr_meta.valid) begin
      s1_meta_q     <= stage_llr_meta;
      s1_lat_q.perm <= stage_llr_lat.perm;
      s1_lat_q.mods <= stage_llr_lat.mods;
      s1_flip_q     <= s1_flip;
      for (int c = 0; c < CAND_POW; c++) begin
        s1_label_q[c][0] <= s1_label[c];
        s1_label_q[c][1] <= s1_label[c];
        for (int p = 0; p < NSS_MAX; p++) begin
          s1_own_q[c][p] <= s1_own[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: hypothesis keys, minimum of each group of candidates
  // ---------------------------------------------------------------------------
  hyp_t       s2_hyp     [ CAND_POW];
  best_t      s2_best    [ CAND_POW];
  hyp_t       s2_group   [EARLY_OUT];
  logic       s2_valid_q;
  slot_meta_t s2_meta_q;
  lat_part_t  s2_lat_q;
  hyp_t       s2_hyp_q   [EARLY_OUT];
  best_t      s2_best_q  [EARLY_OUT];

  // A candidate offers its own PED to the value of its label bit and its
  // flipped sum to the other value
  always_comb begin
    for (int c = 0; c < CAND_POW; c++) begin
      s2_best[c].key  = s1_own_q[c][0];
      s2_best[c].bits = s1_label_q[c][0];
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            flip_t flip;
            key_t  flip_key;
            flip = s1_flip_q[c][p][a_x][j];
            flip_key = {flip.none, flip.sum | {PED_W{flip.sat}}};
            s2_hyp[c].l0[p][a_x][j] = s1_label_q[c][0][p][a_x][j] ? flip_key : s1_own_q[c][p];
            s2_hyp[c].l1[p][a_x][j] = s1_label_q[c][1][p][a_x][j] ? s1_own_q[c][p] : flip_key;
          end
        end
      end
    end

    for (int level = 0; level < EARLY_LEVELS; level++) begin
      for (int i = 0; i < (CAND_POW >> (level + 1)); i++) begin
        s2_best[i] = best_min(s2_best[2*i], s2_best[2*i+1]);
      end
    end
  end

  // Every pair of a group is compared at once, and the lower index wins a
  // tie, so the group's minimum takes one compare and one select
  always_comb begin
    for (int g = 0; g < EARLY_OUT; g++) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            key_t             keys0[GROUP];
            key_t             keys1[GROUP];
            logic [GROUP-1:0] win0;
            logic [GROUP-1:0] win1;
            for (int m = 0; m < GROUP; m++) begin
              keys0[m] = s2_hyp[g*GROUP+m].l0[p][a_x][j];
              keys1[m] = s2_hyp[g*GROUP+m].l1[p][a_x][j];
            end
            win0 = '1;
            win1 = '1;
            for (int m = 0; m < GROUP; m++) begin
              for (int n = 0; n < m; n++) begin
                win0[m] = win0[m] && (keys0[m] < keys0[n]);
                win0[n] = win0[n] && !(keys0[m] < keys0[n]);
                win1[m] = win1[m] && (keys1[m] < keys1[n]);
                win1[n] = win1[n] && !(keys1[m] < keys1[n]);
              end
            end
            s2_group[g].l0[p][a_x][j] = '0;
            s2_group[g].l1[p][a_x][j] = '0;
            for (int m = 0; m < GROUP; m++) begin
              s2_group[g].l0[p][a_x][j] = s2_group[g].l0[p][a_x][j] | (keys0[m] & {KEY_W{win0[m]}});
              s2_group[g].l1[p][a_x][j] = s2_group[g].l1[p][a_x][j] | (keys1[m] & {KEY_W{win1[m]}});
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_meta_q <= s1_meta_q;
      s2_lat_q  <= s1_lat_q;
      for (int i = 0; i < EARLY_OUT; i++) begin
        s2_hyp_q[i]  <= s2_group[i];
        s2_best_q[i] <= s2_best[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: last minimum level of the slot
  // ---------------------------------------------------------------------------
  hyp_t       slot_hyp   [EARLY_OUT];
  best_t      slot_best  [EARLY_OUT];
  logic       s3_valid_q;
  slot_meta_t s3_meta_q;
  lat_part_t  s3_lat_q;
  hyp_t       s3_hyp_q;
  best_t      s3_best_q;

  always_comb begin
    slot_hyp  = s2_hyp_q;
    slot_best = s2_best_q;
    for (int width = EARLY_OUT; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        slot_hyp[i]  = hyp_min(slot_hyp[2*i], slot_hyp[2*i+1]);
        slot_best[i] = best_min(slot_best[2*i], slot_best[2*i+1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_meta_q <= s2_meta_q;
      s3_lat_q  <= s2_lat_q;
      s3_hyp_q  <= slot_hyp[0];
      s3_best_q <= slot_best[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: slot merge
  // ---------------------------------------------------------------------------
  logic       s4_second;
  logic       s4_merge_valid;
  hyp_t       s4_partner_hyp;
  best_t      s4_partner_best;
  nat_bits_t  s4_best_bits;
  logic       s4_valid_q;
  slot_meta_t s4_meta_q;
  lat_part_t  s4_lat_q;
  hyp_t       s4_hyp_q;
  nat_bits_t  s4_best_bits_q;

  // The first slot of a two-slot vector waits in the stage 3 registers while
  // its second slot takes the last level, so both meet here
  assign s4_second = (SLOTS_MAX > 1) && s2_valid_q && s2_meta_q.second;
  assign s4_merge_valid = (s3_valid_q && !s3_meta_q.two_slot) || s4_second;

  always_comb begin
    if (s4_second) begin
      s4_partner_hyp  = slot_hyp[0];
      s4_partner_best = slot_best[0];
    end else begin
      s4_partner_hyp.l0    = {NAT_BITS{KEY_NONE}};
      s4_partner_hyp.l1    = {NAT_BITS{KEY_NONE}};
      s4_partner_best.key  = KEY_NONE;
      s4_partner_best.bits = '0;
    end
    s4_best_bits = (s4_partner_best.key < s3_best_q.key) ? s4_partner_best.bits : s3_best_q.bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s4_merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_merge_valid) begin
      s4_meta_q      <= s3_meta_q;
      s4_lat_q       <= s3_lat_q;
      s4_hyp_q       <= hyp_min(s3_hyp_q, s4_partner_hyp);
      s4_best_bits_q <= s4_best_bits;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: differences, classes and output selections
  // ---------------------------------------------------------------------------
  ped_t       [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0]               s5_diff;
  llr_class_e [ NSS_MAX-1:0][           1:0][BITS_MAX-1:0]               s5_class;
  nat_bits_t                                                             s5_neg;
  nat_bits_t                                                             s5_used;
  logic       [NAT_BITS-1:0]                                             s5_clip_flags;
  out_sel_t   [ NSS_MAX-1:0][LABEL_BITS-1:0]                             s5_sel;
  logic       [ NSS_MAX-1:0][   NSS_MAX-1:0]                             s5_match;
  logic                                                                  s5_valid_q;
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
          key_t             l0;
          key_t             l1;
          logic [  PED_W:0] up;
          logic [PED_W-1:0] down;
          l0 = s4_hyp_q.l0[p][a_x][j];
          l1 = s4_hyp_q.l1[p][a_x][j];
          up = {1'b0, l1[PED_W-1:0]} - {1'b0, l0[PED_W-1:0]};
          down = l0[PED_W-1:0] - l1[PED_W-1:0];
          s5_diff[p][a_x][j] = up[PED_W] ? down : up[PED_W-1:0];
          s5_used[p][a_x][j] = (p >= NSS_MAX - int'(s4_meta_q.dmode.nss)) &&
              (j < int'(axis_bits(s4_lat_q.mods[p])));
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
      bits = axis_bits(s4_lat_q.mods[p]);
      for (int k = 0; k < LABEL_BITS; k++) begin
        int unsigned source;
        source = int'(s4_meta_q.lmode.label_map[k]);
        s5_sel[p][k].ok = (source < 2 * bits);
        s5_sel[p][k].axis = (source >= bits);
        s5_sel[p][k].j = SEL_J_W'((source >= bits) ? source - bits : source);
      end
      for (int s = 0; s < NSS_MAX; s++) begin
        s5_match[s][p] = (int'(s4_lat_q.perm[p]) == s) && (s < int'(s4_meta_q.dmode.nss));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_q.meta <= s4_meta_q;
      s5_q.cls <= s5_class;
      s5_q.neg <= s5_neg;
      s5_q.hard <= s4_best_bits_q & s5_used;
      s5_q.clip_count <= popcount(s5_clip_flags);
      s5_q.sel <= s5_sel;
      s5_q.match <= s5_match;
      s5_diff_q <= s5_diff;
      s5_factor_q <= {NAT_BITS{s4_meta_q.lmode.llr_factor}};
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
  logic                                      s6_valid_q;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid_q) begin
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
  logic                                                  s7_valid_q;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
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
  logic                                                                s8_valid_q;
  vtag_t                                                               s8_tag_q;
  logic      [LABEL_BITS-1:0]                                          s8_inv_q;
  nat_bits_t                                                           s8_neg_q;
  nat_bits_t                                                           s8_hard_q;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s7_valid_q) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_out_valid <= 1'b0;
    end else begin
      llr_out_valid <= s8_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s8_valid_q) begin
      llr_out_rec.tag        <= s8_tag_q;
      llr_out_rec.data       <= s9_data;
      llr_out_rec.sat_count  <= s9_ok ? popcount(s8_sat_flags_q) : '0;
      llr_out_rec.clip_count <= s9_ok ? s8_clip_count_q : '0;
    end
  end

endmodule
