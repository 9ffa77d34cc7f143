// =============================================================================
// dmd_qrd.sv : sorted MMSE QR decomposition, one tone per frame
// =============================================================================

module dmd_qrd
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   chin_qrd_valid,
    input  qrd_tone_t              chin_qrd_tone,
    input  qrd_mode_t [  NCTX-1:0] regs_qrd_mode,
    output logic                   qrd_chst_wr_valid,
    output logic      [ CTX_W-1:0] qrd_chst_wr_ctx,
    output logic      [ADDR_W-1:0] qrd_chst_wr_addr,
    output logic                   qrd_chst_wr_last,
    output entry_t                 qrd_chst_wr_entry,
    output logic                   qrd_vin_slot_valid,
    output logic      [ CTX_W-1:0] qrd_vin_slot_ctx,
    output logic      [TONE_W-1:0] qrd_vin_slot_tone,
    output logic                   qrd_vin_slot_two
);

  // Last row and entry done, from row 0 at the array input
  localparam int ROWS_SPAN = row_arrival(ROW_LAST);
  localparam int DONE_LAT = ROWS_SPAN + NSS_MAX * PE_LAT;

  localparam int HROW_W = $bits(cpx16_t) * NSS_MAX;
  localparam int QSHIFT = ZW_F - Q_F;
  localparam int QSUM_W = ZW_W + 1;
  localparam int QSCALED_W = QSUM_W - QSHIFT;
  localparam logic signed [QSCALED_W-1:0] Q_MAX = QSCALED_W'((1 << (Q_W - 1)) - 1);
  localparam logic signed [QSCALED_W-1:0] Q_MIN = -QSCALED_W'(1 << (Q_W - 1));
  localparam int TAG_W = $bits(qrd_tag_t);
  localparam int Q_HOLD = 2;

  // ---------------------------------------------------------------------------
  // Frame phase
  // ---------------------------------------------------------------------------
  // One-hot rings. The front and every element column have a copy of their
  // own, and each delay line keeps its own copies, so no strobe register
  // loads more than STROBE_LOAD flops.
  logic [FRAME-1:0]            frame_at_q;
  logic [NELEM-1:0][FRAME-1:0] col_frame_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_at_q <= FRAME'(1);
      for (int e = 0; e < NELEM; e++) begin
        col_frame_at_q[e] <= FRAME'(1);
      end
    end else begin
      frame_at_q <= {frame_at_q[FRAME-2:0], frame_at_q[FRAME-1]};
      for (int e = 0; e < NELEM; e++) begin
        col_frame_at_q[e] <= {col_frame_at_q[e][FRAME-2:0], col_frame_at_q[e][FRAME-1]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Norms and ordering
  // ---------------------------------------------------------------------------
  logic                   front_h_valid;
  hrows_t                 front_h;
  logic     [NRX_MAX-1:0] front_h_live;
  logic                   front_valid;
  logic                   front_live;
  hrow_t                  front_row;
  logic     [SIGMA_W-1:0] front_sigma;
  qrd_tag_t               front_tag;

  dmd_qrd_front u_front (
      .clk             (clk),
      .rst_n           (rst_n),
      .front_frame_next(frame_at_q[FRAME-1]),
      .chin_qrd_valid  (chin_qrd_valid),
      .chin_qrd_tone   (chin_qrd_tone),
      .front_h_valid   (front_h_valid),
      .front_h         (front_h),
      .front_h_live    (front_h_live),
      .front_valid     (front_valid),
      .front_live      (front_live),
      .front_row       (front_row),
      .front_sigma     (front_sigma),
      .front_tag       (front_tag)
  );

  // ---------------------------------------------------------------------------
  // Later rows
  // ---------------------------------------------------------------------------
  // The rows wait unpermuted, and the permutation is tapped one cycle before
  // each row is due, so a register can apply it
  localparam int H_PHASE = (PHASE_T0 + FRAME - (FRONT_LAT - 1) % FRAME) % FRAME;

  logic   [NRX_MAX-1:0]                         row_valid;
  logic   [NRX_MAX-1:0]                         row_live;
  hrows_t                                       row_data;
  logic   [NRX_MAX-1:0]                         perm_tap_valid;
  logic   [NRX_MAX-1:0][NSS_MAX-1:0][POS_W-1:0] perm_tap;

  assign row_valid[0]      = front_valid;
  assign row_live[0]       = front_live;
  assign row_data[0]       = front_row;
  assign perm_tap_valid[0] = front_valid;
  assign perm_tap[0]       = front_tag.perm;

  for (genvar r = 1; r < NRX_MAX; r++) begin : g_row_delay
    localparam int DUE = row_arrival(r);
    localparam int TAP = (DUE - 2) / FRAME;
    localparam int TAP_PREV = (r == 1) ? -1 : (row_arrival(r - 1) - 2) / FRAME;

    logic             line_valid;
    logic  [HROW_W:0] line_data;
    logic             row_valid_q;
    logic             row_live_q;
    hrow_t            row_q;

    dmd_qrd_delay #(
        .WIDTH($bits(perm_tap[r])),
        .DELAY(FRAME * (TAP - TAP_PREV)),
        .PHASE(PHASE_T0)
    ) u_perm_delay (
        .clk            (clk),
        .rst_n          (rst_n),
        .delay_valid_in (perm_tap_valid[r-1]),
        .delay_data_in  (perm_tap[r-1]),
        .delay_valid_out(perm_tap_valid[r]),
        .delay_data_out (perm_tap[r])
    );

    dmd_qrd_delay #(
        .WIDTH(HROW_W + 1),
        .DELAY(FRONT_LAT - 2 + DUE),
        .PHASE(H_PHASE)
    ) u_row_delay (
        .clk            (clk),
        .rst_n          (rst_n),
        .delay_valid_in (front_h_valid),
        .delay_data_in  ({front_h_live[r], front_h[r]}),
        .delay_valid_out(line_valid),
        .delay_data_out (line_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_valid_q <= 1'b0;
      end else begin
        row_valid_q <= line_valid;
      end
    end

    always_ff @(posedge clk) begin
      row_live_q <= line_data[HROW_W];
      for (int p = 0; p < NSS_MAX; p++) begin
        row_q[p] <= '0;
        for (int j = 0; j < NSS_MAX; j++) begin
          if (perm_tap[r][p] == POS_W'(j)) begin
            row_q[p] <= line_data[j*$bits(cpx16_t)+:$bits(cpx16_t)];
          end
        end
      end
    end

    assign row_valid[r] = row_valid_q;
    assign row_live[r]  = row_live_q;
    assign row_data[r]  = row_q;
  end

  // ---------------------------------------------------------------------------
  // Element column inputs
  // ---------------------------------------------------------------------------
  // Each row of a column owns one phase of the frame
  logic      [NELEM-1:0] col_valid;
  qrd_meta_t [NELEM-1:0] col_meta;
  rrow_t     [NELEM-1:0] col_u;
  zrow_t     [NELEM-1:0] col_v;

  for (genvar e = 0; e < NELEM; e++) begin : g_col
    localparam int ROWS = (NRX_MAX - ELEM_ROWS * e < ELEM_ROWS) ? NRX_MAX - ELEM_ROWS * e
                                                                  : ELEM_ROWS;

    logic [ROWS-1:0] slot_at;

    for (genvar i = 0; i < ROWS; i++) begin : g_slot
      localparam int PHASE = (PHASE_T0 + row_arrival(ELEM_ROWS * e + i)) % FRAME;
      assign slot_at[i] = col_frame_at_q[e][PHASE];
    end

    always_comb begin
      col_valid[e] = 1'b0;
      col_meta[e]  = '0;
      col_u[e]     = '0;
      col_v[e]     = '0;
      for (int i = 0; i < ROWS; i++) begin
        if (slot_at[i]) begin
          col_valid[e]     = row_valid[ELEM_ROWS*e+i];
          col_meta[e].row  = ROW_W'(ELEM_ROWS * e + i);
          col_meta[e].live = row_live[ELEM_ROWS*e+i];
          for (int k = 0; k < NSS_MAX; k++) begin
            col_u[e][k].re = RW_W'(row_data[ELEM_ROWS*e+i][k].re) <<< RW_F;
            col_u[e][k].im = RW_W'(row_data[ELEM_ROWS*e+i][k].im) <<< RW_F;
          end
          col_v[e][ELEM_ROWS*e+i].re = ZW_W'(1) <<< ZW_F;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sigma taps
  // ---------------------------------------------------------------------------
  // Element (p, 0) takes sigma STEP_LAT + p * PE_LAT cycles after row 0
  logic [NSS_MAX-1:0]              sigma_tap_valid;
  logic [NSS_MAX-1:0][SIGMA_W-1:0] sigma_tap;

  for (genvar p = 0; p < NSS_MAX; p++) begin : g_sigma
    localparam int TAP = (STEP_LAT + p * PE_LAT - 1) / FRAME;
    localparam int TAP_PREV = (p == 0) ? -1 : (STEP_LAT + (p - 1) * PE_LAT - 1) / FRAME;

    logic               line_valid;
    logic [SIGMA_W-1:0] line_data;

    if (p == 0) begin : g_first
      assign line_valid = front_valid;
      assign line_data  = front_sigma;
    end else begin : g_next
      assign line_valid = sigma_tap_valid[p-1];
      assign line_data  = sigma_tap[p-1];
    end

    dmd_qrd_delay #(
        .WIDTH(SIGMA_W),
        .DELAY(FRAME * (TAP - TAP_PREV)),
        .PHASE(PHASE_T0)
    ) u_sigma_delay (
        .clk            (clk),
        .rst_n          (rst_n),
        .delay_valid_in (line_valid),
        .delay_data_in  (line_data),
        .delay_valid_out(sigma_tap_valid[p]),
        .delay_data_out (sigma_tap[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Givens array
  // ---------------------------------------------------------------------------
  logic      [NELEM-1:0][  NSS_MAX:0] pe_valid;
  qrd_meta_t [NELEM-1:0][  NSS_MAX:0] pe_meta;
  rrow_t     [NELEM-1:0][  NSS_MAX:0] pe_u;
  zrow_t     [NELEM-1:0][  NSS_MAX:0] pe_v;
  rrow_t     [NELEM-1:0][NSS_MAX-1:0] pe_r;
  zrow_t     [NELEM-1:0][NSS_MAX-1:0] pe_z;

  for (genvar e = 0; e < NELEM; e++) begin : g_elem_col
    assign pe_valid[e][0] = col_valid[e];
    assign pe_meta[e][0]  = col_meta[e];
    assign pe_u[e][0]     = col_u[e];
    assign pe_v[e][0]     = col_v[e];

    for (genvar p = 0; p < NSS_MAX; p++) begin : g_pe
      rrow_t               state_r_in;
      zrow_t               state_z_in;
      logic  [SIGMA_W-1:0] sigma_in;

      if (e == 0) begin : g_first
        assign state_r_in = '0;
        assign state_z_in = '0;
        assign sigma_in   = sigma_tap[p];
      end else begin : g_next
        assign state_r_in = pe_r[e-1][p];
        assign state_z_in = pe_z[e-1][p];
        assign sigma_in   = '0;
      end

      dmd_qrd_pe #(
          .POS (p),
          .ELEM(e)
      ) u_pe (
          .clk          (clk),
          .rst_n        (rst_n),
          .pe_valid_in  (pe_valid[e][p]),
          .pe_meta_in   (pe_meta[e][p]),
          .pe_sigma_in  (sigma_in),
          .pe_state_r_in(state_r_in),
          .pe_state_z_in(state_z_in),
          .pe_u_in      (pe_u[e][p]),
          .pe_v_in      (pe_v[e][p]),
          .pe_valid_out (pe_valid[e][p+1]),
          .pe_meta_out  (pe_meta[e][p+1]),
          .pe_u_out     (pe_u[e][p+1]),
          .pe_v_out     (pe_v[e][p+1]),
          .pe_r_out     (pe_r[e][p]),
          .pe_z_out     (pe_z[e][p])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Finished state rows
  // ---------------------------------------------------------------------------
  // Z is rounded into Q1^H first, so it waits in the narrower format
  logic  [NSS_MAX-1:0] done_valid;
  logic  [NSS_MAX-1:0] done_z_valid;
  rrow_t [NSS_MAX-1:0] done_r;
  qrow_t [NSS_MAX-1:0] done_q;

  for (genvar p = 0; p < NSS_MAX; p++) begin : g_done
    logic  pe_final;
    logic  round_valid_q;
    qrow_t round_q;

    assign pe_final = pe_valid[NELEM-1][p+1] && (pe_meta[NELEM-1][p+1].row == ROW_W'(ROW_LAST));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        round_valid_q <= 1'b0;
      end else begin
        round_valid_q <= pe_final;
      end
    end

    // Q1^H rounding
    always_ff @(posedge clk) begin
      // verilator lint_off UNUSEDSIGNAL
      logic signed [   QSUM_W-1:0] sum;
      // verilator lint_on UNUSEDSIGNAL
      logic signed [QSCALED_W-1:0] level;
      for (int c = 0; c < NRX_MAX; c++) begin
        for (int a = 0; a < 2; a++) begin
          sum   = QSUM_W'(a == 0 ? pe_z[NELEM-1][p][c].re : pe_z[NELEM-1][p][c].im)
                + QSUM_W'(1 << (QSHIFT - 1));
          level = sum[QSUM_W-1:QSHIFT];
          if (level < Q_MIN) begin
            level = Q_MIN;
          end else if (level > Q_MAX) begin
            level = Q_MAX;
          end
          if (a == 0) begin
            round_q[c].re <= level[Q_W-1:0];
          end else begin
            round_q[c].im <= level[Q_W-1:0];
          end
        end
      end
    end

    // Q1^H two cycles behind the rounding
    if (p == NSS_MAX - 1) begin : g_last
      logic  [Q_HOLD-1:0] round_hold_valid_q;
      qrow_t              round_hold_q       [Q_HOLD];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          round_hold_valid_q <= '0;
        end else begin
          round_hold_valid_q[0] <= round_valid_q;
          for (int s = 1; s < Q_HOLD; s++) begin
            round_hold_valid_q[s] <= round_hold_valid_q[s-1];
          end
        end
      end

      always_ff @(posedge clk) begin
        round_hold_q[0] <= round_q;
        for (int s = 1; s < Q_HOLD; s++) begin
          round_hold_q[s] <= round_hold_q[s-1];
        end
      end

      assign done_valid[p]   = pe_final;
      assign done_z_valid[p] = round_hold_valid_q[Q_HOLD-1];
      assign done_r[p]       = pe_r[NELEM-1][p];
      assign done_q[p]       = round_hold_q[Q_HOLD-1];
    end else begin : g_held
      localparam int FINISH = ROWS_SPAN + (p + 1) * PE_LAT;
      localparam int STROBE_PHASE = (PHASE_T0 + FINISH) % FRAME;
      localparam int STROBE_Q_PHASE = (PHASE_T0 + FINISH + 1) % FRAME;

      dmd_qrd_delay #(
          .WIDTH($bits(rrow_t)),
          .DELAY(DONE_LAT - FINISH),
          .PHASE(STROBE_PHASE)
      ) u_done_r_delay (
          .clk            (clk),
          .rst_n          (rst_n),
          .delay_valid_in (pe_final),
          .delay_data_in  (pe_r[NELEM-1][p]),
          .delay_valid_out(done_valid[p]),
          .delay_data_out (done_r[p])
      );

      dmd_qrd_delay #(
          .WIDTH($bits(qrow_t)),
          .DELAY(DONE_LAT - FINISH + Q_HOLD),
          .PHASE(STROBE_Q_PHASE)
      ) u_done_q_delay (
          .clk            (clk),
          .rst_n          (rst_n),
          .delay_valid_in (round_valid_q),
          .delay_data_in  (round_q),
          .delay_valid_out(done_z_valid[p]),
          .delay_data_out (done_q[p])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Tag, one cycle ahead of the entry
  // ---------------------------------------------------------------------------
  logic     tag_valid;
  qrd_tag_t tag;

  dmd_qrd_delay #(
      .WIDTH(TAG_W),
      .DELAY(DONE_LAT - 1),
      .PHASE(PHASE_T0)
  ) u_tag_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .delay_valid_in (front_valid),
      .delay_data_in  (front_tag),
      .delay_valid_out(tag_valid),
      .delay_data_out (tag)
  );

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  dmd_qrd_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .out_valid_in      (done_valid[NSS_MAX-1]),
      .out_r_in          (done_r),
      .out_q_in          (done_q),
      .out_tag_in        (tag),
      .regs_qrd_mode     (regs_qrd_mode),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr  (qrd_chst_wr_addr),
      .qrd_chst_wr_last  (qrd_chst_wr_last),
      .qrd_chst_wr_entry (qrd_chst_wr_entry),
      .qrd_vin_slot_valid(qrd_vin_slot_valid),
      .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
      .qrd_vin_slot_tone (qrd_vin_slot_tone),
      .qrd_vin_slot_two  (qrd_vin_slot_two)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Annihilated rows, handed over state rows and valids for the checker
  logic unused_tail;
  assign unused_tail = ^{pe_u, pe_v, pe_r, pe_z, pe_valid, pe_meta, done_valid, done_z_valid,
                         tag_valid, sigma_tap_valid, perm_tap_valid, front_h[0],
                         front_h_live[0], front_h_valid, perm_tap};
  // verilator lint_on UNUSEDSIGNAL

endmodule
