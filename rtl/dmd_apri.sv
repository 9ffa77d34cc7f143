// =============================================================================
// dmd_apri.sv : a priori costs and hard decisions per natural bit
// =============================================================================

module dmd_apri
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the stream order, modulations and label fields are read
    input slot_meta_t                    vin_apri_meta,
    input entry_t                        vin_apri_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [PRIOR_DATA_W-1:0] vin_apri_prior,
    input logic       [      GAIN_W-1:0] vin_apri_gain,

    output apri_pos_t [NSS_MAX-1:0] apri_out_pos
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int MAG_W = LLR_W - 1;
  localparam int GAIN_LO_W = GAIN_W / 2;
  localparam int GAIN_HI_W = GAIN_W - GAIN_LO_W;
  localparam int LO_PROD_W = MAG_W + GAIN_LO_W;
  localparam int HI_PROD_W = MAG_W + GAIN_HI_W;
  // Product bits below the rounding weight never carry into the cost, so
  // the low product is kept from that weight up
  localparam int DROP_W = GAIN_F - 1;
  localparam int LO_KEEP_W = LO_PROD_W - DROP_W;
  localparam int SUM_W = MAG_W + GAIN_W - DROP_W;
  localparam int COST_W = SUM_W - 1;

  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // Input register, selection, half products and sum fill four cycles. A
  // rotation of five cycles gets one more register behind the selection.
  localparam int LAST = LAT_ROT - 1;
  localparam int PAD = LAT_ROT - 4;

  if (PAD < 0 || PAD > 1) begin : g_latency_check
    $error("dmd_apri spans four or five cycles of the rotation");
  end
  if (COST_W > PCOST_W) begin : g_cost_check
    $error("dmd_apri: the prior cost does not fit PCOST_W");
  end

  typedef logic [NSS_MAX-1:0][LABEL_BITS-1:0][LLR_W-1:0] prior_beat_t;

  // Prior of one bit before the gain: hard decision and clamped magnitude
  typedef struct packed {
    logic             h;
    logic [MAG_W-1:0] mag;
  } soft_t;

  typedef struct packed {
    logic                 h;
    logic [LO_KEEP_W-1:0] lo;
    logic [HI_PROD_W-1:0] hi;
  } prod_t;

  // Position after the selection, with the label bits that carry a prior
  typedef struct packed {
    soft_t [LABEL_BITS-1:0] nat;
    logic [BITS_MAX-1:0]    keep;
    logic [BITS_W-1:0]      bits;
  } select_t;

  // ---------------------------------------------------------------------------
  // Load strobes
  // ---------------------------------------------------------------------------
  // The second slot of a vector keeps the pairs of the first, so every slot
  // of the vector carries them whatever the ingress repeats.
  logic               in_load;
  logic [     LAST:1] load_q;
  // Each position's products load on a copy of their own, so one enable
  // drives under a thousand flops. Synthesis would merge the copies, so they
  // are kept.
  (* keep *)
  logic [NSS_MAX-1:0] prod_load_q;

  assign in_load = vin_apri_meta.valid && !vin_apri_meta.second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q      <= '0;
      prod_load_q <= '0;
    end else begin
      load_q      <= {load_q[LAST-1:1], in_load};
      prod_load_q <= {NSS_MAX{load_q[LAST-2]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  prior_beat_t                             s1_prior_q;
  logic        [    GAIN_W-1:0]            s1_gain_q;
  logic        [   NSS_MAX-1:0][      1:0] s1_perm_q;
  logic        [   NSS_MAX-1:0][MOD_W-1:0] s1_mods_q;
  logic        [     NSS_W-1:0]            s1_nss_q;
  logic                                    s1_ok_q;
  logic        [LABEL_BITS-1:0][MAP_W-1:0] s1_map_q;
  logic        [LABEL_BITS-1:0]            s1_inv_q;

  always_ff @(posedge clk) begin
    if (in_load) begin
      s1_prior_q <= prior_beat_t'(vin_apri_prior);
      s1_gain_q  <= vin_apri_gain;
      s1_perm_q  <= vin_apri_entry.lat.perm;
      s1_mods_q  <= vin_apri_entry.lat.mods;
      s1_nss_q   <= vin_apri_meta.dmode.nss;
      s1_ok_q    <= vin_apri_meta.tag.status == ST_OK;
      s1_map_q   <= vin_apri_meta.lmode.label_map;
      s1_inv_q   <= vin_apri_meta.lmode.label_inv;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: stream order, label map and inversion undone
  // ---------------------------------------------------------------------------
  // Natural bit n takes the lowest output bit k with MAP(k) = n
  logic [LABEL_BITS-1:0][LABEL_BITS-1:0] s2_take;

  always_comb begin
    for (int n = 0; n < LABEL_BITS; n++) begin
      logic taken;
      taken = 1'b0;
      for (int k = 0; k < LABEL_BITS; k++) begin
        s2_take[n][k] = !taken && (s1_map_q[k] == MAP_W'(n));
        taken = taken || (s1_map_q[k] == MAP_W'(n));
      end
    end
  end

  select_t [NSS_MAX-1:0] s2_select;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      logic        [LABEL_BITS-1:0][LLR_W-1:0] stream;
      soft_t       [LABEL_BITS-1:0]            out_soft;
      logic                                    active;
      int unsigned                             bits;

      // Stream of the position
      stream = '0;
      for (int s = 0; s < NSS_MAX; s++) begin
        if (s1_perm_q[p] == 2'(s)) begin
          stream = stream | s1_prior_q[s];
        end
      end

      // Hard decision and magnitude of each output bit, -2^(LLR_W-1) clamped
      for (int k = 0; k < LABEL_BITS; k++) begin
        logic             neg;
        logic             pos;
        logic [MAG_W-1:0] low;
        neg = stream[k][LLR_W-1];
        low = stream[k][MAG_W-1:0];
        pos = !neg && (low != '0);
        out_soft[k].h = s1_inv_q[k] ? pos : neg;
        if (!neg) begin
          out_soft[k].mag = low;
        end else if (low == '0) begin
          out_soft[k].mag = MAG_MAX;
        end else begin
          out_soft[k].mag = -low;
        end
      end

      // Natural bits
      for (int n = 0; n < LABEL_BITS; n++) begin
        s2_select[p].nat[n] = '0;
        for (int k = 0; k < LABEL_BITS; k++) begin
          if (s2_take[n][k]) begin
            s2_select[p].nat[n] = s2_select[p].nat[n] | out_soft[k];
          end
        end
      end

      // Label bits below B of an active position of a detected vector
      bits   = axis_bits(s1_mods_q[p]);
      active = s1_ok_q && (NSS_W'(p) >= NSS_W'(NSS_MAX) - s1_nss_q);
      for (int j = 0; j < BITS_MAX; j++) begin
        s2_select[p].keep[j] = active && (j < bits);
      end
      s2_select[p].bits = BITS_W'(bits);
    end
  end

  select_t [NSS_MAX-1:0]             s2_select_q;
  // The gain is registered once per position, so each copy feeds only that
  // position's products
  (* keep *)
  logic    [NSS_MAX-1:0][GAIN_W-1:0] s2_gain_q;

  always_ff @(posedge clk) begin
    if (load_q[1]) begin
      s2_select_q <= s2_select;
      s2_gain_q   <= {NSS_MAX{s1_gain_q}};
    end
  end

  select_t [NSS_MAX-1:0]             select;
  logic    [NSS_MAX-1:0][GAIN_W-1:0] gain;

  if (PAD == 1) begin : g_pad
    select_t [NSS_MAX-1:0]             s2_pad_select_q;
    // Gain copies
    (* keep *)
    logic    [NSS_MAX-1:0][GAIN_W-1:0] s2_pad_gain_q;

    always_ff @(posedge clk) begin
      if (load_q[2]) begin
        s2_pad_select_q <= s2_select_q;
        s2_pad_gain_q   <= s2_gain_q;
      end
    end

    assign select = s2_pad_select_q;
    assign gain   = s2_pad_gain_q;
  end else begin : g_no_pad
    assign select = s2_select_q;
    assign gain   = s2_gain_q;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: labels per axis, half products of the gain
  // ---------------------------------------------------------------------------
  // Re label bit j is natural bit j and Im label bit j natural bit B + j
  prod_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] s3_prod;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      logic [GAIN_LO_W-1:0] gain_lo;
      logic [GAIN_HI_W-1:0] gain_hi;
      gain_lo = gain[p][GAIN_LO_W-1:0];
      gain_hi = gain[p][GAIN_W-1:GAIN_LO_W];
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          soft_t                 label;
          // verilator lint_off UNUSEDSIGNAL
          logic  [LO_PROD_W-1:0] lo;
          // verilator lint_on UNUSEDSIGNAL
          label = '0;
          if (a == 0) begin
            label = select[p].nat[j];
          end else begin
            for (int b = 1; b <= BITS_MAX; b++) begin
              if ((select[p].bits == BITS_W'(b)) && (j < b)) begin
                label = select[p].nat[b+j];
              end
            end
          end
          if (!select[p].keep[j]) begin
            label = '0;
          end
          s3_prod[p][a][j].h = label.h;
          lo = LO_PROD_W'(label.mag) * LO_PROD_W'(gain_lo);
          s3_prod[p][a][j].lo = lo[LO_PROD_W-1:DROP_W];
          s3_prod[p][a][j].hi = HI_PROD_W'(label.mag) * HI_PROD_W'(gain_hi);
        end
      end
    end
  end

  prod_t [NSS_MAX-1:0][1:0][BITS_MAX-1:0] s3_prod_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NSS_MAX; p++) begin
      if (prod_load_q[p]) begin
        s3_prod_q[p] <= s3_prod[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounded cost, aligned with the rotation's root survivor
  // ---------------------------------------------------------------------------
  apri_pos_t [NSS_MAX-1:0] s4_pos;
  apri_pos_t [NSS_MAX-1:0] s4_pos_q;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          prod_t             prod;
          // verilator lint_off UNUSEDSIGNAL
          logic  [SUM_W-1:0] sum;
          // verilator lint_on UNUSEDSIGNAL
          prod = s3_prod_q[p][a][j];
          sum = (SUM_W'(prod.hi) << (GAIN_LO_W - DROP_W)) + SUM_W'(prod.lo) + SUM_W'(1);
          s4_pos[p][a][j].h = prod.h;
          s4_pos[p][a][j].cost = PCOST_W'(sum[SUM_W-1:1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_q[LAST]) begin
      s4_pos_q <= s4_pos;
    end
  end

  assign apri_out_pos = s4_pos_q;

endmodule
