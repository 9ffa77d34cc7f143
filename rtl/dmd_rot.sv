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

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int Y_EXT_W = H_W + 1;
  localparam int ACC_W = Q_W + H_W + 3;
  localparam int TERM_ROWS = 2 * Y_EXT_W + 1;
  localparam int SUM_ROWS = 2 * NRX;
  localparam int ROUND_SH = Q_F - C_F;
  localparam int SHIFT_W = ACC_W - ROUND_SH;
  localparam logic [ACC_W-1:0] ROUND_HALF = ACC_W'(1) << (ROUND_SH - 1);
  localparam logic signed [SHIFT_W-1:0] C_HI = SHIFT_W'((64'sd1 <<< (C_W - 1)) - 1);
  localparam logic signed [SHIFT_W-1:0] C_LO = -SHIFT_W'(64'sd1 <<< (C_W - 1));

  typedef logic [ACC_W-1:0] row_t;
  typedef logic signed [Y_EXT_W-1:0] y_ext_t;

  // Carry-save form of one complex term: a sum row and a carry row
  typedef struct packed {
    row_t sum_row;
    row_t carry_row;
  } csa_t;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------

  // Sum with a parallel-prefix carry network
  function automatic row_t fast_add(row_t a, row_t b);
    row_t generate_bits;
    row_t propagate_bits;
    row_t half_sum;
    half_sum       = a ^ b;
    generate_bits  = a & b;
    propagate_bits = half_sum;
    for (int distance = 1; distance < ACC_W; distance = distance * 2) begin
      for (int i = ACC_W - 1; i >= distance; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-distance]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-distance];
      end
    end
    return half_sum ^ {generate_bits[ACC_W-2:0], 1'b0};
  endfunction

  // Rows of q * y for a signed y: the sign bit of y weighs negative, so its
  // row holds ~q and a correction row adds the missing one
  function automatic void signed_rows(input logic signed [Q_W-1:0] q, input y_ext_t y,
                                      output row_t rows[Y_EXT_W], output row_t correction);
    row_t q_ext;
    q_ext = ACC_W'(q);
    for (int i = 0; i < Y_EXT_W - 1; i++) begin
      rows[i] = y[i] ? (q_ext << i) : '0;
    end
    rows[Y_EXT_W-1] = y[Y_EXT_W-1] ? (~q_ext << (Y_EXT_W - 1)) : '0;
    correction = y[Y_EXT_W-1] ? (ACC_W'(1) << (Y_EXT_W - 1)) : '0;
  endfunction

  // q_a * y_a + q_b * y_b (+ rounding half) reduced to carry-save form
  function automatic csa_t term_rows(input logic signed [Q_W-1:0] q_a, input y_ext_t y_a,
                                     input logic signed [Q_W-1:0] q_b, input y_ext_t y_b,
                                     input logic round);
    row_t rows      [TERM_ROWS];
    row_t next      [TERM_ROWS];
    row_t rows_a    [  Y_EXT_W];
    row_t rows_b    [  Y_EXT_W];
    row_t correct_a;
    row_t correct_b;
    int   count;
    int   kept;
    csa_t result;
    signed_rows(q_a, y_a, rows_a, correct_a);
    signed_rows(q_b, y_b, rows_b, correct_b);
    for (int i = 0; i < Y_EXT_W; i++) begin
      rows[i]         = rows_a[i];
      rows[Y_EXT_W+i] = rows_b[i];
    end
    // Both corrections sit on one bit and the rounding half below it, so a
    // half adder folds the three into one row
    rows[2*Y_EXT_W] = ((correct_a & correct_b) << 1) | (correct_a ^ correct_b) |
        (round ? ROUND_HALF : '0);
    count = TERM_ROWS;
    while (count > 2) begin
      kept = 0;
      for (int i = 0; i < TERM_ROWS; i++) begin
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
    result.sum_row   = rows[0];
    result.carry_row = rows[1];
    return result;
  endfunction

  // Sum of the carry-save terms of all antennas
  function automatic row_t antenna_sum(input csa_t [NRX-1:0] terms);
    row_t rows  [SUM_ROWS];
    row_t next  [SUM_ROWS];
    int   count;
    int   kept;
    for (int r = 0; r < NRX; r++) begin
      rows[2*r]   = terms[r].sum_row;
      rows[2*r+1] = terms[r].carry_row;
    end
    count = SUM_ROWS;
    while (count > 2) begin
      kept = 0;
      for (int i = 0; i < SUM_ROWS; i++) begin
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
    return fast_add(rows[0], rows[1]);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  logic                                           s1_valid_q;
  slot_meta_t                                     s1_meta_q;
  lattice_t                                       s1_lat_q;
  // One copy of y per position keeps the fanout into the product rows low
  y_ext_t     [NSS_MAX-1:0][    NRX-1:0]          s1_y_re_q;
  y_ext_t     [NSS_MAX-1:0][    NRX-1:0]          s1_y_im_q;
  y_ext_t     [NSS_MAX-1:0][    NRX-1:0]          s1_y_im_neg_q;
  // Q1^H is kept once per output axis for the same reason
  qh_t        [        1:0][NSS_MAX-1:0][NRX-1:0] s1_qh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= vin_rot_meta.valid;
    end
  end

  // y comes from registers a cycle ahead of the store data, so its negation
  // is formed here
  always_ff @(posedge clk) begin
    if (vin_rot_meta.valid) begin
      s1_meta_q <= vin_rot_meta;
      s1_lat_q  <= vin_rot_entry.lat;
      s1_qh_q   <= {2{vin_rot_entry.qh}};
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int r = 0; r < NRX; r++) begin
          s1_y_re_q[p][r]     <= Y_EXT_W'(vin_rot_y[r].re);
          s1_y_im_q[p][r]     <= Y_EXT_W'(vin_rot_y[r].im);
          s1_y_im_neg_q[p][r] <= -Y_EXT_W'(vin_rot_y[r].im);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: product rows of each complex term, rounding in antenna 0
  // ---------------------------------------------------------------------------
  logic                                   s2_valid_q;
  slot_meta_t                             s2_meta_q;
  lattice_t                               s2_lat_q;
  csa_t       [NSS_MAX-1:0][1:0][NRX-1:0] s2_term_q;
  csa_t       [NSS_MAX-1:0][1:0][NRX-1:0] s2_term;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int r = 0; r < NRX; r++) begin
        s2_term[p][0][r] = term_rows(s1_qh_q[0][p][r].re, s1_y_re_q[p][r], s1_qh_q[0][p][r].im,
                                     s1_y_im_neg_q[p][r], r == 0);
        s2_term[p][1][r] = term_rows(s1_qh_q[1][p][r].re, s1_y_im_q[p][r], s1_qh_q[1][p][r].im,
                                     s1_y_re_q[p][r], r == 0);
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
      s2_term_q <= s2_term;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: antenna sum
  // ---------------------------------------------------------------------------
  logic                          s3_valid_q;
  slot_meta_t                    s3_meta_q;
  lattice_t                      s3_lat_q;
  row_t       [NSS_MAX-1:0][1:0] s3_acc_q;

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
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a = 0; a < 2; a++) begin
          s3_acc_q[p][a] <= antenna_sum(s2_term_q[p][a]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: shift and saturation, root record
  // ---------------------------------------------------------------------------
  logic                          s4_valid_q;
  slot_meta_t                    s4_meta_q;
  lattice_t                      s4_lat_q;
  cterm_t     [NSS_MAX-1:0][1:0] s4_c_q;
  cterm_t     [NSS_MAX-1:0][1:0] s4_c;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        logic signed [SHIFT_W-1:0] shifted;
        shifted = SHIFT_W'($signed(s3_acc_q[p][a]) >>> ROUND_SH);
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
