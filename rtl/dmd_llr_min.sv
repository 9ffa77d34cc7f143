// =============================================================================
// dmd_llr_min.sv : LLR minimum search over the candidate list
// =============================================================================

module dmd_llr_min
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_meta_t               stage_llr_meta,
    // Only the permutation and the modulations are needed after detection
    /* verilator lint_off UNUSEDSIGNAL */
    input lattice_t                 stage_llr_lat,
    /* verilator lint_on UNUSEDSIGNAL */
    input surv_t      [    PAR-1:0] stage_llr_surv,
    input zfpen_t     [    PAR-1:0] stage_llr_pen,
    input ped_t       [    PAR-1:0] stage_llr_prior,
    input apri_pos_t  [NSS_MAX-1:0] stage_llr_pair,

    output logic                        min_valid,
    output logic     [NSS_MAX-1:0][1:0] min_lane_valid,
    output llr_min_t                    min_result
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
  localparam int LAST_SHIFT = 4;
  localparam int REACH_W = PED_W + 1;
  localparam int BAND_SUM_W = BAND_W + 1;
  localparam int FLIP_W = REACH_W + 1;

  localparam llr_key_t KEY_NONE = '1;

  localparam logic signed [BAND_W-1:0] BAND_CEIL = BAND_W'(PED_MAX);
  localparam logic signed [BAND_SUM_W-1:0] SUM_CEIL = BAND_SUM_W'(PED_MAX);
  localparam logic signed [BAND_SUM_W-1:0] SUM_FLOOR = -(BAND_SUM_W'(1) << PED_W);
  localparam logic signed [FLIP_W-1:0] FLIP_CEIL = FLIP_W'(PED_MAX);

  typedef struct packed {
    llr_key_t  key;
    llr_bits_t bits;
  } best_t;

  // PED plus band of one flipped bit, limited to -2^PED_W .. PED_MAX. Adding a
  // prior sum below PED_MAX to either limit gives the same hypothesis as the
  // exact sum, so the limits lose nothing.
  typedef logic signed [REACH_W-1:0] reach_t;

  typedef reach_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] nat_reach_t;
  typedef ped_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] nat_peds_t;
  typedef logic [NSS_MAX-1:0][1:0] nat_layers_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  localparam int HALF_W = $clog2(BITS_MAX);

  // Gray label bits of a level in range, MSB first. With x = level >>> 1,
  // bit 0 is the inverted sign and bit j is x[B-1-j] ^ x[B-j], inverted for
  // j = 1. The half level is padded to the range of its index, with the spare
  // bits repeating the top ones, so no index can leave it.
  function automatic logic [BITS_MAX-1:0] gray_label(level_t level, logic [MOD_W-1:0] mod);
    logic [2**HALF_W-1:0] half;
    logic [ BITS_MAX-1:0] label;
    logic [   HALF_W-1:0] low_index;
    logic [   HALF_W-1:0] high_index;
    int                   bits;
    bits               = int'(axis_bits(mod));
    half[BITS_MAX-1:0] = BITS_MAX'(level >>> 1);
    for (int e = BITS_MAX; e < 2 ** HALF_W; e++) begin
      half[e] = half[e-(2**HALF_W-BITS_MAX)];
    end
    label    = '0;
    label[0] = !half[BITS_MAX-1];
    for (int j = 1; j < BITS_MAX; j++) begin
      if (j < bits) begin
        low_index  = HALF_W'(bits - 1 - j);
        high_index = HALF_W'(bits - j);
        label[j]   = half[low_index] ^ half[high_index] ^ (j == 1);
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
  // Valids of stages 1 to 4
  // ---------------------------------------------------------------------------
  logic [LAST_SHIFT:1] search_valid_q;
  // Every enable below has copies per candidate and position or per position
  // and axis, so one flop enables under a thousand flops. Synthesis would
  // merge the copies, so they are kept.
  (* keep *)
  logic [PAR-1:0][NSS_MAX-1:0] s1_cand_valid_q;
  (* keep *)
  logic [NSS_MAX-1:0][1:0] s1_lane_valid_q;
  (* keep *)
  logic [NSS_MAX-1:0][1:0] s2_lane_valid_q;
  (* keep *)
  logic [NSS_MAX-1:0][1:0] s3_lane_valid_q;
  (* keep *)
  logic [NSS_MAX-1:0][1:0] s4_lane_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid_q <= '0;
    end else begin
      search_valid_q <= {search_valid_q[LAST_SHIFT-1:1], stage_llr_meta.valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_cand_valid_q <= '0;
      s1_lane_valid_q <= '0;
      s2_lane_valid_q <= '0;
      s3_lane_valid_q <= '0;
      s4_lane_valid_q <= '0;
    end else begin
      s1_cand_valid_q <= {(PAR * NSS_MAX) {stage_llr_meta.valid}};
      s1_lane_valid_q <= {(2 * NSS_MAX) {stage_llr_meta.valid}};
      s2_lane_valid_q <= {(2 * NSS_MAX) {search_valid_q[1]}};
      s3_lane_valid_q <= {(2 * NSS_MAX) {search_valid_q[2]}};
      s4_lane_valid_q <= {(2 * NSS_MAX) {search_valid_q[3]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: labels and band sums of every candidate
  // ---------------------------------------------------------------------------
  nat_layers_t               s1_zf_layer;
  slot_meta_t                s1_meta_q;
  llr_lat_t                  s1_lat_q;
  logic        [    PAR-1:0] s1_cand_q;
  ped_t        [    PAR-1:0] s1_ped_q;
  llr_bits_t   [    PAR-1:0] s1_label_q;
  nat_layers_t [    PAR-1:0] s1_offer_q;
  nat_reach_t  [    PAR-1:0] s1_reach_q;
  apri_pos_t   [NSS_MAX-1:0] s1_pair_q;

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

  // The permutation and modulations arrive a cycle ahead of the survivors.
  // Their register sits in this unit, because the modulations fan out to
  // every label, and a register in the delay line outside would drive those
  // loads through the unit's port with no buffer tree.
  llr_lat_t lat_q;

  always_ff @(posedge clk) begin
    lat_q.perm <= stage_llr_lat.perm;
    lat_q.mods <= stage_llr_lat.mods;
  end

  // The input registers load in every cycle with no enable. The input valid
  // is a single flop outside the unit, and as their enable it would drive
  // some 9,000 flops at the default build. Stage 2 takes them only on its own
  // valid copies.
  always_ff @(posedge clk) begin
    s1_meta_q <= stage_llr_meta;
    s1_lat_q  <= lat_q;
    s1_pair_q <= stage_llr_pair;
    for (int c = 0; c < PAR; c++) begin
      s1_cand_q[c] <= stage_llr_surv[c].valid;
      s1_ped_q[c]  <= stage_llr_surv[c].ped;
    end
  end

  // A band at PED_MAX stands for the ceiling. A sum of exactly PED_MAX keeps
  // its own value, so the limits test only the bits above the PED range.
  for (genvar c = 0; c < PAR; c++) begin : g_s1_cand
    llr_bits_t   s1_label;
    nat_layers_t s1_offer;
    nat_reach_t  s1_reach;

    always_comb begin
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          s1_label[p][a_x] = gray_label(stage_llr_surv[c].sym[p][a_x], lat_q.mods[p]);
          s1_offer[p][a_x] = stage_llr_surv[c].valid && s1_zf_layer[p][a_x];
          for (int j = 0; j < BITS_MAX; j++) begin
            band_t                        band;
            logic signed [BAND_SUM_W-1:0] sum;
            band = stage_llr_pen[c][p][a_x][j];
            sum = $signed({{(BAND_SUM_W - PED_W) {1'b0}}, stage_llr_surv[c].ped}) +
                $signed({band[BAND_W-1], band});
            if ((band >= BAND_CEIL) || (sum > SUM_CEIL)) begin
              s1_reach[p][a_x][j] = REACH_W'(PED_MAX);
            end else if (sum < SUM_FLOOR) begin
              s1_reach[p][a_x][j] = REACH_W'(SUM_FLOOR);
            end else begin
              s1_reach[p][a_x][j] = sum[REACH_W-1:0];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      s1_label_q[c] <= s1_label;
      s1_offer_q[c] <= s1_offer;
      s1_reach_q[c] <= s1_reach;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: totals and hypotheses
  // ---------------------------------------------------------------------------
  llr_key_t    [    PAR-1:0]              s2_own;
  nat_peds_t   [    PAR-1:0]              s2_flip;
  slot_meta_t                             s2_meta_q;
  llr_lat_t                               s2_lat_q;
  nat_peds_t   [    PAR-1:0]              s2_flip_q;
  nat_layers_t [    PAR-1:0]              s2_none_q;
  apri_pos_t   [NSS_MAX-1:0]              s2_pair_q;
  // Every position reads its own copy of a candidate's total, and the two
  // hypotheses read separate copies of the labels, because each would
  // otherwise load dozens of selects.
  (* keep *)
  llr_key_t    [    PAR-1:0][NSS_MAX-1:0] s2_own_q;
  (* keep *)
  llr_bits_t   [    PAR-1:0][        1:0] s2_label_q;

  // The prior sums arrive here, one cycle after their survivors. A total or
  // flipped sum at or past PED_MAX takes the ceiling, and so does every
  // hypothesis of a candidate whose total is at the ceiling.
  always_comb begin
    for (int c = 0; c < PAR; c++) begin
      logic [PED_W:0] total;
      logic           ceiling;
      total = {1'b0, s1_ped_q[c]} + {1'b0, stage_llr_prior[c]};
      ceiling = (total >= (PED_W + 1)'(PED_MAX));
      s2_own[c] = !s1_cand_q[c] ? KEY_NONE : ceiling ? {1'b0, PED_MAX} : {1'b0, total[PED_W-1:0]};
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            logic signed [FLIP_W-1:0] flip;
            flip = $signed({s1_reach_q[c][p][a_x][j][REACH_W-1], s1_reach_q[c][p][a_x][j]}) +
                $signed({2'b00, stage_llr_prior[c]});
            if (ceiling || (flip > FLIP_CEIL)) begin
              s2_flip[c][p][a_x][j] = PED_MAX;
            end else if (flip < 0) begin
              s2_flip[c][p][a_x][j] = '0;
            end else begin
              s2_flip[c][p][a_x][j] = flip[PED_W-1:0];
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
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (s1_lane_valid_q[p][a_x]) begin
          s2_pair_q[p][a_x] <= s1_pair_q[p][a_x];
        end
      end
    end
    for (int c = 0; c < PAR; c++) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        if (s1_cand_valid_q[c][p]) begin
          s2_own_q[c][p]      <= s2_own[c];
          s2_label_q[c][0][p] <= s1_label_q[c][p];
          s2_label_q[c][1][p] <= s1_label_q[c][p];
          s2_flip_q[c][p]     <= s2_flip[c][p];
          for (int a_x = 0; a_x < 2; a_x++) begin
            s2_none_q[c][p][a_x] <= !s1_offer_q[c][p][a_x];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: hypothesis keys, minimum of each group of candidates
  // ---------------------------------------------------------------------------
  llr_hyp_t                      s3_hyp           [ CAND_POW];
  best_t                         s3_best          [ CAND_POW];
  llr_hyp_t                      s3_group         [EARLY_OUT];
  slot_meta_t                    s3_meta_q;
  llr_lat_t                      s3_lat_q;
  llr_hyp_t                      s3_hyp_q         [EARLY_OUT];
  best_t                         s3_best_q        [EARLY_OUT];
  apri_pos_t  [NSS_MAX-1:0]      s3_pair_q;
  // Slot flag copies per position and axis
  (* keep *)
  logic       [NSS_MAX-1:0][1:0] s3_lane_second_q;

  // A candidate offers its own total to the value of its label bit and its
  // flipped hypothesis to the other value. Past the list's width both are
  // absent.
  always_comb begin
    for (int c = 0; c < CAND_POW; c++) begin
      s3_hyp[c].l0 = {NAT_BITS{KEY_NONE}};
      s3_hyp[c].l1 = {NAT_BITS{KEY_NONE}};
      s3_best[c].key = KEY_NONE;
      s3_best[c].bits = '0;
    end
    for (int c = 0; c < PAR; c++) begin
      s3_best[c].key  = s2_own_q[c][0];
      s3_best[c].bits = s2_label_q[c][0];
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            llr_key_t flip_key;
            flip_key = {s2_none_q[c][p][a_x], s2_flip_q[c][p][a_x][j]};
            s3_hyp[c].l0[p][a_x][j] = s2_label_q[c][0][p][a_x][j] ? flip_key : s2_own_q[c][p];
            s3_hyp[c].l1[p][a_x][j] = s2_label_q[c][1][p][a_x][j] ? s2_own_q[c][p] : flip_key;
          end
        end
      end
    end

    for (int level = 0; level < EARLY_LEVELS; level++) begin
      for (int i = 0; i < (CAND_POW >> (level + 1)); i++) begin
        s3_best[i] = best_min(s3_best[2*i], s3_best[2*i+1]);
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
              keys0[m] = s3_hyp[g*GROUP+m].l0[p][a_x][j];
              keys1[m] = s3_hyp[g*GROUP+m].l1[p][a_x][j];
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
            s3_group[g].l0[p][a_x][j] = '0;
            s3_group[g].l1[p][a_x][j] = '0;
            for (int m = 0; m < GROUP; m++) begin
              s3_group[g].l0[p][a_x][j] = s3_group[g].l0[p][a_x][j] | (keys0[m] & {KEY_W{win0[m]}});
              s3_group[g].l1[p][a_x][j] = s3_group[g].l1[p][a_x][j] | (keys1[m] & {KEY_W{win1[m]}});
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[2]) begin
      s3_meta_q <= s2_meta_q;
      s3_lat_q  <= s2_lat_q;
      for (int i = 0; i < EARLY_OUT; i++) begin
        s3_best_q[i] <= s3_best[i];
      end
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (s2_lane_valid_q[p][a_x]) begin
          s3_lane_second_q[p][a_x] <= s2_meta_q.second;
          s3_pair_q[p][a_x] <= s2_pair_q[p][a_x];
          for (int i = 0; i < EARLY_OUT; i++) begin
            s3_hyp_q[i].l0[p][a_x] <= s3_group[i].l0[p][a_x];
            s3_hyp_q[i].l1[p][a_x] <= s3_group[i].l1[p][a_x];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: last minimum level of the slot
  // ---------------------------------------------------------------------------
  llr_hyp_t                      slot_hyp           [EARLY_OUT];
  best_t                         slot_best          [EARLY_OUT];
  slot_meta_t                    s4_meta_q;
  llr_lat_t                      s4_lat_q;
  llr_hyp_t                      s4_hyp_q;
  best_t                         s4_best_q;
  apri_pos_t  [NSS_MAX-1:0]      s4_pair_q;
  (* keep *)
  logic       [NSS_MAX-1:0][1:0] s4_lane_two_slot_q;

  always_comb begin
    slot_hyp  = s3_hyp_q;
    slot_best = s3_best_q;
    for (int width = EARLY_OUT; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        slot_hyp[i]  = hyp_min(slot_hyp[2*i], slot_hyp[2*i+1]);
        slot_best[i] = best_min(slot_best[2*i], slot_best[2*i+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid_q[3]) begin
      s4_meta_q <= s3_meta_q;
      s4_lat_q  <= s3_lat_q;
      s4_best_q <= slot_best[0];
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (s3_lane_valid_q[p][a_x]) begin
          s4_lane_two_slot_q[p][a_x] <= s3_meta_q.two_slot;
          s4_pair_q[p][a_x] <= s3_pair_q[p][a_x];
          s4_hyp_q.l0[p][a_x] <= slot_hyp[0].l0[p][a_x];
          s4_hyp_q.l1[p][a_x] <= slot_hyp[0].l1[p][a_x];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: slot merge
  // ---------------------------------------------------------------------------
  logic                         s5_second;
  logic                         s5_merge_valid;
  logic      [NSS_MAX-1:0][1:0] s5_lane_second;
  logic      [NSS_MAX-1:0][1:0] s5_lane_merge;
  llr_hyp_t                     s5_partner_hyp;
  best_t                        s5_partner_best;
  llr_bits_t                    s5_best_bits;

  // The first slot of a two-slot vector waits in the stage 4 registers while
  // its second slot takes the last level, so both meet here. The pairs are
  // those of the first slot, which every slot of a vector carries alike.
  assign s5_second = (SLOTS_MAX > 1) && search_valid_q[3] && s3_meta_q.second;
  assign s5_merge_valid = (search_valid_q[4] && !s4_meta_q.two_slot) || s5_second;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        s5_lane_second[p][a_x] = (SLOTS_MAX > 1) && s3_lane_valid_q[p][a_x] &&
            s3_lane_second_q[p][a_x];
        s5_lane_merge[p][a_x] = (s4_lane_valid_q[p][a_x] && !s4_lane_two_slot_q[p][a_x]) ||
            s5_lane_second[p][a_x];
        for (int j = 0; j < BITS_MAX; j++) begin
          s5_partner_hyp.l0[p][a_x][j] = s5_lane_second[p][a_x] ? slot_hyp[0].l0[p][a_x][j] :
              KEY_NONE;
          s5_partner_hyp.l1[p][a_x][j] = s5_lane_second[p][a_x] ? slot_hyp[0].l1[p][a_x][j] :
              KEY_NONE;
        end
      end
    end
    if (s5_second) begin
      s5_partner_best = slot_best[0];
    end else begin
      s5_partner_best.key  = KEY_NONE;
      s5_partner_best.bits = '0;
    end
    s5_best_bits = (s5_partner_best.key < s4_best_q.key) ? s5_partner_best.bits : s4_best_q.bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid      <= 1'b0;
      min_lane_valid <= '0;
    end else begin
      min_valid      <= s5_merge_valid;
      min_lane_valid <= s5_lane_merge;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_merge_valid) begin
      min_result.meta <= s4_meta_q;
      min_result.lat  <= s4_lat_q;
      min_result.best <= s5_best_bits;
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        if (s5_lane_merge[p][a_x]) begin
          min_result.pair[p][a_x] <= s4_pair_q[p][a_x];
          for (int j = 0; j < BITS_MAX; j++) begin
            min_result.hyp.l0[p][a_x][j] <= (s5_partner_hyp.l0[p][a_x][j] <
                                             s4_hyp_q.l0[p][a_x][j]) ?
                s5_partner_hyp.l0[p][a_x][j] : s4_hyp_q.l0[p][a_x][j];
            min_result.hyp.l1[p][a_x][j] <= (s5_partner_hyp.l1[p][a_x][j] <
                                             s4_hyp_q.l1[p][a_x][j]) ?
                s5_partner_hyp.l1[p][a_x][j] : s4_hyp_q.l1[p][a_x][j];
          end
        end
      end
    end
  end

endmodule
