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
    output logic                   qrd_chst_wr_valid,
    output logic      [ CTX_W-1:0] qrd_chst_wr_ctx,
    output logic      [ADDR_W-1:0] qrd_chst_wr_addr,
    output logic                   qrd_chst_wr_last,
    output entry_t                 qrd_chst_wr_entry
);

  // Cycle, counted from row 0 at the array input, in which position p
  // finishes and the entry is complete
  localparam int ROWS_SPAN = ROW_LAST * STEP_LAT;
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
  logic [1:0] frame_phase_q;
  logic [FRAME-1:0] frame_at;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase_q <= '0;
    end else begin
      frame_phase_q <= frame_phase_q + 2'd1;
    end
  end

  for (genvar f = 0; f < FRAME; f++) begin : g_frame_at
    assign frame_at[f] = frame_phase_q == 2'(f);
  end

  // ---------------------------------------------------------------------------
  // Norms and ordering
  // ---------------------------------------------------------------------------
  logic                   front_h_valid;
  hrows_t                 front_h;
  logic                   front_valid;
  hrow_t                  front_row;
  logic     [SIGMA_W-1:0] front_sigma;
  qrd_tag_t               front_tag;

  dmd_qrd_front u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_frame_start(frame_at[0]),
      .front_frame_next (frame_at[FRAME-1]),
      .chin_qrd_valid   (chin_qrd_valid),
      .chin_qrd_tone    (chin_qrd_tone),
      .front_h_valid    (front_h_valid),
      .front_h          (front_h),
      .front_valid      (front_valid),
      .front_row        (front_row),
      .front_sigma      (front_sigma),
      .front_tag        (front_tag)
  );

  // ---------------------------------------------------------------------------
  // Rows 1 to 3, each one step behind the previous
  // ---------------------------------------------------------------------------
  // The rows wait unpermuted from the zeroing stage on, and the permutation of
  // their tone is tapped from a frame-rate line one cycle before each row is
  // due, so a register can apply it
  localparam int H_PHASE = (PHASE_T0 + FRAME - (FRONT_LAT - 1) % FRAME) % FRAME;

  logic   [NRX_MAX-1:0]                   row_valid;
  hrows_t                             row_data;
  logic   [NRX_MAX-1:0]                   perm_tap_valid;
  logic   [NRX_MAX-1:0][NSS_MAX-1:0][1:0] perm_tap;

  assign row_valid[0]      = front_valid;
  assign row_data[0]       = front_row;
  assign perm_tap_valid[0] = front_valid;
  assign perm_tap[0]       = front_tag.perm;

  for (genvar r = 1; r < NRX_MAX; r++) begin : g_row_delay
    localparam int TAP = (r * STEP_LAT - 2) / FRAME;
    localparam int TAP_PREV = (r == 1) ? -1 : ((r - 1) * STEP_LAT - 2) / FRAME;

    logic  line_valid;
    hrow_t line_data;
    logic  row_valid_q;
    hrow_t row_q;

    dmd_qrd_delay #(
        .WIDTH($bits(perm_tap[r])),
        .DELAY(FRAME * (TAP - TAP_PREV))
    ) u_perm_delay (
        .clk            (clk),
        .rst_n          (rst_n),
        .delay_strobe   (frame_at[PHASE_T0]),
        .delay_valid_in (perm_tap_valid[r-1]),
        .delay_data_in  (perm_tap[r-1]),
        .delay_valid_out(perm_tap_valid[r]),
        .delay_data_out (perm_tap[r])
    );

    dmd_qrd_delay #(
        .WIDTH(HROW_W),
        .DELAY(FRONT_LAT - 2 + r * STEP_LAT)
    ) u_row_delay (
        .clk            (clk),
        .rst_n          (rst_n),
        .delay_strobe   (frame_at[H_PHASE]),
        .delay_valid_in (front_h_valid),
        .delay_data_in  (front_h[r]),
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
      for (int p = 0; p < NSS_MAX; p++) begin
        row_q[p] <= '0;
        for (int j = 0; j < NSS_MAX; j++) begin
          if (perm_tap[r][p] == 2'(j)) begin
            row_q[p] <= line_data[j];
          end
        end
      end
    end

    assign row_valid[r] = row_valid_q;
    assign row_data[r]  = row_q;
  end

  // ---------------------------------------------------------------------------
  // Array input: the frame phase selects the row
  // ---------------------------------------------------------------------------
  // Row r of a tone reaches the array r * STEP_LAT cycles after row 0, and
  // STEP_LAT is 3 modulo 4, so row r owns the phase PHASE_T0 - r
  logic      [1:0] in_row;
  logic            in_valid;
  qrd_meta_t       in_meta;
  rrow_t           in_u;
  zrow_t           in_v;

  assign in_row   = 2'(PHASE_T0) - frame_phase_q;
  assign in_valid = row_valid[in_row];

  always_comb begin
    in_meta.row = in_row;
    for (int k = 0; k < NSS_MAX; k++) begin
      in_u[k].re = RW_W'(row_data[in_row][k].re) <<< RW_F;
      in_u[k].im = RW_W'(row_data[in_row][k].im) <<< RW_F;
    end
    for (int c = 0; c < NRX_MAX; c++) begin
      in_v[c].re = (2'(c) == in_row) ? ZW_W'(1) <<< ZW_F : '0;
      in_v[c].im = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sigma of the tone, tapped where each position meets row 0
  // ---------------------------------------------------------------------------
  // One shift line that moves once per frame. Position p starts its state row
  // STEP_LAT + p * PE_LAT cycles after row 0 enters the array, and reads the
  // stage that holds the tone in that cycle.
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
        .DELAY(FRAME * (TAP - TAP_PREV))
    ) u_sigma_delay (
        .clk            (clk),
        .rst_n          (rst_n),
        .delay_strobe   (frame_at[PHASE_T0]),
        .delay_valid_in (line_valid),
        .delay_data_in  (line_data),
        .delay_valid_out(sigma_tap_valid[p]),
        .delay_data_out (sigma_tap[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Givens array
  // ---------------------------------------------------------------------------
  logic      [  NSS_MAX:0] pe_valid;
  qrd_meta_t [  NSS_MAX:0] pe_meta;
  rrow_t     [  NSS_MAX:0] pe_u;
  zrow_t     [  NSS_MAX:0] pe_v;
  rrow_t     [NSS_MAX-1:0] pe_r;
  zrow_t     [NSS_MAX-1:0] pe_z;

  assign pe_valid[0] = in_valid;
  assign pe_meta[0]  = in_meta;
  assign pe_u[0]     = in_u;
  assign pe_v[0]     = in_v;

  for (genvar p = 0; p < NSS_MAX; p++) begin : g_pe
    dmd_qrd_pe #(
        .POS(p)
    ) u_pe (
        .clk         (clk),
        .rst_n       (rst_n),
        .pe_valid_in (pe_valid[p]),
        .pe_meta_in  (pe_meta[p]),
        .pe_sigma_in (sigma_tap[p]),
        .pe_u_in     (pe_u[p]),
        .pe_v_in     (pe_v[p]),
        .pe_valid_out(pe_valid[p+1]),
        .pe_meta_out (pe_meta[p+1]),
        .pe_u_out    (pe_u[p+1]),
        .pe_v_out    (pe_v[p+1]),
        .pe_r_out    (pe_r[p]),
        .pe_z_out    (pe_z[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Finished state rows, held until the last position finishes
  // ---------------------------------------------------------------------------
  // The Z row of a position is rounded into Q1^H as soon as it leaves the
  // array, so it waits in the narrower store format
  logic  [NSS_MAX-1:0] done_valid;
  logic  [NSS_MAX-1:0] done_z_valid;
  rrow_t [NSS_MAX-1:0] done_r;
  qrow_t [NSS_MAX-1:0] done_q;

  for (genvar p = 0; p < NSS_MAX; p++) begin : g_done
    logic  pe_final;
    logic  round_valid_q;
    qrow_t round_q;

    assign pe_final = pe_valid[p+1] && (pe_meta[p+1].row == 2'(ROW_LAST));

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
      // Rounding drops the low bits
      logic signed [   QSUM_W-1:0] sum;
      // verilator lint_on UNUSEDSIGNAL
      logic signed [QSCALED_W-1:0] level;
      for (int c = 0; c < NRX_MAX; c++) begin
        for (int a = 0; a < 2; a++) begin
          sum   = QSUM_W'(a == 0 ? pe_z[p][c].re : pe_z[p][c].im) + QSUM_W'(1 << (QSHIFT - 1));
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

    // The output stage takes Q1^H three cycles after R, two cycles after the
    // rounding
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
      assign done_r[p]       = pe_r[p];
      assign done_q[p]       = round_hold_q[Q_HOLD-1];
    end else begin : g_held
      localparam int FINISH = ROWS_SPAN + (p + 1) * PE_LAT;
      localparam int STROBE_PHASE = (PHASE_T0 + FINISH) % FRAME;
      localparam int STROBE_Q_PHASE = (PHASE_T0 + FINISH + 1) % FRAME;

      dmd_qrd_delay #(
          .WIDTH($bits(rrow_t)),
          .DELAY(DONE_LAT - FINISH)
      ) u_done_r_delay (
          .clk            (clk),
          .rst_n          (rst_n),
          .delay_strobe   (frame_at[STROBE_PHASE]),
          .delay_valid_in (pe_final),
          .delay_data_in  (pe_r[p]),
          .delay_valid_out(done_valid[p]),
          .delay_data_out (done_r[p])
      );

      dmd_qrd_delay #(
          .WIDTH($bits(qrow_t)),
          .DELAY(DONE_LAT - FINISH + Q_HOLD)
      ) u_done_q_delay (
          .clk            (clk),
          .rst_n          (rst_n),
          .delay_strobe   (frame_at[STROBE_Q_PHASE]),
          .delay_valid_in (round_valid_q),
          .delay_data_in  (round_q),
          .delay_valid_out(done_z_valid[p]),
          .delay_data_out (done_q[p])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Tag of the tone, one cycle ahead of the entry
  // ---------------------------------------------------------------------------
  logic     tag_valid;
  qrd_tag_t tag;

  dmd_qrd_delay #(
      .WIDTH(TAG_W),
      .DELAY(DONE_LAT - 1)
  ) u_tag_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .delay_strobe   (frame_at[PHASE_T0]),
      .delay_valid_in (front_valid),
      .delay_data_in  (front_tag),
      .delay_valid_out(tag_valid),
      .delay_data_out (tag)
  );

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  dmd_qrd_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .out_valid_in     (done_valid[NSS_MAX-1]),
      .out_r_in         (done_r),
      .out_q_in         (done_q),
      .out_tag_in       (tag),
      .qrd_chst_wr_valid(qrd_chst_wr_valid),
      .qrd_chst_wr_ctx  (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr (qrd_chst_wr_addr),
      .qrd_chst_wr_last (qrd_chst_wr_last),
      .qrd_chst_wr_entry(qrd_chst_wr_entry)
  );

  // verilator lint_off UNUSEDSIGNAL
  // The row leaving the last position is fully annihilated, row 0 reaches
  // the array through the front, and the held valids are checked by the
  // bound checker only
  logic unused_tail;
  assign unused_tail = ^{pe_u[NSS_MAX], pe_v[NSS_MAX], done_valid, done_z_valid, tag_valid,
                         sigma_tap_valid, perm_tap_valid, front_h[0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
