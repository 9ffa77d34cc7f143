// =============================================================================
// dmd_rot.sv : Q1^H y rotation and root survivor
// =============================================================================

module dmd_rot
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slot_meta_t                 vin_rot_meta,
    input logic       [ROT_LOADS-1:0] vin_rot_load,
    input cpx16_t     [  NRX_MAX-1:0] vin_rot_y,
    input entry_t                     vin_rot_entry,

    output slot_meta_t           rot_stage_meta,
    output lattice_t             rot_stage_lat,
    output surv_t      [PAR-1:0] rot_stage_surv
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int GROUPS = (NRX_MAX + 3) / 4;
  localparam int LANES = 4 * GROUPS;
  localparam int Y_LO_W = H_W / 2;
  localparam int Y_HI_W = H_W - Y_LO_W;
  localparam int PROD_W = Q_W + Y_LO_W;
  localparam int PART_W = PROD_W + 1;
  localparam int GROUP_W = PART_W + 2;
  localparam int SUM_W = GROUP_W + ((GROUPS > 1) ? 1 : 0);
  localparam int ROUND_SH = Q_F - C_F;
  localparam int LO_KEEP_W = SUM_W - Y_LO_W;
  localparam int TOTAL_W = SUM_W + 1;
  localparam int SHIFT_W = TOTAL_W - (ROUND_SH - Y_LO_W);
  localparam logic signed [TOTAL_W-1:0] ROUND_HALF = TOTAL_W'(1) <<< (ROUND_SH - Y_LO_W - 1);
  localparam logic signed [SHIFT_W-1:0] C_HI = SHIFT_W'((64'sd1 <<< (C_W - 1)) - 1);
  localparam logic signed [SHIFT_W-1:0] C_LO = -SHIFT_W'(64'sd1 <<< (C_W - 1));

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LO_KEEP_W-1:0] lo_keep_t;

  // y splits into an unsigned low half and a signed high half, so each
  // product of a multiply is one half as wide
  typedef struct packed {
    logic signed [Y_HI_W-1:0] hi;
    logic signed [Y_LO_W:0]   lo;
  } y_half_t;

  function automatic y_half_t split(logic signed [H_W-1:0] value);
    y_half_t result;
    result.hi = value[H_W-1:Y_LO_W];
    result.lo = {1'b0, value[Y_LO_W-1:0]};
    return result;
  endfunction

  // Four antennas in two add levels, lanes past NRX_MAX as zero
  function automatic group_t group_sum(part_t [LANES-1:0] parts, int group);
    return (group_t'(parts[4*group]) + group_t'(parts[4*group+1])) +
        (group_t'(parts[4*group+2]) + group_t'(parts[4*group+3]));
  endfunction

  function automatic part_t [LANES-1:0] widen(part_t [NRX_MAX-1:0] parts);
    part_t [LANES-1:0] result;
    result = '0;
    result[NRX_MAX-1:0] = parts;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  logic                                               s1_valid_q;
  // Each stream's stage 2 products load on a valid copy of their own, so one
  // enable drives under a thousand flops. Synthesis would merge the copies,
  // so they are kept.
  (* keep *)
  logic       [NSS_MAX-1:0]                           s1_stream_valid_q;
  slot_meta_t                                         s1_meta_q;
  lattice_t                                           s1_lat_q;
  qh_t        [NSS_MAX-1:0][NRX_MAX-1:0]              s1_qh_q;
  // y is registered once per position and axis, so each copy feeds only its
  // own products
  (* keep *)
  cpx16_t     [NSS_MAX-1:0][        1:0][NRX_MAX-1:0] s1_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q        <= 1'b0;
      s1_stream_valid_q <= '0;
    end else begin
      s1_valid_q        <= vin_rot_meta.valid;
      s1_stream_valid_q <= {NSS_MAX{vin_rot_meta.valid}};
    end
  end

  // K, M and the bin of the entry reach the stages in the slot meta
  logic unused_tmode;
  assign unused_tmode = ^vin_rot_entry.tmode;

  // Each stream's inputs and the slot fields load on copies of the valid of
  // their own, so no enable drives a thousand flops
  always_ff @(posedge clk) begin
    if (vin_rot_load[NSS_MAX]) begin
      s1_meta_q <= vin_rot_meta;
      s1_lat_q  <= vin_rot_entry.lat;
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      if (vin_rot_load[p]) begin
        s1_qh_q[p] <= vin_rot_entry.qh[p];
        s1_y_q[p]  <= {2{vin_rot_y}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: half products, one sum per antenna
  // ---------------------------------------------------------------------------
  part_t      [NSS_MAX-1:0][1:0][NRX_MAX-1:0] s2_lo;
  part_t      [NSS_MAX-1:0][1:0][NRX_MAX-1:0] s2_hi;
  logic                                       s2_valid_q;
  // Stream copies
  (* keep *)
  logic       [NSS_MAX-1:0]                   s2_stream_valid_q;
  slot_meta_t                                 s2_meta_q;
  lattice_t                                   s2_lat_q;
  part_t      [NSS_MAX-1:0][1:0][NRX_MAX-1:0] s2_lo_q;
  part_t      [NSS_MAX-1:0][1:0][NRX_MAX-1:0] s2_hi_q;

  // Re: q.re y.re - q.im y.im, Im: q.re y.im + q.im y.re
  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int r = 0; r < NRX_MAX; r++) begin
        qh_t     q;
        y_half_t y_re[2];
        y_half_t y_im[2];
        q = s1_qh_q[p][r];
        for (int a = 0; a < 2; a++) begin
          y_re[a] = split(s1_y_q[p][a][r].re);
          y_im[a] = split(s1_y_q[p][a][r].im);
        end

        s2_lo[p][0][r] = part_t'(q.re * y_re[0].lo) - part_t'(q.im * y_im[0].lo);
        s2_lo[p][1][r] = part_t'(q.re * y_im[1].lo) + part_t'(q.im * y_re[1].lo);
        s2_hi[p][0][r] = part_t'(q.re * y_re[0].hi) - part_t'(q.im * y_im[0].hi);
        s2_hi[p][1][r] = part_t'(q.re * y_im[1].hi) + part_t'(q.im * y_re[1].hi);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q        <= 1'b0;
      s2_stream_valid_q <= '0;
    end else begin
      s2_valid_q        <= s1_valid_q;
      s2_stream_valid_q <= s1_stream_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_meta_q <= s1_meta_q;
      s2_lat_q  <= s1_lat_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NSS_MAX; p++) begin
      if (s1_stream_valid_q[p]) begin
        s2_lo_q[p] <= s2_lo[p];
        s2_hi_q[p] <= s2_hi[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sums of four antennas
  // ---------------------------------------------------------------------------
  logic                                      s3_valid_q;
  slot_meta_t                                s3_meta_q;
  lattice_t                                  s3_lat_q;
  group_t     [NSS_MAX-1:0][1:0][GROUPS-1:0] s3_lo;
  group_t     [NSS_MAX-1:0][1:0][GROUPS-1:0] s3_hi;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        for (int g = 0; g < GROUPS; g++) begin
          s3_lo[p][a][g] = group_sum(widen(s2_lo_q[p][a]), g);
          s3_hi[p][a][g] = group_sum(widen(s2_hi_q[p][a]), g);
        end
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
    end
  end

  // ---------------------------------------------------------------------------
  // Antenna sums: the stage 3 registers, or one more stage past four antennas
  // ---------------------------------------------------------------------------
  // The low sum's bits below the high half's weight have nothing to carry
  // into, so only its upper bits are kept, and only once all groups are in
  logic                          sum_valid;
  slot_meta_t                    sum_meta;
  lattice_t                      sum_lat;
  lo_keep_t   [NSS_MAX-1:0][1:0] sum_lo;
  sum_t       [NSS_MAX-1:0][1:0] sum_hi;

  if (GROUPS == 1) begin : g_narrow
    lo_keep_t [NSS_MAX-1:0][1:0] s3_lo_keep_q;
    sum_t     [NSS_MAX-1:0][1:0] s3_hi_q;

    always_ff @(posedge clk) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        if (s2_stream_valid_q[p]) begin
          for (int a = 0; a < 2; a++) begin
            s3_lo_keep_q[p][a] <= s3_lo[p][a][0][SUM_W-1:Y_LO_W];
            s3_hi_q[p][a]      <= s3_hi[p][a][0];
          end
        end
      end
    end

    assign sum_valid = s3_valid_q;
    assign sum_meta  = s3_meta_q;
    assign sum_lat   = s3_lat_q;
    assign sum_lo    = s3_lo_keep_q;
    assign sum_hi    = s3_hi_q;
  end else begin : g_wide
    group_t     [NSS_MAX-1:0][1:0][GROUPS-1:0] s3_lo_q;
    group_t     [NSS_MAX-1:0][1:0][GROUPS-1:0] s3_hi_q;
    logic                                      s4_valid_q;
    slot_meta_t                                s4_meta_q;
    lattice_t                                  s4_lat_q;
    lo_keep_t   [NSS_MAX-1:0][1:0]             s4_lo_q;
    sum_t       [NSS_MAX-1:0][1:0]             s4_hi_q;

    always_ff @(posedge clk) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        if (s2_stream_valid_q[p]) begin
          s3_lo_q[p] <= s3_lo[p];
          s3_hi_q[p] <= s3_hi[p];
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
        for (int p = 0; p < NSS_MAX; p++) begin
          for (int a = 0; a < 2; a++) begin
            /* verilator lint_off UNUSEDSIGNAL */
            sum_t lo_sum;
            /* verilator lint_on UNUSEDSIGNAL */
            lo_sum = sum_t'(s3_lo_q[p][a][0]) + sum_t'(s3_lo_q[p][a][1]);
            s4_lo_q[p][a] <= lo_sum[SUM_W-1:Y_LO_W];
            s4_hi_q[p][a] <= sum_t'(s3_hi_q[p][a][0]) + sum_t'(s3_hi_q[p][a][1]);
          end
        end
      end
    end

    assign sum_valid = s4_valid_q;
    assign sum_meta  = s4_meta_q;
    assign sum_lat   = s4_lat_q;
    assign sum_lo    = s4_lo_q;
    assign sum_hi    = s4_hi_q;
  end

  // ---------------------------------------------------------------------------
  // Last stage: halves joined, rounding and saturation, root record
  // ---------------------------------------------------------------------------
  logic                          out_valid_q;
  slot_meta_t                    out_meta_q;
  lattice_t                      out_lat_q;
  cterm_t     [NSS_MAX-1:0][1:0] out_c_q;
  cterm_t     [NSS_MAX-1:0][1:0] out_c;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        logic signed [TOTAL_W-1:0] total;
        logic signed [SHIFT_W-1:0] shifted;
        total   = TOTAL_W'(sum_hi[p][a]) + TOTAL_W'(sum_lo[p][a]) + ROUND_HALF;
        shifted = SHIFT_W'(total >>> (ROUND_SH - Y_LO_W));
        if (shifted > C_HI) begin
          out_c[p][a] = C_HI[C_W-1:0];
        end else if (shifted < C_LO) begin
          out_c[p][a] = C_LO[C_W-1:0];
        end else begin
          out_c[p][a] = shifted[C_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      out_meta_q <= sum_meta;
      out_lat_q  <= sum_lat;
      out_c_q    <= out_c;
    end
  end

  always_comb begin
    rot_stage_meta          = out_meta_q;
    rot_stage_meta.valid    = out_valid_q;
    rot_stage_lat           = out_lat_q;
    rot_stage_surv          = '0;
    rot_stage_surv[0].valid = out_valid_q && !out_meta_q.second;
    rot_stage_surv[0].c     = out_c_q;
  end

endmodule
