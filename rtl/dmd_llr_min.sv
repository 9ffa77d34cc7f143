// =============================================================================
// dmd_llr_min.sv : LLR minimum search over the candidate list
// =============================================================================

module dmd_llr_min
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

    output logic     min_valid,
    output llr_min_t min_result
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int LEVELS = $clog2(PAR);
  localparam int CAND_POW = 1 << LEVELS;
  localparam int EARLY_LEVELS = (LEVELS < 2) ? LEVELS : 2;
  localparam int EARLY_OUT = CAND_POW >> EARLY_LEVELS;
  localparam int GROUP = 1 << EARLY_LEVELS;
  localparam int NAT_BITS = NSS_MAX * 2 * BITS_MAX;
  localparam int LAST_SHIFT = 3;

  localparam llr_key_t KEY_NONE = '1;

  typedef struct packed {
    llr_key_t  key;
    llr_bits_t bits;
  } best_t;

  // Flipped sum of one natural bit: the saturation flag and the low bits of
  // the sum. The key's top bit is the same for every bit of a layer, so it is
  // held once per layer.
  typedef struct packed {
    logic             sat;
    logic [PED_W-1:0] sum;
  } flip_t;

  typedef flip_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] nat_flips_t;
  typedef logic [NSS_MAX-1:0][1:0] nat_layers_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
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

  function automatic llr_hyp_t hyp_min(llr_hyp_t a, llr_hyp_t b);
    llr_hyp_t result;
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

  // ---------------------------------------------------------------------------
  // Valid of stages 1 to 3
  // ---------------------------------------------------------------------------
  logic [LAST_SHIFT:1] search_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= '0;
    end else begin
      search_valid_q <= {search_valid_q[LAST_SHIFT-1:1], stage_llr_meta.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: labels and flipped sums of every candidate
  // ---------------------------------------------------------------------------
  nat_layers_t s1_zf_layer;
  llr_key_t    s1_own      [CAND_POW];
  llr_bits_t   s1_label    [CAND_POW];
  nat_layers_t s1_none     [CAND_POW];
  nat_flips_t  s1_flip     [CAND_POW];
  slot_meta_t  s1_meta_q;
  llr_lat_t    s1_lat_q;
  nat_layers_t s1_none_q   [CAND_POW];
  nat_flips_t  s1_flip_q   [CAND_POW];
  // Every position reads its own copy of a candidate's PED, and the two
  // hypotheses read separate copies of the labels, because each would
  // otherwise load dozens of selects. The copies are kept so that synthesis
  // does not join them again.
  (* keep *)
  llr_key_t    s1_own_q    [CAND_POW] [NSS_MAX];
  (* keep *)
  llr_bits_t   s1_label_q  [CAND_POW] [      2];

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
      s1_none[c]  = '1;
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            s1_flip[c][p][a_x][j].sat = 1'b1;
            s1_flip[c][p][a_x][j].sum = '0;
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
          s1_none[c][p][a_x] = !offer;
          for (int j = 0; j < BITS_MAX; j++) begin
            logic [PED_W:0] total;
            total = {1'b0, stage_llr_surv[c].ped} + {1'b0, PED_W'(stage_llr_pen[c][p][a_x][j])};
            s1_flip[c][p][a_x][j].sat = total[PED_W] || !offer;
            s1_flip[c][p][a_x][j].sum = total[PED_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_llr_meta.valid) begin
      s1_meta_q     <= stage_llr_meta;
      s1_lat_q.perm <= stage_llr_lat.perm;
      s1_lat_q.mods <= stage_llr_lat.mods;
      s1_none_q     <= s1_none;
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
  llr_hyp_t   s2_hyp    [ CAND_POW];
  best_t      s2_best   [ CAND_POW];
  llr_hyp_t   s2_group  [EARLY_OUT];
  slot_meta_t s2_meta_q;
  llr_lat_t   s2_lat_q;
  llr_hyp_t   s2_hyp_q  [EARLY_OUT];
  best_t      s2_best_q [EARLY_OUT];

  // A candidate offers its own PED to the value of its label bit and its
  // flipped sum to the other value
  always_comb begin
    for (int c = 0; c < CAND_POW; c++) begin
      s2_best[c].key  = s1_own_q[c][0];
      s2_best[c].bits = s1_label_q[c][0];
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            flip_t    flip;
            llr_key_t flip_key;
            flip = s1_flip_q[c][p][a_x][j];
            flip_key = {s1_none_q[c][p][a_x], flip.sum | {PED_W{flip.sat}}};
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
            llr_key_t             keys0[GROUP];
            llr_key_t             keys1[GROUP];
            logic     [GROUP-1:0] win0;
            logic     [GROUP-1:0] win1;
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

  always_ff @(posedge clk) begin
    if (search_valid_q[1]) begin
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
  llr_hyp_t   slot_hyp  [EARLY_OUT];
  best_t      slot_best [EARLY_OUT];
  slot_meta_t s3_meta_q;
  llr_lat_t   s3_lat_q;
  llr_hyp_t   s3_hyp_q;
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

  always_ff @(posedge clk) begin
    if (search_valid_q[2]) begin
      s3_meta_q <= s2_meta_q;
      s3_lat_q  <= s2_lat_q;
      s3_hyp_q  <= slot_hyp[0];
      s3_best_q <= slot_best[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: slot merge
  // ---------------------------------------------------------------------------
  logic      s4_second;
  logic      s4_merge_valid;
  llr_hyp_t  s4_partner_hyp;
  best_t     s4_partner_best;
  llr_bits_t s4_best_bits;

  // The first slot of a two-slot vector waits in the stage 3 registers while
  // its second slot takes the last level, so both meet here
  assign s4_second = (SLOTS_MAX > 1) && search_valid_q[2] && s2_meta_q.second;
  assign s4_merge_valid = (search_valid_q[3] && !s3_meta_q.two_slot) || s4_second;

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
      min_valid <= 1'b0;
    end else begin
      min_valid <= s4_merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_merge_valid) begin
      min_result.meta <= s3_meta_q;
      min_result.lat  <= s3_lat_q;
      min_result.hyp  <= hyp_min(s3_hyp_q, s4_partner_hyp);
      min_result.best <= s4_best_bits;
    end
  end

endmodule
