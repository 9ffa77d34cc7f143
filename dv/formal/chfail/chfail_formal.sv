// =============================================================================
// chfail_formal.sv : formal harness of the write events and failed generations
// =============================================================================

module chfail_formal
  import dmd_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    chan_tvalid,
    input logic       [CHAN_DATA_W-1:0]            chan_tdata,
    input logic                                    chan_tlast,
    input logic       [CHAN_USER_W-1:0]            chan_tuser,
    input ctx_mode_t  [       NCTX-1:0]            regs_mode_active,
    input ctx_mode_t  [       NCTX-1:0]            regs_mode_shadow,
    input logic       [       NCTX-1:0]            regs_arm,
    input logic       [       NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input logic                                    regs_chin_busy,
    input logic       [       NCTX-1:0]            vin_chin_idle,
    input logic                                    qrd_chst_wr_valid,
    input logic       [      CTX_W-1:0]            qrd_chst_wr_ctx,
    input logic       [     ADDR_W-1:0]            qrd_chst_wr_addr,
    input logic                                    qrd_chst_wr_last,
    input entry_t                                  qrd_chst_wr_entry,
    input logic                                    vin_chst_fail_valid,
    input logic       [      CTX_W-1:0]            vin_chst_fail_ctx,
    input logic       [      GEN_W-1:0]            vin_chst_fail_gen,
    input logic                                    vin_chst_rd_en,
    input logic       [     ADDR_W-1:0]            vin_chst_rd_addr
);

  logic                                   chan_tready;
  logic       [ NCTX-1:0]                 chin_pending;
  logic                                   chin_commit_valid;
  logic       [CTX_W-1:0]                 chin_commit_ctx;
  logic       [GEN_W-1:0]                 chin_commit_gen;
  logic                                   chin_error_valid;
  logic       [CTX_W-1:0]                 chin_error_ctx;
  logic       [GEN_W-1:0]                 chin_error_gen;
  logic                                   chin_regs_err_chan;
  logic                                   chin_regs_err_mode;
  logic                                   chin_qrd_valid;
  qrd_tone_t                              chin_qrd_tone;
  entry_t                                 chst_vin_rd_entry;
  ctx_state_e [ NCTX-1:0]                 chst_state;
  logic       [ NCTX-1:0][GEN_W-1:0]      chst_gen;
  logic       [ NCTX-1:0]                 chst_fail_valid;
  logic       [ NCTX-1:0][GEN_W-1:0]      chst_fail_gen;
  logic                                   chst_regs_complete;

  dmd_chin u_chin (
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
      .regs_chin_busy    (regs_chin_busy),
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

  dmd_chst u_chst (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qrd_chst_wr_valid     (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx       (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr      (qrd_chst_wr_addr),
      .qrd_chst_wr_last      (qrd_chst_wr_last),
      .qrd_chst_wr_entry     (qrd_chst_wr_entry),
      .chin_pending          (chin_pending),
      .chin_commit_valid     (chin_commit_valid),
      .chin_commit_ctx       (chin_commit_ctx),
      .chin_commit_gen       (chin_commit_gen),
      .chin_error_valid      (chin_error_valid),
      .chin_error_ctx        (chin_error_ctx),
      .chin_error_gen        (chin_error_gen),
      .vin_chst_fail_valid   (vin_chst_fail_valid),
      .vin_chst_fail_ctx     (vin_chst_fail_ctx),
      .vin_chst_fail_gen     (vin_chst_fail_gen),
      .vin_chst_rd_en        (vin_chst_rd_en),
      .vin_chst_rd_addr      (vin_chst_rd_addr),
      .chst_vin_rd_entry     (chst_vin_rd_entry),
      .chst_state            (chst_state),
      .chst_gen              (chst_gen),
      .chst_fail_valid       (chst_fail_valid),
      .chst_fail_gen         (chst_fail_gen),
      .chst_regs_complete    (chst_regs_complete)
  );

  // ---------------------------------------------------------------------------
  // Reference from the interface document
  // ---------------------------------------------------------------------------
  logic                            ref_commit_valid;
  logic                            ref_error_valid;
  logic [CTX_W-1:0]                ref_event_ctx;
  logic [GEN_W-1:0]                ref_event_gen;
  logic                            ref_no_beat;
  logic [ NCTX-1:0]                ref_fail_valid;
  logic [ NCTX-1:0][GEN_W-1:0]     ref_fail_gen;

  dmd_chfail_ref u_ref (
      .clk                (clk),
      .rst_n              (rst_n),
      .chan_tvalid        (chan_tvalid),
      .chan_tready        (chan_tready),
      .chan_tuser         (chan_tuser),
      .chan_tlast         (chan_tlast),
      .regs_mode_active   (regs_mode_active),
      .regs_mode_shadow   (regs_mode_shadow),
      .regs_arm           (regs_arm),
      .regs_arm_gen       (regs_arm_gen),
      .regs_chin_busy     (regs_chin_busy),
      .chst_state         (chst_state),
      .vin_chin_idle      (vin_chin_idle),
      .chin_qrd_valid     (chin_qrd_valid),
      .chin_qrd_ctx       (chin_qrd_tone.ctx),
      .qrd_chst_wr_valid  (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx    (qrd_chst_wr_ctx),
      .vin_chst_fail_valid(vin_chst_fail_valid),
      .vin_chst_fail_ctx  (vin_chst_fail_ctx),
      .vin_chst_fail_gen  (vin_chst_fail_gen),
      .ref_commit_valid   (ref_commit_valid),
      .ref_error_valid    (ref_error_valid),
      .ref_event_ctx      (ref_event_ctx),
      .ref_event_gen      (ref_event_gen),
      .ref_no_beat        (ref_no_beat),
      .ref_fail_valid     (ref_fail_valid),
      .ref_fail_gen       (ref_fail_gen)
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
  // Environment
  // ---------------------------------------------------------------------------
  // The QR unit writes only tones it holds. The register block changes the
  // modes and ARM only at the end of a cycle that flags a write or follows a
  // commit or error, as in the channel input harness.
  ctx_mode_t [NCTX-1:0]            shadow_prev_q;
  ctx_mode_t [NCTX-1:0]            active_prev_q;
  logic      [NCTX-1:0]            arm_prev_q;
  logic      [NCTX-1:0][GEN_W-1:0] arm_gen_prev_q;
  logic                            busy_prev_q;
  logic                            event_prev_q;

  always_ff @(posedge clk) begin
    shadow_prev_q  <= regs_mode_shadow;
    active_prev_q  <= regs_mode_active;
    arm_prev_q     <= regs_arm;
    arm_gen_prev_q <= regs_arm_gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_prev_q  <= 1'b1;
      event_prev_q <= 1'b1;
    end else begin
      busy_prev_q  <= regs_chin_busy;
      event_prev_q <= chin_commit_valid || chin_error_valid;
    end
  end

  always_comb begin
    if (qrd_chst_wr_valid) begin
      assume (u_ref.tones_q[qrd_chst_wr_ctx] != '0);
    end
    for (int c = 0; c < NCTX; c++) begin
      assume (u_ref.tones_q[c] < 64);
    end
    if (rst_n && started_q && !busy_prev_q && !event_prev_q) begin
      assume (regs_mode_shadow == shadow_prev_q);
      assume (regs_arm == arm_prev_q);
      assume (regs_arm_gen == arm_gen_prev_q);
    end
    if (rst_n && started_q && !event_prev_q) begin
      assume (regs_mode_active == active_prev_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Commits and write errors in the cycles the document gives, for the
      // write's context and generation
      assert (chin_commit_valid == ref_commit_valid);
      assert (chin_error_valid == ref_error_valid);
      if (chin_commit_valid) begin
        assert (chin_commit_ctx == ref_event_ctx && chin_commit_gen == ref_event_gen);
      end
      if (chin_error_valid) begin
        assert (chin_error_ctx == ref_event_ctx && chin_error_gen == ref_event_gen);
      end

      // No beat while a write is pending or between two errors
      if (ref_no_beat) begin
        assert (!chan_tready);
      end

      // Failed generation of every context
      for (int c = 0; c < NCTX; c++) begin
        assert (chst_fail_valid[c] == ref_fail_valid[c]);
        if (ref_fail_valid[c]) begin
          assert (chst_fail_gen[c] == ref_fail_gen[c]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that close the induction
  // ---------------------------------------------------------------------------
  // Reference states by the channel input's write states: idle, pending,
  // streaming, dropping, and failing a cycle ahead of an error
  localparam logic [2:0] WR_OF_REF[6] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd4, 3'd4};

  always_comb begin
    if (rst_n) begin
      assert (u_chin.state_q == WR_OF_REF[u_ref.state_q]);
      assert (u_ref.state_q <= 3'd5);
      assert (u_chin.wr_ctx_q == u_ref.ctx_q && u_chin.wr_gen_q == u_ref.gen_q);
      assert (u_chin.mode_ok_q == u_ref.mode_ok_q);
      assert (u_chin.first_done_q == u_ref.one_beat);
      if (u_ref.state_q == 3'd1) begin
        assert (u_chin.first_last_q == u_ref.first_last_q);
        assert (u_chin.exp_tone_q == TONE_W'(NSS_MAX == 1));
        assert (int'(u_chin.exp_beat_q) == int'(NSS_MAX > 1));
        assert (u_chin.check_valid_q == (u_ref.pend_prev_q && !u_ref.busy_prev_q && !u_ref.event_prev_q));
        if (u_ref.pend_prev_q) begin
          assert (u_chin.par_last_tone_q == TONE_W'(u_ref.length_q - 1'b1));
          assert (u_chin.first_bad_q == (u_ref.first_last_q != u_ref.one_beat));
        end
      end
      if (u_ref.state_q == 3'd2) begin
        assert (u_chin.exp_tone_q == u_ref.tone_q);
        assert (u_chin.exp_beat_q == u_ref.beat_q);
        assert (u_chin.par_last_tone_q == u_ref.last_tone_q);
        assert (int'(u_ref.beat_q) < NSS_MAX);
        assert (u_ref.tone_q <= u_ref.last_tone_q);
      end
      assert (u_ref.busy_prev_q == busy_prev_q);
      for (int c = 0; c < NCTX; c++) begin
        assert (u_chin.qcnt_q[c] == u_ref.tones_q[c]);
      end
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_event_inv
    always_comb begin
      if (rst_n) begin
        assert (u_chst.g_ctx[c].event_q == u_ref.event_ctx_prev_q[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic expiry_after_event;

  assign expiry_after_event = vin_chst_fail_valid && u_ref.event_ctx_prev_q[vin_chst_fail_ctx];

  always_comb begin
    if (rst_n) begin
      cover (ref_commit_valid);
      cover (ref_error_valid && chin_regs_err_mode);
      cover (ref_error_valid && u_ref.event_prev_q && chin_regs_err_chan);
      cover (ref_commit_valid && u_ref.state_q == 3'd5);
      cover (u_ref.state_q == 3'd4);
      cover (ref_fail_valid[1] && chst_state[1] == CTX_EMPTY);
      cover (expiry_after_event);
      cover (ref_commit_valid && vin_chst_fail_valid && vin_chst_fail_ctx == ref_event_ctx);
    end
  end

endmodule
