// =============================================================================
// dmd_qrd_front.sv : QR input, column norms and ordering
// =============================================================================

module dmd_qrd_front
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    front_frame_next,
    input  logic                    chin_qrd_valid,
    input  qrd_tone_t               chin_qrd_tone,
    output logic                    front_h_valid,
    output hrows_t                  front_h,
    output logic      [NRX_MAX-1:0] front_h_live,
    output logic                    front_valid,
    output logic                    front_live,
    output hrow_t                   front_row,
    output logic      [SIGMA_W-1:0] front_sigma,
    output qrd_tag_t                front_tag
);

  localparam int MAG_W = H_W;
  localparam int HALF_W = MAG_W / 2;
  localparam int PART_W = MAG_W + HALF_W;
  localparam int SQ_W = 2 * MAG_W;
  localparam int PAIR_W = SQ_W + 1;
  localparam int NTERM = 2 * NRX_MAX;
  // Antennas summed by each half, as two chained adds at most
  localparam int HALF_RX = (NRX_MAX + 1) / 2;
  localparam int HALF_TERMS = 4;
  // Input word groups: the tone fields, then each stream's antennas by fours
  localparam int GROUP_RX = 4;
  localparam int RX_GROUPS = (NRX_MAX + GROUP_RX - 1) / GROUP_RX;
  localparam int IN_COPIES = 1 + NSS_MAX * RX_GROUPS;

  typedef logic [NSS_MAX-1:0][NTERM-1:0][MAG_W-1:0] mags_t;
  typedef logic [NSS_MAX-1:0][NTERM-1:0][PART_W-1:0] parts_t;
  typedef logic [NSS_MAX-1:0][NTERM-1:0][SQ_W-1:0] squares_t;
  typedef logic [NSS_MAX-1:0][NTERM/2-1:0][PAIR_W-1:0] pairs_t;
  typedef logic [NSS_MAX-1:0][1:0][NORM_W-1:0] halves_t;
  typedef logic [NSS_MAX-1:0][NORM_W-1:0] norms_t;
  typedef logic [NSS_MAX-1:0][POS_W-1:0] positions_t;

  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [ADDR_W-1:0]     addr;
    logic                  last;
    logic [NSS_W-1:0]      nss;
    logic [3:0][MOD_W-1:0] mods;
    logic [SIGMA_W-1:0]    sigma;
  } carry_t;

  if (HALF_RX > HALF_TERMS) begin : g_half_check
    $error("a half of the norm sum takes four antennas at most");
  end

  // ---------------------------------------------------------------------------
  // Input hold until the frame starts
  // ---------------------------------------------------------------------------
  // The take and launch enables are registers decided a cycle ahead. Every
  // word group has its own copy of the hold state, so no enable register loads
  // more than a few hundred flops. Copies fed alike would be merged by
  // synthesis, so each copy runs on its own state.
  logic      [IN_COPIES-1:0] in_pending_q;
  logic      [IN_COPIES-1:0] in_pending_d;
  logic      [IN_COPIES-1:0] in_take_q;
  logic      [IN_COPIES-1:0] in_launch_q;
  qrd_tone_t                 in_tone_q;

  for (genvar g = 0; g < IN_COPIES; g++) begin : g_hold
    assign in_pending_d[g] = chin_qrd_valid || (in_pending_q[g] && !in_launch_q[g]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_pending_q[g] <= 1'b0;
        in_take_q[g]    <= 1'b1;
        in_launch_q[g]  <= 1'b0;
      end else begin
        in_pending_q[g] <= in_pending_d[g];
        in_take_q[g]    <= !in_pending_d[g] || front_frame_next;
        in_launch_q[g]  <= in_pending_d[g] && front_frame_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take_q[0]) begin
      in_tone_q.ctx   <= chin_qrd_tone.ctx;
      in_tone_q.addr  <= chin_qrd_tone.addr;
      in_tone_q.last  <= chin_qrd_tone.last;
      in_tone_q.nss   <= chin_qrd_tone.nss;
      in_tone_q.nrx   <= chin_qrd_tone.nrx;
      in_tone_q.mods  <= chin_qrd_tone.mods;
      in_tone_q.sigma <= chin_qrd_tone.sigma;
    end
    for (int j = 0; j < NSS_MAX; j++) begin
      for (int r = 0; r < NRX_MAX; r++) begin
        if (in_take_q[1+j*RX_GROUPS+r/GROUP_RX]) begin
          in_tone_q.h[j][r] <= chin_qrd_tone.h[j][r];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: column and row zeroing and magnitudes
  // ---------------------------------------------------------------------------
  logic                 s1_valid_q;
  carry_t               s1_carry_q;
  hrows_t               s1_h_q;
  logic   [NRX_MAX-1:0] s1_live_q;
  mags_t                s1_mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_launch_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (in_launch_q[0]) begin
      s1_carry_q.ctx   <= in_tone_q.ctx;
      s1_carry_q.addr  <= in_tone_q.addr;
      s1_carry_q.last  <= in_tone_q.last;
      s1_carry_q.nss   <= in_tone_q.nss;
      s1_carry_q.mods  <= in_tone_q.mods;
      s1_carry_q.sigma <= in_tone_q.sigma;
      for (int r = 0; r < NRX_MAX; r++) begin
        s1_live_q[r] <= NRX_W'(r) < in_tone_q.nrx;
      end
    end
    for (int j = 0; j < NSS_MAX; j++) begin
      for (int r = 0; r < NRX_MAX; r++) begin
        if (in_launch_q[1+j*RX_GROUPS+r/GROUP_RX]) begin
          if (NSS_W'(j) < in_tone_q.nss && NRX_W'(r) < in_tone_q.nrx) begin
            s1_h_q[r][j] <= in_tone_q.h[j][r];
            s1_mag_q[j][2*r]   <= MAG_W'(in_tone_q.h[j][r].re[H_W-1] ? -in_tone_q.h[j][r].re
                                                                       : in_tone_q.h[j][r].re);
            s1_mag_q[j][2*r+1] <= MAG_W'(in_tone_q.h[j][r].im[H_W-1] ? -in_tone_q.h[j][r].im
                                                                       : in_tone_q.h[j][r].im);
          end else begin
            s1_h_q[r][j]       <= '0;
            s1_mag_q[j][2*r]   <= '0;
            s1_mag_q[j][2*r+1] <= '0;
          end
        end
      end
    end
  end

  // Later rows leave for their hold lines, only row 0 rides with the norms
  assign front_h_valid = s1_valid_q;
  assign front_h       = s1_h_q;
  assign front_h_live  = s1_live_q;

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: squares, split over two stages
  // ---------------------------------------------------------------------------
  logic     s2_valid_q;
  carry_t   s2_carry_q;
  logic     s2_live_q;
  hrow_t    s2_row_q;
  parts_t   s2_hi_q;
  parts_t   s2_lo_q;
  logic     s3_valid_q;
  carry_t   s3_carry_q;
  logic     s3_live_q;
  hrow_t    s3_row_q;
  squares_t s3_sq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_carry_q <= s1_carry_q;
    s2_live_q  <= s1_live_q[0];
    s2_row_q   <= s1_h_q[0];
    s3_carry_q <= s2_carry_q;
    s3_live_q  <= s2_live_q;
    s3_row_q   <= s2_row_q;
    for (int j = 0; j < NSS_MAX; j++) begin
      for (int t = 0; t < NTERM; t++) begin
        s2_hi_q[j][t] <= PART_W'(s1_mag_q[j][t]) * PART_W'(s1_mag_q[j][t][MAG_W-1:HALF_W]);
        s2_lo_q[j][t] <= PART_W'(s1_mag_q[j][t]) * PART_W'(s1_mag_q[j][t][HALF_W-1:0]);
        s3_sq_q[j][t] <= (SQ_W'(s2_hi_q[j][t]) << HALF_W) + SQ_W'(s2_lo_q[j][t]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 6: antenna sums, halves, column norms
  // ---------------------------------------------------------------------------
  logic    s4_valid_q;
  carry_t  s4_carry_q;
  logic    s4_live_q;
  hrow_t   s4_row_q;
  pairs_t  s4_pair_q;
  logic    s5_valid_q;
  carry_t  s5_carry_q;
  logic    s5_live_q;
  hrow_t   s5_row_q;
  halves_t s5_half_q;
  logic    s6_valid_q;
  carry_t  s6_carry_q;
  logic    s6_live_q;
  hrow_t   s6_row_q;
  norms_t  s6_norm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s4_carry_q <= s3_carry_q;
    s4_live_q  <= s3_live_q;
    s4_row_q   <= s3_row_q;
    s5_carry_q <= s4_carry_q;
    s5_live_q  <= s4_live_q;
    s5_row_q   <= s4_row_q;
    s6_carry_q <= s5_carry_q;
    s6_live_q  <= s5_live_q;
    s6_row_q   <= s5_row_q;
    for (int j = 0; j < NSS_MAX; j++) begin
      for (int q = 0; q < NTERM / 2; q++) begin
        s4_pair_q[j][q] <= PAIR_W'(s3_sq_q[j][2*q]) + PAIR_W'(s3_sq_q[j][2*q+1]);
      end
      for (int half = 0; half < 2; half++) begin
        logic [HALF_TERMS-1:0][NORM_W-1:0] term;
        term = '0;
        for (int a = 0; a < HALF_RX; a++) begin
          if (half * HALF_RX + a < NRX_MAX) begin
            term[a] = NORM_W'(s4_pair_q[j][half*HALF_RX+a]);
          end
        end
        s5_half_q[j][half] <= (term[0] + term[1]) + (term[2] + term[3]);
      end
      s6_norm_q[j] <= s5_half_q[j][0] + s5_half_q[j][1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: positions
  // ---------------------------------------------------------------------------
  logic       s7_valid_q;
  carry_t     s7_carry_q;
  logic       s7_live_q;
  hrow_t      s7_row_q;
  positions_t s7_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s7_carry_q <= s6_carry_q;
    s7_live_q  <= s6_live_q;
    s7_row_q   <= s6_row_q;
    for (int j = 0; j < NSS_MAX; j++) begin
      logic [POS_W-1:0] rank;
      rank = '0;
      for (int k = 0; k < NSS_MAX; k++) begin
        if (k != j && NSS_W'(k) < s6_carry_q.nss
            && (s6_norm_q[k] < s6_norm_q[j] || (s6_norm_q[k] == s6_norm_q[j] && k < j))) begin
          rank = rank + 1'b1;
        end
      end
      if (NSS_W'(j) < s6_carry_q.nss) begin
        s7_pos_q[j] <= POS_W'(NSS_MAX - int'(s6_carry_q.nss)) + rank;
      end else begin
        s7_pos_q[j] <= POS_W'(j - int'(s6_carry_q.nss));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: permutation
  // ---------------------------------------------------------------------------
  logic                   s8_valid_q;
  logic                   s8_live_q;
  hrow_t                  s8_row_q;
  qrd_tag_t               s8_tag_q;
  logic     [SIGMA_W-1:0] s8_sigma_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s8_valid_q <= 1'b0;
    end else begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s8_live_q     <= s7_live_q;
    s8_sigma_q    <= s7_carry_q.sigma;
    s8_tag_q.ctx  <= s7_carry_q.ctx;
    s8_tag_q.addr <= s7_carry_q.addr;
    s8_tag_q.last <= s7_carry_q.last;
    s8_tag_q.nss  <= s7_carry_q.nss;
    for (int p = 0; p < NSS_MAX; p++) begin
      s8_tag_q.perm[p] <= '0;
      s8_tag_q.mods[p] <= '0;
      s8_row_q[p]      <= '0;
      for (int j = 0; j < NSS_MAX; j++) begin
        if (s7_pos_q[j] == POS_W'(p)) begin
          s8_tag_q.perm[p] <= POS_W'(j);
          if (NSS_W'(j) < s7_carry_q.nss) begin
            s8_tag_q.mods[p] <= s7_carry_q.mods[j];
          end
          s8_row_q[p] <= s7_row_q[j];
        end
      end
    end
  end

  assign front_valid = s8_valid_q;
  assign front_live  = s8_live_q;
  assign front_row   = s8_row_q;
  assign front_sigma = s8_sigma_q;
  assign front_tag   = s8_tag_q;

endmodule
