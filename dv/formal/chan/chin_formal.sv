// =============================================================================
// chin_formal.sv : formal harness of the channel input
// =============================================================================

module chin_formal
  import dmd_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    chan_tvalid,
    input logic       [          127:0]            chan_tdata,
    input logic                                    chan_tlast,
    input logic       [CHAN_USER_W-1:0]            chan_tuser,
    input ctx_mode_t  [       NCTX-1:0]            regs_mode_active,
    input ctx_mode_t  [       NCTX-1:0]            regs_mode_shadow,
    input logic       [       NCTX-1:0]            regs_arm,
    input logic       [       NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input ctx_state_e [       NCTX-1:0]            chst_state,
    input logic       [       NCTX-1:0]            vin_chin_idle,
    input logic                                    qrd_chst_wr_valid,
    input logic       [      CTX_W-1:0]            qrd_chst_wr_ctx
);

  localparam int CNT_W = 8;

  // Write states of the channel input, by value
  localparam logic [2:0] WR_PEND = 3'd1;
  localparam logic [2:0] WR_STREAM = 3'd2;

  logic                  chan_tready;
  logic      [ NCTX-1:0] chin_pending;
  logic                  chin_commit_valid;
  logic      [CTX_W-1:0] chin_commit_ctx;
  logic      [GEN_W-1:0] chin_commit_gen;
  logic                  chin_error_valid;
  logic      [CTX_W-1:0] chin_error_ctx;
  logic      [GEN_W-1:0] chin_error_gen;
  logic                  chin_regs_err_chan;
  logic                  chin_regs_err_mode;
  logic                  chin_qrd_valid;
  qrd_tone_t             chin_qrd_tone;

  dmd_chin u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .chan_tvalid       (chan_tvalid),
      .chan_tready       (chan_tready),
      .chan_tdata        (chan_tdata),
      .chan_tlast        (chan_tlast),
      .chan_tuser        (chan_tuser),
      .regs_mode_active  (regs_mode_active),
      .regs_mode_shadow  (regs_mode_shadow),
      .regs_arm          (regs_arm),
      .regs_arm_gen      (regs_arm_gen),
      .chst_state        (chst_state),
      .vin_chin_idle     (vin_chin_idle),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .chin_pending      (chin_pending),
      .chin_commit_valid (chin_commit_valid),
      .chin_commit_ctx   (chin_commit_ctx),
      .chin_commit_gen   (chin_commit_gen),
      .chin_error_valid  (chin_error_valid),
      .chin_error_ctx    (chin_error_ctx),
      .chin_error_gen    (chin_error_gen),
      .chin_regs_err_chan(chin_regs_err_chan),
      .chin_regs_err_mode(chin_regs_err_mode),
      .chin_qrd_valid    (chin_qrd_valid),
      .chin_qrd_tone     (chin_qrd_tone)
  );

  // ---------------------------------------------------------------------------
  // Start from reset, keep it released
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ---------------------------------------------------------------------------
  // Tones in the QR unit, counted apart from the design
  // ---------------------------------------------------------------------------
  logic [ NCTX-1:0][CNT_W-1:0] tones_q;
  logic [CNT_W-1:0]            since_fire_q;
  logic                        fired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tones_q      <= '0;
      since_fire_q <= '0;
      fired_q      <= 1'b0;
    end else begin
      for (int c = 0; c < NCTX; c++) begin
        tones_q[c] <= tones_q[c]
            + CNT_W'(chin_qrd_valid && chin_qrd_tone.ctx == CTX_W'(c))
            - CNT_W'(qrd_chst_wr_valid && qrd_chst_wr_ctx == CTX_W'(c));
      end
      if (chin_qrd_valid) begin
        since_fire_q <= '0;
        fired_q      <= 1'b1;
      end else if (since_fire_q != '1) begin
        since_fire_q <= since_fire_q + 1'b1;
      end
    end
  end

  // The QR unit writes only tones it holds, and never overflows the count
  always_comb begin
    if (qrd_chst_wr_valid) begin
      assume (tones_q[qrd_chst_wr_ctx] != '0);
    end
    for (int c = 0; c < NCTX; c++) begin
      assume (tones_q[c] < CNT_W'(64));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Commit only on a visible flag, an idle context and no tone in the QR unit
      if (chin_commit_valid) begin
        assert (chin_pending[chin_commit_ctx]);
        assert (vin_chin_idle[chin_commit_ctx]);
        assert (tones_q[chin_commit_ctx] == '0);
      end
      assert (!(chin_commit_valid && chin_error_valid));
      assert (chin_error_valid == (chin_regs_err_chan || chin_regs_err_mode));
      assert ((chin_pending & (chin_pending - 1'b1)) == '0);
      if (|chin_pending) begin
        assert (!chan_tready);
      end

      // Internal invariants that close the induction
      for (int c = 0; c < NCTX; c++) begin
        assert (tones_q[c] == CNT_W'(u_dut.qcnt_q[c]));
      end
      if (!fired_q || since_fire_q >= CNT_W'(3)) begin
        assert (u_dut.space_q == '0);
      end else begin
        assert (u_dut.space_q == 2'(CNT_W'(3) - since_fire_q));
      end
      assert (chin_pending == ((u_dut.state_q == WR_PEND) ? NCTX'(1) << u_dut.wr_ctx_q : '0));
      if (u_dut.state_q == WR_PEND) begin
        assert (u_dut.asm_full_q == (NSS_MAX == 1));
        assert (u_dut.asm_tone_q == '0);
      end
      if (u_dut.state_q == WR_STREAM) begin
        assert (u_dut.exp_tone_q <= u_dut.par_last_tone_q);
      end
      if (u_dut.state_q == WR_STREAM || (u_dut.asm_full_q && u_dut.state_q != WR_PEND)) begin
        assert (int'(u_dut.par_base_q) + int'(u_dut.par_last_tone_q) < TONES);
      end
      if (u_dut.asm_full_q && u_dut.state_q != WR_PEND) begin
        assert (u_dut.asm_tone_q <= u_dut.par_last_tone_q);
      end

      // One tone every four cycles at most, inside the store
      if (chin_qrd_valid) begin
        assert (!fired_q || since_fire_q >= CNT_W'(3));
        assert (int'(chin_qrd_tone.addr) < TONES);
      end
    end
  end

endmodule
