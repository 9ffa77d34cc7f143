// =============================================================================
// dmd_rot.sv : Q1^H y rotation and root survivor
// =============================================================================

module dmd_rot
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_meta_t           vin_rot_meta,
    input cpx16_t     [NRX-1:0] vin_rot_y,
    input entry_t               vin_rot_entry,

    output slot_meta_t           rot_stage_meta,
    output lattice_t             rot_stage_lat,
    output surv_t      [PAR-1:0] rot_stage_surv,
    output zfpen_t     [PAR-1:0] rot_stage_pen
);

  // Each sample splits into a signed upper byte and an unsigned lower byte
  localparam int Y_LO_W = 8;
  localparam int Y_HI_W = H_W - Y_LO_W;
  localparam int PP_HI_W = Q_W + Y_HI_W;
  localparam int PP_LO_W = Q_W + Y_LO_W + 1;
  localparam int PROD_W = Q_W + H_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int ACC_W = TERM_W + 2;
  localparam int ROUND_SH = Q_F - C_F;
  localparam int SHIFT_W = ACC_W - ROUND_SH;
  localparam logic signed [TERM_W-1:0] ROUND_HALF = TERM_W'(1) <<< (ROUND_SH - 1);
  localparam logic signed [SHIFT_W-1:0] C_HI = SHIFT_W'((64'sd1 <<< (C_W - 1)) - 1);
  localparam logic signed [SHIFT_W-1:0] C_LO = -SHIFT_W'(64'sd1 <<< (C_W - 1));

  typedef logic signed [TERM_W-1:0] term_t;

  typedef struct packed {
    logic signed [PP_HI_W-1:0] hi;
    logic signed [PP_LO_W-1:0] lo;
  } pp_t;

  // Products per position and antenna: re*re, im*im, re*im, im*re
  typedef struct packed {
    pp_t rr;
    pp_t ii;
    pp_t ri;
    pp_t ir;
  } mac_pp_t;

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  logic                              s1_valid_q;
  slot_meta_t                        s1_meta_q;
  lattice_t                          s1_lat_q;
  // One copy of y per position keeps the multiplier input fanout low
  cpx16_t     [NSS_MAX-1:0][NRX-1:0] s1_y_q;
  qh_t        [NSS_MAX-1:0][NRX-1:0] s1_qh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= vin_rot_meta.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (vin_rot_meta.valid) begin
      s1_meta_q <= vin_rot_meta;
      s1_lat_q  <= vin_rot_entry.lat;
      s1_y_q    <= {NSS_MAX{vin_rot_y}};
      s1_qh_q   <= vin_rot_entry.qh;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products
  // ---------------------------------------------------------------------------
  logic                              s2_valid_q;
  slot_meta_t                        s2_meta_q;
  lattice_t                          s2_lat_q;
  mac_pp_t    [NSS_MAX-1:0][NRX-1:0] s2_pp_q;
  mac_pp_t    [NSS_MAX-1:0][NRX-1:0] s2_pp;

  function automatic pp_t half_products(logic signed [Q_W-1:0] q, logic signed [H_W-1:0] y);
    pp_t                      result;
    logic signed [Y_HI_W-1:0] y_hi;
    logic signed [  Y_LO_W:0] y_lo;
    y_hi      = y[H_W-1:Y_LO_W];
    y_lo      = $signed({1'b0, y[Y_LO_W-1:0]});
    result.hi = PP_HI_W'(q) * PP_HI_W'(y_hi);
    result.lo = PP_LO_W'(q) * PP_LO_W'(y_lo);
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int r = 0; r < NRX; r++) begin
        s2_pp[p][r].rr = half_products(s1_qh_q[p][r].re, s1_y_q[p][r].re);
        s2_pp[p][r].ii = half_products(s1_qh_q[p][r].im, s1_y_q[p][r].im);
        s2_pp[p][r].ri = half_products(s1_qh_q[p][r].re, s1_y_q[p][r].im);
        s2_pp[p][r].ir = half_products(s1_qh_q[p][r].im, s1_y_q[p][r].re);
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
      s2_pp_q   <= s2_pp;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: products and complex terms, rounding folded into antenna 0
  // ---------------------------------------------------------------------------
  logic                                   s3_valid_q;
  slot_meta_t                             s3_meta_q;
  lattice_t                               s3_lat_q;
  term_t      [NSS_MAX-1:0][NRX-1:0][1:0] s3_term_q;
  term_t      [NSS_MAX-1:0][NRX-1:0][1:0] s3_term;

  function automatic logic signed [PROD_W-1:0] product(pp_t pp);
    return (PROD_W'(pp.hi) <<< Y_LO_W) + PROD_W'(pp.lo);
  endfunction

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int r = 0; r < NRX; r++) begin
        s3_term[p][r][0] = TERM_W'(product(s2_pp_q[p][r].rr)) - TERM_W'(product(s2_pp_q[p][r].ii)) +
            ((r == 0) ? ROUND_HALF : '0);
        s3_term[p][r][1] = TERM_W'(product(s2_pp_q[p][r].ri)) + TERM_W'(product(s2_pp_q[p][r].ir)) +
            ((r == 0) ? ROUND_HALF : '0);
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
      s3_term_q <= s3_term;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: antenna sum, shift and saturation, root record
  // ---------------------------------------------------------------------------
  logic                          s4_valid_q;
  slot_meta_t                    s4_meta_q;
  lattice_t                      s4_lat_q;
  cterm_t     [NSS_MAX-1:0][1:0] s4_c_q;
  cterm_t     [NSS_MAX-1:0][1:0] s4_c;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        logic signed [  ACC_W-1:0] acc;
        logic signed [SHIFT_W-1:0] shifted;
        acc = (ACC_W'(s3_term_q[p][0][a]) + ACC_W'(s3_term_q[p][1][a])) +
            (ACC_W'(s3_term_q[p][2][a]) + ACC_W'(s3_term_q[p][3][a]));
        shifted = SHIFT_W'(acc >>> ROUND_SH);
        if (shifted > C_HI) begin
          s4_c[p][a] = C_HI[C_W-1:0];
        end else if (shifted < C_LO) begin
          s4_c[p][a] = C_LO[C_W-1:0];
        end else begin
          s4_c[p][a] = shifted[C_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_meta_q <= s3_meta_q;
      s4_lat_q  <= s3_lat_q;
      s4_c_q    <= s4_c;
    end
  end

  always_comb begin
    rot_stage_meta          = s4_meta_q;
    rot_stage_meta.valid    = s4_valid_q;
    rot_stage_lat           = s4_lat_q;
    rot_stage_surv          = '0;
    rot_stage_pen           = '0;
    rot_stage_surv[0].valid = s4_valid_q && !s4_meta_q.second;
    rot_stage_surv[0].c     = s4_c_q;
  end

endmodule
