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
  localparam int HALF = CAND_POW / 2;
  localparam int MAG_W = LLR_W - 1;
  // The product splits both operands in two, so each part is short
  localparam int PROD_W = PED_W + FACTOR_W + 1;
  localparam int ROWS = PED_W + 1;
  localparam int ROUND_SH = 24;
  localparam int QUOT_W = PROD_W - ROUND_SH;
  localparam int COUNT_W = 6;
  localparam int NAT_BITS = NSS_MAX * 2 * BITS_MAX;
  localparam int SEL_J_W = $clog2(BITS_MAX);

  // Rounding half rides in the low difference times high factor part
  localparam logic [PROD_W-1:0] ROUND_HALF = PROD_W'(1) << (ROUND_SH - 1);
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

  // Unsigned a < b as a tree of less and equal flags over bit groups, which
  // is shallower than the ripple compare synthesis gives a plain relation
  localparam int CMP_W = 32;

  function automatic logic less(logic [CMP_W-1:0] a, logic [CMP_W-1:0] b);
    logic [CMP_W-1:0] lt;
    logic [CMP_W-1:0] eq;
    lt = ~a & b;
    eq = ~(a ^ b);
    for (int width = CMP_W; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        lt[i] = lt[2*i+1] | (eq[2*i+1] & lt[2*i]);
        eq[i] = eq[2*i+1] & eq[2*i];
      end
    end
    return lt[0];
  endfunction

  // Sum with a parallel-prefix carry network
  function automatic logic [PROD_W-1:0] fast_add(logic [PROD_W-1:0] a, logic [PROD_W-1:0] b,
                                                 logic carry_in);
    logic [PROD_W-1:0] generate_bits;
    logic [PROD_W-1:0] propagate_bits;
    logic [PROD_W-1:0] half_sum;
    logic [PROD_W-1:0] carry;
    half_sum         = a ^ b;
    generate_bits    = a & b;
    propagate_bits   = half_sum;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int distance = 1; distance < PROD_W; distance = distance * 2) begin
      for (int i = PROD_W - 1; i >= distance; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-distance]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-distance];
      end
    end
    carry = {generate_bits[PROD_W-2:0], carry_in};
    return half_sum ^ carry;
  endfunction

  // Product rows reduced by carry-save adders to a sum row and a carry row,
  // with the rounding half as one more row
  function automatic void product_rows(
      input logic [PED_W-1:0] diff, input logic [FACTOR_W-1:0] factor,
      output logic [PROD_W-1:0] sum_row, output logic [PROD_W-1:0] carry_row);
    logic [PROD_W-1:0] rows  [ROWS];
    logic [PROD_W-1:0] next  [ROWS];
    int                count;
    int                kept;
    for (int i = 0; i < PED_W; i++) begin
      rows[i] = diff[i] ? (PROD_W'(factor) << i) : '0;
    end
    rows[PED_W] = ROUND_HALF;
    count = ROWS;
    while (count > 2) begin
      kept = 0;
      for (int i = 0; i < ROWS; i++) begin
        next[i] = '0;
      end
      for (int i = 0; i + 2 < count; i += 3) begin
        next[kept] = rows[i] ^ rows[i+1] ^ rows[i+2];
        next[kept+1] = ((rows[i] & rows[i+1]) | (rows[i] & rows[i+2]) |
                        (rows[i+1] & rows[i+2])) << 1;
        kept += 2;
      end
      for (int i = (count / 3) * 3; i < count; i++) begin
        next[kept] = rows[i];
        kept += 1;
      end
      rows  = next;
      count = kept;
    end
    sum_row   = rows[0];
    carry_row = rows[1];
  endfunction

  function automatic key_t key_min(key_t a, key_t b);
    return less(CMP_W'(b), CMP_W'(a)) ? b : a;
  endfunction

  function automatic hyp_t hyp_min(hyp_t a, hyp_t b);
    hyp_t result;
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          result.l0[p][a_x][j] = key_min(a.l0[p][a_x][j], b.l0[p][a_x][j]);
          result.l1[p][a_x][j] = key_min(a.l1[p][a_x][j], b.l1[p][a_x][j]);
        end
      end
    end
    return result;
  endfunction

  // The left entry holds the lower rank and wins a tie
  function automatic best_t best_min(best_t a, best_t b);
    return less(CMP_W'(b.key), CMP_W'(a.key)) ? b : a;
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
  // Stage 1: labels, counter-hypotheses, first minimum level
  // ---------------------------------------------------------------------------
  logic       [NSS_MAX-1:0][1:0]                        s1_zf_layer;
  logic       [  PED_W-1:0]                             s1_ped      [CAND_POW];
  logic                                                 s1_present  [CAND_POW];
  logic       [NSS_MAX-1:0][1:0][BITS_MAX-1:0][PED_W:0] s1_sum      [CAND_POW];
  hyp_t                                                 s1_pair     [    HALF];
  best_t                                                s1_best     [CAND_POW];
  logic                                                 s1_valid_q;
  slot_meta_t                                           s1_meta_q;
  lat_part_t                                            s1_lat_q;
  hyp_t                                                 s1_hyp_q    [    HALF];
  best_t                                                s1_best_q   [    HALF];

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

  // Labels and counter sums of one candidate, father terms unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void candidate(
      input surv_t surv, input zfpen_t pen, input logic [NSS_MAX-1:0][MOD_W-1:0] mods,
      output logic [NSS_MAX-1:0][1:0][BITS_MAX-1:0][PED_W:0] sum, output best_t best);
    best.key = {!surv.valid, surv.ped};
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        logic [BITS_MAX-1:0] label;
        label = gray_label(surv.sym[p][a_x], mods[p]);
        for (int j = 0; j < BITS_MAX; j++) begin
          best.bits[p][a_x][j] = label[j];
          sum[p][a_x][j] = (PED_W + 1)'(fast_add(PROD_W'(surv.ped), PROD_W'(pen[p][a_x][j]), 1'b0));
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < PAR; c++) begin
      s1_ped[c] = stage_llr_surv[c].ped;
      s1_present[c] = stage_llr_surv[c].valid;
      candidate(stage_llr_surv[c], stage_llr_pen[c], stage_llr_lat.mods, s1_sum[c], s1_best[c]);
    end
    for (int c = PAR; c < CAND_POW; c++) begin
      s1_ped[c] = '0;
      s1_present[c] = 1'b0;
      s1_sum[c] = '0;
      s1_best[c].key = KEY_NONE;
      s1_best[c].bits = '0;
    end
  end

  // First level per candidate pair. The four comparisons of raw values are
  // made first, and the late label bits, the validity and the zero-forcing
  // flags only select. Saturation follows the minimum, which it commutes with.
  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      logic [PED_W-1:0] ped_a;
      logic [PED_W-1:0] ped_b;
      logic             own_less;
      ped_a    = s1_ped[2*i];
      ped_b    = s1_ped[2*i+1];
      own_less = less(CMP_W'(ped_b), CMP_W'(ped_a));
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            logic [PED_W:0] flip_a;
            logic [PED_W:0] flip_b;
            logic           own_flip_less;
            logic           flip_own_less;
            logic           flip_flip_less;
            flip_a         = s1_sum[2*i][p][a_x][j];
            flip_b         = s1_sum[2*i+1][p][a_x][j];
            own_flip_less  = less(CMP_W'(flip_b), CMP_W'(ped_a));
            flip_own_less  = less(CMP_W'(ped_b), CMP_W'(flip_a));
            flip_flip_less = less(CMP_W'(flip_b), CMP_W'(flip_a));
            for (int v = 0; v < 2; v++) begin
              logic           own_a;
              logic           own_b;
              logic           present_a;
              logic           present_b;
              logic           raw_less;
              logic           take_b;
              logic [PED_W:0] value;
              key_t           key;
              own_a = (s1_best[2*i].bits[p][a_x][j] == 1'(v));
              own_b = (s1_best[2*i+1].bits[p][a_x][j] == 1'(v));
              present_a = s1_present[2*i] && (own_a || s1_zf_layer[p][a_x]);
              present_b = s1_present[2*i+1] && (own_b || s1_zf_layer[p][a_x]);
              case ({
                own_a, own_b
              })
                2'b11:   raw_less = own_less;
                2'b10:   raw_less = own_flip_less;
                2'b01:   raw_less = flip_own_less;
                default: raw_less = flip_flip_less;
              endcase
              take_b = present_b && (!present_a || raw_less);
              if (take_b) begin
                value = own_b ? {1'b0, ped_b} : flip_b;
              end else begin
                value = own_a ? {1'b0, ped_a} : flip_a;
              end
              if (!present_a && !present_b) begin
                key = KEY_NONE;
              end else if (value[PED_W]) begin
                key = {1'b0, PED_MAX};
              end else begin
                key = {1'b0, value[PED_W-1:0]};
              end
              if (v == 0) begin
                s1_pair[i].l0[p][a_x][j] = key;
              end else begin
                s1_pair[i].l1[p][a_x][j] = key;
              end
            end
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
      for (int i = 0; i < HALF; i++) begin
        s1_hyp_q[i]  <= s1_pair[i];
        s1_best_q[i] <= best_min(s1_best[2*i], s1_best[2*i+1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: remaining minimum levels of the slot
  // ---------------------------------------------------------------------------
  hyp_t       s2_hyp           [HALF];
  best_t      s2_best          [HALF];
  logic       s2_second;
  logic       s2_valid_q;
  slot_meta_t s2_meta_q;
  lat_part_t  s2_lat_q;
  hyp_t       s2_hyp_q;
  best_t      s2_best_q;
  hyp_t       s2_second_hyp_q;
  best_t      s2_second_best_q;

  always_comb begin
    s2_hyp  = s1_hyp_q;
    s2_best = s1_best_q;
    for (int width = HALF; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        s2_hyp[i]  = hyp_min(s2_hyp[2*i], s2_hyp[2*i+1]);
        s2_best[i] = best_min(s2_best[2*i], s2_best[2*i+1]);
      end
    end
  end

  assign s2_second = (SLOTS_MAX > 1) && s1_valid_q && s1_meta_q.second;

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
      s2_hyp_q  <= s2_hyp[0];
      s2_best_q <= s2_best[0];
    end
  end

  // A second slot is kept apart and anything else offers no hypothesis, so
  // the merge needs no select
  always_ff @(posedge clk) begin
    if (s2_second) begin
      s2_second_hyp_q  <= s2_hyp[0];
      s2_second_best_q <= s2_best[0];
    end else begin
      s2_second_hyp_q.l0    <= {NAT_BITS{KEY_NONE}};
      s2_second_hyp_q.l1    <= {NAT_BITS{KEY_NONE}};
      s2_second_best_q.key  <= KEY_NONE;
      s2_second_best_q.bits <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: the first slot waits one cycle for its second slot, which
  // stays in the stage 2 registers
  // ---------------------------------------------------------------------------
  logic       s3_wait_valid_q;
  slot_meta_t s3_wait_meta_q;
  lat_part_t  s3_wait_lat_q;
  hyp_t       s3_wait_hyp_q;
  best_t      s3_wait_best_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_wait_valid_q <= 1'b0;
    end else begin
      s3_wait_valid_q <= s2_valid_q && !s2_meta_q.second;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_wait_meta_q <= s2_meta_q;
      s3_wait_lat_q  <= s2_lat_q;
      s3_wait_hyp_q  <= s2_hyp_q;
      s3_wait_best_q <= s2_best_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: slot merge, differences and classes
  // ---------------------------------------------------------------------------
  logic                                                   s4_merge_valid;
  hyp_t                                                   s4_hyp;
  nat_bits_t                                              s4_best_bits;
  logic       [NSS_MAX-1:0][1:0][BITS_MAX-1:0][  PED_W:0] s4_up;
  logic       [NSS_MAX-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] s4_down;
  llr_class_e [NSS_MAX-1:0][1:0][BITS_MAX-1:0]            s4_class;
  nat_bits_t                                              s4_neg;
  nat_bits_t                                              s4_used;

  // The factor is kept once per layer to limit its fanout into the products
  typedef struct packed {
    slot_meta_t                                       meta;
    lat_part_t                                        lat;
    logic [NSS_MAX-1:0][1:0][BITS_MAX-1:0][PED_W:0]   up;
    logic [NSS_MAX-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] down;
    llr_class_e [NSS_MAX-1:0][1:0][BITS_MAX-1:0]      cls;
    nat_bits_t                                        neg;
    nat_bits_t                                        hard;
    logic [NSS_MAX-1:0][1:0][FACTOR_W-1:0]            factor;
  } diff_t;

  logic  s4_diff_valid_q;
  diff_t s4_diff_q;

  // A one-slot vector is complete with its first slot, a two-slot vector
  // with its second slot one cycle later
  assign s4_merge_valid = (s3_wait_valid_q && !s3_wait_meta_q.two_slot) || (s2_valid_q && s2_meta_q.second);

  always_comb begin
    s4_hyp = hyp_min(s3_wait_hyp_q, s2_second_hyp_q);
    if (less(CMP_W'(s2_second_best_q.key), CMP_W'(s3_wait_best_q.key))) begin
      s4_best_bits = s2_second_best_q.bits;
    end else begin
      s4_best_bits = s3_wait_best_q.bits;
    end
  end

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          key_t             l0;
          key_t             l1;
          logic [  PED_W:0] up;
          logic [PED_W-1:0] down;
          l0 = s4_hyp.l0[p][a_x][j];
          l1 = s4_hyp.l1[p][a_x][j];
          up = (PED_W + 1)'(fast_add(PROD_W'(l1[PED_W-1:0]), ~PROD_W'(l0[PED_W-1:0]), 1'b1));
          down = PED_W'(fast_add(PROD_W'(l0[PED_W-1:0]), ~PROD_W'(l1[PED_W-1:0]), 1'b1));
          s4_used[p][a_x][j] = (p >= NSS_MAX - int'(s3_wait_meta_q.dmode.nss)) &&
              (j < int'(axis_bits(s3_wait_lat_q.mods[p])));
          s4_up[p][a_x][j] = up;
          s4_down[p][a_x][j] = down;
          if (!s4_used[p][a_x][j]) begin
            s4_class[p][a_x][j] = CLS_NONE;
            s4_neg[p][a_x][j]   = 1'b0;
          end else if (l0[PED_W]) begin
            s4_class[p][a_x][j] = CLS_CLIP;
            s4_neg[p][a_x][j]   = 1'b1;
          end else if (l1[PED_W]) begin
            s4_class[p][a_x][j] = CLS_CLIP;
            s4_neg[p][a_x][j]   = 1'b0;
          end else begin
            s4_class[p][a_x][j] = CLS_BOTH;
            s4_neg[p][a_x][j]   = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_diff_valid_q <= 1'b0;
    end else begin
      s4_diff_valid_q <= s4_merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_merge_valid) begin
      s4_diff_q.meta   <= s3_wait_meta_q;
      s4_diff_q.lat    <= s3_wait_lat_q;
      s4_diff_q.up     <= s4_up;
      s4_diff_q.down   <= s4_down;
      s4_diff_q.cls    <= s4_class;
      s4_diff_q.neg    <= s4_neg;
      s4_diff_q.hard   <= s4_best_bits & s4_used;
      s4_diff_q.factor <= {(2 * NSS_MAX) {s3_wait_meta_q.lmode.llr_factor}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: scale partial products
  // ---------------------------------------------------------------------------
  logic [NAT_BITS-1:0]                                     s5_clip_flags;
  logic [ NSS_MAX-1:0][1:0][BITS_MAX-1:0][1:0][PROD_W-1:0] s5_rows;

  // First half of the scale product: carry-save rows
  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          product_rows(
              s4_diff_q.up[p][a_x][j][PED_W] ? s4_diff_q.down[p][a_x][j] :
                           s4_diff_q.up[p][a_x][j][PED_W-1:0],
              s4_diff_q.factor[p][a_x], s5_rows[p][a_x][j][0], s5_rows[p][a_x][j][1]);
        end
      end
    end
  end
  out_sel_t [NSS_MAX-1:0][LABEL_BITS-1:0] s5_sel;
  logic     [NSS_MAX-1:0][   NSS_MAX-1:0] s5_match;

  typedef struct packed {
    slot_meta_t                                  meta;
    llr_class_e [NSS_MAX-1:0][1:0][BITS_MAX-1:0] cls;
    nat_bits_t                                   neg;
    nat_bits_t                                   hard;
    logic [COUNT_W-1:0]                          clip_count;
    out_sel_t [NSS_MAX-1:0][LABEL_BITS-1:0]      sel;
    logic [NSS_MAX-1:0][NSS_MAX-1:0]             match;
  } side_t;

  logic                                                    s5_valid_q;
  side_t                                                   s5_q;
  logic  [NSS_MAX-1:0][1:0][BITS_MAX-1:0][1:0][PROD_W-1:0] s5_pp_q;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          s5_clip_flags[(p*2+a_x)*BITS_MAX+j] = (s4_diff_q.cls[p][a_x][j] == CLS_CLIP);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      int unsigned bits;
      bits = axis_bits(s4_diff_q.lat.mods[p]);
      for (int k = 0; k < LABEL_BITS; k++) begin
        int unsigned source;
        source = int'(s4_diff_q.meta.lmode.label_map[k]);
        s5_sel[p][k].ok = (source < 2 * bits);
        s5_sel[p][k].axis = (source >= bits);
        s5_sel[p][k].j = SEL_J_W'((source >= bits) ? source - bits : source);
      end
      for (int s = 0; s < NSS_MAX; s++) begin
        s5_match[s][p] = (int'(s4_diff_q.lat.perm[p]) == s) && (s < int'(s4_diff_q.meta.dmode.nss));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_diff_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_diff_valid_q) begin
      s5_q.meta <= s4_diff_q.meta;
      s5_q.cls  <= s4_diff_q.cls;
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            s5_q.neg[p][a_x][j] <= s4_diff_q.neg[p][a_x][j] ||
                ((s4_diff_q.cls[p][a_x][j] == CLS_BOTH) && s4_diff_q.up[p][a_x][j][PED_W]);
          end
        end
      end
      s5_q.hard       <= s4_diff_q.hard;
      s5_q.clip_count <= popcount(s5_clip_flags);
      s5_q.sel        <= s5_sel;
      s5_q.match      <= s5_match;
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a_x = 0; a_x < 2; a_x++) begin
          for (int j = 0; j < BITS_MAX; j++) begin
            s5_pp_q[p][a_x][j] <= s5_rows[p][a_x][j];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: products, rounding, saturation and clipping
  // ---------------------------------------------------------------------------
  logic      [   NSS_MAX-1:0][           1:0][BITS_MAX-1:0][MAG_W-1:0] s6_mag;
  logic      [  NAT_BITS-1:0]                                          s6_sat_flags;
  logic      [     MAG_W-1:0]                                          s6_clip_mag;
  logic                                                                s6_valid_q;
  vtag_t                                                               s6_tag_q;
  logic      [LABEL_BITS-1:0]                                          s6_inv_q;
  nat_bits_t                                                           s6_neg_q;
  nat_bits_t                                                           s6_hard_q;
  logic      [   COUNT_W-1:0]                                          s6_clip_count_q;
  out_sel_t  [   NSS_MAX-1:0][LABEL_BITS-1:0]                          s6_sel_q;
  logic      [   NSS_MAX-1:0][   NSS_MAX-1:0]                          s6_match_q;
  logic      [   NSS_MAX-1:0][           1:0][BITS_MAX-1:0][MAG_W-1:0] s6_mag_q;
  logic      [  NAT_BITS-1:0]                                          s6_sat_flags_q;

  if (MAG_W >= CLIP_W) begin : g_clip_fits
    assign s6_clip_mag = MAG_W'(s5_q.meta.lmode.clip);
  end else begin : g_clip_limit
    assign s6_clip_mag = (s5_q.meta.lmode.clip > CLIP_W'(MAG_MAX)) ? MAG_MAX :
        MAG_W'(s5_q.meta.lmode.clip);
  end

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a_x = 0; a_x < 2; a_x++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          logic [PROD_W-1:0] sum;
          logic [QUOT_W-1:0] quotient;
          logic              saturated;
          sum = fast_add(s5_pp_q[p][a_x][j][0], s5_pp_q[p][a_x][j][1], 1'b0);
          quotient = QUOT_W'(sum >> ROUND_SH);
          saturated = (quotient > QUOT_W'(MAG_MAX));
          s6_sat_flags[(p*2+a_x)*BITS_MAX+j] = saturated && (s5_q.cls[p][a_x][j] == CLS_BOTH);
          case (s5_q.cls[p][a_x][j])
            CLS_BOTH: s6_mag[p][a_x][j] = saturated ? MAG_MAX : quotient[MAG_W-1:0];
            CLS_CLIP: s6_mag[p][a_x][j] = s6_clip_mag;
            default:  s6_mag[p][a_x][j] = '0;
          endcase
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
      s6_tag_q        <= s5_q.meta.tag;
      s6_inv_q        <= s5_q.meta.lmode.label_inv;
      s6_neg_q        <= s5_q.neg;
      s6_hard_q       <= s5_q.hard;
      s6_clip_count_q <= s5_q.clip_count;
      s6_sel_q        <= s5_q.sel;
      s6_match_q      <= s5_q.match;
      s6_mag_q        <= s6_mag;
      s6_sat_flags_q  <= s6_sat_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: label map, inversion and stream order
  // ---------------------------------------------------------------------------
  rec_data_t s7_data;
  logic      s7_ok;

  assign s7_ok = (s6_tag_q.status == ST_OK);

  always_comb begin
    s7_data = '0;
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
          sel = s6_sel_q[p][k];
          if (s6_match_q[s][p] && sel.ok) begin
            present = 1'b1;
            mag     = mag | s6_mag_q[p][sel.axis][sel.j];
            neg     = neg | s6_neg_q[p][sel.axis][sel.j];
            hard    = hard | s6_hard_q[p][sel.axis][sel.j];
          end
        end
        if (present && s7_ok) begin
          neg = neg ^ s6_inv_q[k];
          s7_data.llr[s][k] = neg ? -LLR_W'(mag) : LLR_W'(mag);
          s7_data.hard[s][k] = hard ^ s6_inv_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_out_valid <= 1'b0;
    end else begin
      llr_out_valid <= s6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
      llr_out_rec.tag        <= s6_tag_q;
      llr_out_rec.data       <= s7_data;
      llr_out_rec.sat_count  <= s7_ok ? popcount(s6_sat_flags_q) : '0;
      llr_out_rec.clip_count <= s7_ok ? s6_clip_count_q : '0;
    end
  end

endmodule
