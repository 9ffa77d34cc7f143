// =============================================================================
// dmd_qrd_out.sv : level scaling, rounding, bin and entry register
// =============================================================================

module dmd_qrd_out
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    out_valid_in,
    input  rrow_t     [NSS_MAX-1:0] out_r_in,
    input  qrow_t     [NSS_MAX-1:0] out_q_in,
    input  qrd_tag_t                out_tag_in,
    input  qrd_mode_t [   NCTX-1:0] regs_qrd_mode,
    output logic                    qrd_chst_wr_valid,
    output logic      [  CTX_W-1:0] qrd_chst_wr_ctx,
    output logic      [ ADDR_W-1:0] qrd_chst_wr_addr,
    output logic                    qrd_chst_wr_last,
    output entry_t                  qrd_chst_wr_entry,
    output logic                    qrd_vin_slot_valid,
    output logic      [  CTX_W-1:0] qrd_vin_slot_ctx,
    output logic      [ TONE_W-1:0] qrd_vin_slot_tone,
    output logic                    qrd_vin_slot_two
);

  localparam int PROD_W = RW_W + D_PART_W + 1;
  localparam int SUM_W = RW_W + D_W + 2;
  localparam int LVL_SHIFT = RW_F + D_F - C_F;
  localparam logic signed [SUM_W-1:0] LVL_HALF = SUM_W'(1) <<< (LVL_SHIFT - 1);
  localparam int SCALED_W = SUM_W - LVL_SHIFT;
  localparam int NRE = NSS_MAX + 2 * NOFF_A;

  localparam logic signed [SCALED_W-1:0] RD_MAX = SCALED_W'((1 << RD_W) - 1);
  localparam logic signed [SCALED_W-1:0] RO_MAX = SCALED_W'((1 << (RO_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] RO_MIN = -SCALED_W'(1 << (RO_W - 1));

  typedef logic signed [RW_W-1:0] rword_t;
  typedef logic [D_W-1:0] dval_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef prod_t [D_PARTS-1:0] parts_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  localparam scaled_t SCALED_MIN = {1'b1, {(SCALED_W - 1) {1'b0}}};

  // K and M of one bin, with the slot count of its K
  typedef struct packed {
    logic           two;
    logic [K_W-1:0] k;
    logic [M_W-1:0] m;
  } bin_mode_t;

  if (D_PARTS != 6 || D_PARTS * D_PART_W < D_W) begin : g_part_check
    $error("the level step must be cut into six parts that cover it");
  end

  if (SCALED_W <= THRESH_W) begin : g_floor_check
    $error("a threshold must fit the scaled level as a positive number");
  end

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // The tag arrives one cycle ahead of the R words and Q1^H three cycles
  // behind them
  logic                   valid_in_q;
  rrow_t    [NSS_MAX-1:0] r_in_q;
  qrow_t    [NSS_MAX-1:0] q_in_q;
  qrd_tag_t               tag_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_in_q <= 1'b0;
    end else begin
      valid_in_q <= out_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    tag_in_q <= out_tag_in;
    q_in_q   <= out_q_in;
  end

  // Upper triangle of R, the diagonal without its Im word
  for (genvar i = 0; i < NSS_MAX; i++) begin : g_r_row
    for (genvar j = 0; j < NSS_MAX; j++) begin : g_r_word
      if (j > i) begin : g_word
        rcpx_t word_q;

        always_ff @(posedge clk) begin
          word_q <= out_r_in[i][j];
        end

        assign r_in_q[i][j] = word_q;
      end else if (j == i) begin : g_diag
        rword_t diag_q;

        always_ff @(posedge clk) begin
          diag_q <= out_r_in[i][j].re;
        end

        assign r_in_q[i][j].re = diag_q;
        assign r_in_q[i][j].im = '0;
      end else begin : g_zero
        assign r_in_q[i][j] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Level step of every position
  // ---------------------------------------------------------------------------
  function automatic dval_t level_step(input logic [MOD_W-1:0] code);
    case (code)
      MOD_W'(0): level_step = D_W'(46341);
      MOD_W'(1): level_step = D_W'(20724);
      MOD_W'(2): level_step = D_W'(10112);
      MOD_W'(3): level_step = D_W'(5026);
      MOD_W'(4): level_step = D_W'(2510);
      MOD_W'(5): level_step = D_W'(1254);
      default:   level_step = '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Words to scale
  // ---------------------------------------------------------------------------
  // Diagonals first, then Re and Im of the couplings. The steps of one
  // position are equal, and are kept apart so no net loads seven multipliers.
  qrd_tag_t tag_q;
  (* keep *) dval_t [NRE-1:0] lvl_step_q;

  always_ff @(posedge clk) begin
    dval_t [NSS_MAX-1:0] pos_step;
    for (int p = 0; p < NSS_MAX; p++) begin
      if (p >= NSS_MAX - int'(tag_in_q.nss)) begin
        pos_step[p] = level_step(tag_in_q.mods[p]);
      end else begin
        pos_step[p] = D_INACTIVE;
      end
    end
    tag_q <= tag_in_q;
    lvl_step_q <= '0;
    for (int p = 0; p < NSS_MAX; p++) begin
      lvl_step_q[p] <= pos_step[p];
    end
    for (int j = 1; j < NSS_MAX; j++) begin
      for (int i = 0; i < j; i++) begin
        lvl_step_q[NSS_MAX+2*(j*(j-1)/2+i)]   <= pos_step[j];
        lvl_step_q[NSS_MAX+2*(j*(j-1)/2+i)+1] <= pos_step[j];
      end
    end
  end

  rword_t [NRE-1:0] lvl_word;

  always_comb begin
    lvl_word = '0;
    for (int p = 0; p < NSS_MAX; p++) begin
      lvl_word[p] = r_in_q[p][p].re;
    end
    for (int j = 1; j < NSS_MAX; j++) begin
      for (int i = 0; i < j; i++) begin
        lvl_word[NSS_MAX+2*(j*(j-1)/2+i)]   = r_in_q[i][j].re;
        lvl_word[NSS_MAX+2*(j*(j-1)/2+i)+1] = r_in_q[i][j].im;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------
  // Steps cut into D_PART_W-bit parts
  logic               s1_valid_q;
  qrd_tag_t           s1_tag_q;
  parts_t   [NRE-1:0] s1_part_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_in_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_tag_q <= tag_q;
    for (int e = 0; e < NRE; e++) begin
      for (int k = 0; k < D_PARTS; k++) begin
        s1_part_q[e][k] <= PROD_W'(lvl_word[e])
                         * PROD_W'({1'b0, D_PART_W'(lvl_step_q[e] >> (k * D_PART_W))});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: low and high halves of the products, with the rounding half
  // ---------------------------------------------------------------------------
  logic               s2_valid_q;
  qrd_tag_t           s2_tag_q;
  sum_t     [NRE-1:0] s2_low_q;
  sum_t     [NRE-1:0] s2_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_tag_q <= s1_tag_q;
    for (int e = 0; e < NRE; e++) begin
      s2_low_q[e] <= (SUM_W'(s1_part_q[e][0]) + (SUM_W'(s1_part_q[e][1]) <<< D_PART_W))
                   + ((SUM_W'(s1_part_q[e][2]) <<< (2 * D_PART_W)) + LVL_HALF);
      s2_high_q[e] <= (SUM_W'(s1_part_q[e][3]) + (SUM_W'(s1_part_q[e][4]) <<< D_PART_W))
                    + (SUM_W'(s1_part_q[e][5]) <<< (2 * D_PART_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: products
  // ---------------------------------------------------------------------------
  logic               s3_valid_q;
  qrd_tag_t           s3_tag_q;
  sum_t     [NRE-1:0] s3_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_tag_q <= s2_tag_q;
    for (int e = 0; e < NRE; e++) begin
      s3_sum_q[e] <= s2_low_q[e] + (s2_high_q[e] <<< (3 * D_PART_W));
    end
  end

  // ---------------------------------------------------------------------------
  // Active mode of the tone's context
  // ---------------------------------------------------------------------------
  // The active mode of a context holds while any of its tones is in the unit,
  // so it is read here rather than carried with the tone. A threshold T is
  // reached exactly when the level before saturation is at least T. T = 0 is
  // reached by every level, a negative one included, so it is kept as the
  // most negative level.
  logic                    s3_adapt_q;
  scaled_t   [   NBIN-2:0] s3_floor_q;
  bin_mode_t [   NBIN-1:0] s3_bin_mode_q;
  logic      [ ADDR_W-1:0] s3_base_q;
  logic      [NSS_MAX-1:0] s3_active_q;

  always_ff @(posedge clk) begin
    qrd_mode_t mode;
    mode = regs_qrd_mode[s2_tag_q.ctx];
    s3_adapt_q <= mode.adapt.on;
    for (int b = 0; b < NBIN - 1; b++) begin
      if (mode.adapt.thresh[b] == '0) begin
        s3_floor_q[b] <= SCALED_MIN;
      end else begin
        s3_floor_q[b] <= SCALED_W'(mode.adapt.thresh[b]);
      end
    end
    s3_bin_mode_q[0].k   <= mode.k;
    s3_bin_mode_q[0].m   <= mode.m;
    s3_bin_mode_q[0].two <= mode.k > K_W'(SLOT_K);
    for (int b = 1; b < NBIN; b++) begin
      s3_bin_mode_q[b].k   <= mode.adapt.k[b-1];
      s3_bin_mode_q[b].m   <= mode.adapt.m[b-1];
      s3_bin_mode_q[b].two <= mode.adapt.k[b-1] > K_W'(SLOT_K);
    end
    s3_base_q <= mode.base;
    for (int p = 0; p < NSS_MAX; p++) begin
      s3_active_q[p] <= p >= NSS_MAX - int'(s2_tag_q.nss);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // NSS only sets the steps and the active positions, and the diagonal has no
  // Im word
  logic unused_nss;
  assign unused_nss = ^{s3_tag_q.nss, out_r_in, r_in_q};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Bin of the tone
  // ---------------------------------------------------------------------------
  // Compared on the level before saturation, so the compare runs beside the
  // saturation rather than after it
  logic      [ NBIN-2:0] reach;
  logic      [BIN_W-1:0] bin;
  bin_mode_t             bin_mode;

  always_comb begin
    scaled_t lvl;
    for (int b = 0; b < NBIN - 1; b++) begin
      reach[b] = s3_adapt_q;
      for (int p = 0; p < NSS_MAX; p++) begin
        lvl = s3_sum_q[p][SUM_W-1:LVL_SHIFT];
        if (s3_active_q[p] && lvl < s3_floor_q[b]) begin
          reach[b] = 1'b0;
        end
      end
    end
    bin = '0;
    for (int b = 0; b < NBIN - 1; b++) begin
      if (reach[b]) begin
        bin = BIN_W'(b + 1);
      end
    end
    bin_mode = s3_bin_mode_q[bin];
  end

  // ---------------------------------------------------------------------------
  // Entry register: shift and saturate
  // ---------------------------------------------------------------------------
  // The slot table takes a write enable of its own, kept apart from the
  // store's
  (* keep *) logic slot_valid_q;

  // Q1^H arrives already rounded, three cycles behind the R words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qrd_chst_wr_valid <= 1'b0;
      slot_valid_q      <= 1'b0;
    end else begin
      qrd_chst_wr_valid <= s3_valid_q;
      slot_valid_q      <= s3_valid_q;
    end
  end

  assign qrd_vin_slot_valid = slot_valid_q;

  always_ff @(posedge clk) begin
    logic signed [SCALED_W-1:0] lvl;
    qrd_chst_wr_ctx             <= s3_tag_q.ctx;
    qrd_chst_wr_addr            <= s3_tag_q.addr;
    qrd_chst_wr_last            <= s3_tag_q.last;
    qrd_chst_wr_entry.tmode.bin <= bin;
    qrd_chst_wr_entry.tmode.k   <= bin_mode.k;
    qrd_chst_wr_entry.tmode.m   <= bin_mode.m;
    qrd_chst_wr_entry.lat.perm  <= s3_tag_q.perm;
    qrd_chst_wr_entry.lat.mods  <= s3_tag_q.mods;
    qrd_chst_wr_entry.lat.roff  <= '0;
    for (int p = 0; p < NSS_MAX; p++) begin
      lvl = s3_sum_q[p][SUM_W-1:LVL_SHIFT];
      if (lvl < 0) begin
        qrd_chst_wr_entry.lat.rdiag[p] <= '0;
      end else if (lvl > RD_MAX) begin
        qrd_chst_wr_entry.lat.rdiag[p] <= RD_MAX[RD_W-1:0];
      end else begin
        qrd_chst_wr_entry.lat.rdiag[p] <= lvl[RD_W-1:0];
      end
    end
    for (int n = 0; n < NOFF; n++) begin
      for (int a = 0; a < 2; a++) begin
        lvl = s3_sum_q[NSS_MAX+2*n+a][SUM_W-1:LVL_SHIFT];
        if (lvl < RO_MIN) begin
          lvl = RO_MIN;
        end else if (lvl > RO_MAX) begin
          lvl = RO_MAX;
        end
        if (a == 0) begin
          qrd_chst_wr_entry.lat.roff[n].re <= lvl[RO_W-1:0];
        end else begin
          qrd_chst_wr_entry.lat.roff[n].im <= lvl[RO_W-1:0];
        end
      end
    end
    qrd_chst_wr_entry.qh <= q_in_q;
  end

  // ---------------------------------------------------------------------------
  // Slot table write
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    qrd_vin_slot_ctx  <= s3_tag_q.ctx;
    qrd_vin_slot_tone <= TONE_W'(s3_tag_q.addr - s3_base_q);
    qrd_vin_slot_two  <= bin_mode.two;
  end

endmodule
