// =============================================================================
// chin_formal.sv : formal harness of the channel input
// =============================================================================

module chin_formal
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
    input ctx_state_e [       NCTX-1:0]            chst_state,
    input logic       [       NCTX-1:0]            vin_chin_idle,
    input logic                                    qrd_chst_wr_valid,
    input logic       [      CTX_W-1:0]            qrd_chst_wr_ctx
);

  localparam int CNT_W = 8;

  // Write states of the channel input, by value
  localparam logic [2:0] WR_IDLE = 3'd0;
  localparam logic [2:0] WR_PEND = 3'd1;
  localparam logic [2:0] WR_STREAM = 3'd2;
  localparam logic [2:0] WR_DROP = 3'd3;
  localparam logic [2:0] WR_FAIL = 3'd4;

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
  logic                        fire_prev_q;

  // Inputs and the decision of the previous cycle, against which the
  // registered events are checked
  logic [ NCTX-1:0]            idle_prev_q;
  logic                        busy_prev_q;
  logic                        busy_prev2_q;
  logic                        event_prev_q;
  logic                        event_prev2_q;
  logic                        pend_prev_q;
  logic                        pend_prev2_q;
  logic                        decided_q;

  // First beats that are not tone 0, alone or cutting an open write
  logic                        beat_now;
  logic                        other_now;
  logic                        bad_first;
  logic                        bad_cut;
  logic                        tone_prev_q;
  logic                        bad_first_prev_q;
  logic                        bad_cut_prev_q;
  logic                        bad_cut_prev2_q;
  logic [CTX_W-1:0]            bad_ctx_prev_q;
  logic [GEN_W-1:0]            bad_gen_prev_q;
  logic [CTX_W-1:0]            bad_ctx_prev2_q;
  logic [GEN_W-1:0]            bad_gen_prev2_q;
  logic [CTX_W-1:0]            cut_ctx_prev_q;
  logic [GEN_W-1:0]            cut_gen_prev_q;

  assign beat_now = chan_tvalid && chan_tready;
  assign other_now = (chan_tuser[1:0] != u_dut.wr_ctx_q) || (chan_tuser[14:13] != u_dut.wr_gen_q);
  assign bad_first = beat_now && (chan_tuser[12:2] != '0) &&
      ((u_dut.state_q == WR_IDLE) || (u_dut.state_q == WR_DROP && other_now));
  assign bad_cut   = beat_now && (chan_tuser[12:2] != '0) &&
      (u_dut.state_q == WR_STREAM) && other_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_prev_q      <= 1'b0;
      bad_first_prev_q <= 1'b0;
      bad_cut_prev_q   <= 1'b0;
      bad_cut_prev2_q  <= 1'b0;
      bad_ctx_prev_q   <= '0;
      bad_gen_prev_q   <= '0;
      bad_ctx_prev2_q  <= '0;
      bad_gen_prev2_q  <= '0;
      cut_ctx_prev_q   <= '0;
      cut_gen_prev_q   <= '0;
    end else begin
      tone_prev_q      <= beat_now && (chan_tuser[12:2] != '0);
      bad_first_prev_q <= bad_first;
      bad_cut_prev_q   <= bad_cut;
      bad_cut_prev2_q  <= bad_cut_prev_q;
      bad_ctx_prev_q   <= chan_tuser[1:0];
      bad_gen_prev_q   <= chan_tuser[14:13];
      bad_ctx_prev2_q  <= bad_ctx_prev_q;
      bad_gen_prev2_q  <= bad_gen_prev_q;
      cut_ctx_prev_q   <= u_dut.wr_ctx_q;
      cut_gen_prev_q   <= u_dut.wr_gen_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_prev_q   <= '0;
      busy_prev_q   <= 1'b1;
      busy_prev2_q  <= 1'b1;
      event_prev_q  <= 1'b1;
      event_prev2_q <= 1'b1;
      pend_prev_q   <= 1'b0;
      pend_prev2_q  <= 1'b0;
      decided_q     <= 1'b0;
    end else begin
      idle_prev_q   <= vin_chin_idle;
      busy_prev_q   <= regs_chin_busy;
      busy_prev2_q  <= busy_prev_q;
      event_prev_q  <= (chin_commit_valid || chin_error_valid);
      event_prev2_q <= event_prev_q;
      pend_prev_q   <= (u_dut.state_q == WR_PEND);
      pend_prev2_q  <= pend_prev_q;
      decided_q     <= u_dut.commit_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tones_q      <= '0;
      since_fire_q <= '0;
      fired_q      <= 1'b0;
      fire_prev_q  <= 1'b0;
    end else begin
      fire_prev_q <= u_dut.fire_q;
      for (int c = 0; c < NCTX; c++) begin
        tones_q[c] <= tones_q[c]
            + CNT_W'(chin_qrd_valid && chin_qrd_tone.ctx == CTX_W'(c))
            - CNT_W'(qrd_chst_wr_valid && qrd_chst_wr_ctx == CTX_W'(c));
      end
      if (u_dut.fire_q) begin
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
  // Register block contract: modes and ARM change only at the end of a cycle
  // that flags it, and context states leave or enter EMPTY only at an event
  // ---------------------------------------------------------------------------
  ctx_mode_t [NCTX-1:0]            shadow_prev_q;
  ctx_mode_t [NCTX-1:0]            active_prev_q;
  logic      [NCTX-1:0]            arm_prev_q;
  logic      [NCTX-1:0][GEN_W-1:0] arm_gen_prev_q;
  logic      [NCTX-1:0]            empty_prev_q;
  logic      [NCTX-1:0]            empty_now;

  for (genvar c = 0; c < NCTX; c++) begin : g_empty
    assign empty_now[c] = (chst_state[c] == CTX_EMPTY);
  end

  always_ff @(posedge clk) begin
    shadow_prev_q  <= regs_mode_shadow;
    active_prev_q  <= regs_mode_active;
    arm_prev_q     <= regs_arm;
    arm_gen_prev_q <= regs_arm_gen;
    empty_prev_q   <= empty_now;
  end

  always_comb begin
    if (rst_n && started_q && !busy_prev_q && !event_prev_q) begin
      assume (regs_mode_shadow == shadow_prev_q);
      assume (regs_arm == arm_prev_q);
      assume (regs_arm_gen == arm_gen_prev_q);
    end
    if (rst_n && started_q && !event_prev_q) begin
      assume (regs_mode_active == active_prev_q);
      assume (empty_now == empty_prev_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Commit only on a flag visible in the decision cycle, with the context
      // idle, no register write taking effect and no tone in the QR unit. The
      // flag stays up while the event is on the outputs.
      if (chin_commit_valid) begin
        assert (decided_q);
        assert (chin_pending[chin_commit_ctx]);
        assert (idle_prev_q[chin_commit_ctx]);
        assert (!busy_prev_q);
        assert (!busy_prev2_q);
        assert (!event_prev2_q);
        assert (pend_prev2_q);
        assert (tones_q[chin_commit_ctx] == '0);
      end
      assert (!(chin_commit_valid && chin_error_valid));
      assert (chin_error_valid == (chin_regs_err_chan || chin_regs_err_mode));
      assert ((chin_pending & (chin_pending - 1'b1)) == '0);
      if (|chin_pending && !decided_q) begin
        assert (!chan_tready);
      end
      if (decided_q) begin
        assert (chin_commit_valid || chin_error_valid);
      end

      // A beat that is not tone 0 never opens a pending write. As a first
      // beat it fails in the next cycle, and one that cuts an open write
      // fails a cycle after that write's error.
      if (tone_prev_q) begin
        assert (chin_pending == '0);
        assert (u_dut.state_q != WR_PEND);
      end
      if (bad_first_prev_q) begin
        assert (chin_error_valid && chin_regs_err_chan);
        assert (chin_error_ctx == bad_ctx_prev_q && chin_error_gen == bad_gen_prev_q);
      end
      if (bad_cut_prev_q) begin
        assert (chin_error_valid && chin_regs_err_chan);
        assert (chin_error_ctx == cut_ctx_prev_q && chin_error_gen == cut_gen_prev_q);
      end
      if (bad_cut_prev2_q) begin
        assert (chin_error_valid && chin_regs_err_chan);
        assert (chin_error_ctx == bad_ctx_prev2_q && chin_error_gen == bad_gen_prev2_q);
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
      if (u_dut.state_q == WR_PEND) begin
        assert (chin_pending == NCTX'(1) << u_dut.wr_ctx_q);
      end else if (decided_q) begin
        assert (chin_pending == NCTX'(1) << chin_commit_ctx);
      end else begin
        assert (chin_pending == '0);
      end
      if (u_dut.state_q == WR_PEND) begin
        assert (u_dut.asm_full_q == (NSS_MAX == 1));
        assert (u_dut.exp_tone_q == TONE_W'(NSS_MAX == 1));
      end
      if (u_dut.state_q == WR_STREAM) begin
        assert (u_dut.exp_tone_q <= u_dut.par_last_tone_q);
      end
      if (u_dut.state_q == WR_STREAM ||
          (u_dut.asm_full_q && u_dut.state_q != WR_PEND && u_dut.state_q != WR_DROP)) begin
        assert (int'(u_dut.par_base_q) + int'(u_dut.par_last_tone_q) < TONES);
      end
      if (u_dut.state_q == WR_STREAM || u_dut.fire_q || u_dut.issue_q ||
          (u_dut.asm_full_q && u_dut.state_q != WR_PEND && u_dut.state_q != WR_DROP)) begin
        assert (u_dut.par_nrx_q != '0 && int'(u_dut.par_nrx_q) <= NRX_MAX);
        assert (NRX_W'(u_dut.par_nss_q) <= u_dut.par_nrx_q);
      end
      // The address of a full tone is loaded a cycle after its last beat
      if (u_dut.asm_full_q && !u_dut.load_end_q && u_dut.state_q != WR_PEND &&
          u_dut.state_q != WR_DROP) begin
        assert (u_dut.asm_addr_q >= u_dut.par_base_q);
        assert (int'(u_dut.asm_addr_q) <= int'(u_dut.par_base_q) + int'(u_dut.par_last_tone_q));
      end
      if (u_dut.load_end_q && u_dut.state_q != WR_PEND && u_dut.state_q != WR_DROP) begin
        assert (u_dut.load_tone_q <= u_dut.par_last_tone_q);
        assert (int'(u_dut.par_base_q) + int'(u_dut.par_last_tone_q) < TONES);
      end

      // The fire is the decode of the state it was decided from, and the
      // issue follows it by a cycle
      assert (u_dut.fire_q == (u_dut.asm_full_q && u_dut.state_q != WR_PEND &&
                               u_dut.state_q != WR_FAIL && u_dut.state_q != WR_DROP &&
                               u_dut.space_q == '0));
      assert (chin_qrd_valid == fire_prev_q);

      // No tone of the context is on its way to the QR unit at a decision
      if (u_dut.commit_ready) begin
        assert (!u_dut.fire_q && !u_dut.issue_q);
      end

      // One tone every four cycles at most, inside the store
      if (u_dut.fire_q) begin
        assert (!fired_q || since_fire_q >= CNT_W'(3));
      end
      if (chin_qrd_valid) begin
        assert (int'(chin_qrd_tone.addr) < TONES);
        assert (chin_qrd_tone.nrx != '0 && int'(chin_qrd_tone.nrx) <= NRX_MAX);
        assert (NRX_W'(chin_qrd_tone.nss) <= chin_qrd_tone.nrx);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  localparam logic [MOD_W-1:0] MOD_LAST = 3'd5;

  ctx_mode_t            check_mode;
  logic      [NCTX-1:0] check_overlap;
  logic      [NCTX-1:0] check_shadow;
  logic      [NCTX-1:0] tones_held;
  logic                 fields_ok;
  logic                 overlap_only;
  logic                 shadow_new;
  logic                 overlap_prev_q;
  logic                 overlap_prev2_q;
  logic                 taken_prev_q;
  logic                 taken_prev2_q;
  logic                 stream_prev_q;

  // Overlap and ARM match of the candidate mode of each context
  for (genvar c = 0; c < NCTX; c++) begin : g_reach
    assign check_shadow[c] = u_dut.g_check[c].take_shadow;
    assign check_overlap[c] = check_shadow[c] ? |u_dut.g_check[c].g_pair[1].overlap
                                              : |u_dut.g_check[c].g_pair[0].overlap;
    assign tones_held[c] = (tones_q[c] != '0);
  end

  // Field checks of the mode, repeated here so that a refusal with every
  // field good can only come from an overlap
  assign check_mode = u_dut.sel_mode;

  always_comb begin
    fields_ok = (check_mode.nss != '0) && (check_mode.nss <= NSS_W'(NSS_MAX))
        && (check_mode.nrx != '0) && (check_mode.nrx <= NRX_W'(NRX_MAX))
        && (NRX_W'(check_mode.nss) <= check_mode.nrx)
        && (check_mode.k != '0) && (check_mode.k <= K_W'(K_MAX))
        && (check_mode.m <= {check_mode.nss, 1'b0})
        && (check_mode.length != '0)
        && (int'(check_mode.base) + int'(check_mode.length) <= TONES);
    for (int n = 0; n < 4; n++) begin
      if (NSS_W'(n) < check_mode.nss && check_mode.mods[n] > MOD_LAST) begin
        fields_ok = 1'b0;
      end
    end
  end

  assign overlap_only = fields_ok && check_overlap[u_dut.wr_ctx_q];
  assign shadow_new   = check_shadow[u_dut.wr_ctx_q] &&
      (regs_mode_shadow[u_dut.wr_ctx_q] != regs_mode_active[u_dut.wr_ctx_q]);

  // The mode is checked two cycles ahead of its event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_prev_q  <= 1'b0;
      overlap_prev2_q <= 1'b0;
      taken_prev_q    <= 1'b0;
      taken_prev2_q   <= 1'b0;
      stream_prev_q   <= 1'b0;
    end else begin
      overlap_prev_q  <= overlap_only;
      overlap_prev2_q <= overlap_prev_q;
      taken_prev_q    <= shadow_new;
      taken_prev2_q   <= taken_prev_q;
      stream_prev_q   <= (u_dut.state_q == WR_STREAM);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Events
      cover (chin_commit_valid);
      cover (chin_commit_valid && taken_prev2_q);
      cover (chin_commit_valid && |(tones_held & ~(NCTX'(1) << chin_commit_ctx)));
      cover (chin_error_valid && chin_regs_err_chan);
      cover (chin_error_valid && chin_regs_err_chan && stream_prev_q);
      cover (bad_cut_prev2_q);
      cover (chin_error_valid && chin_regs_err_mode);
      cover (chin_error_valid && chin_regs_err_mode && overlap_prev2_q);

      // Tones
      cover (chin_qrd_valid && chin_qrd_tone.nrx < NRX_W'(NRX_MAX));
      cover (chin_qrd_valid && chin_qrd_tone.last && chin_qrd_tone.addr != u_dut.par_base_q);
      cover (u_dut.fire_q && fired_q && since_fire_q == CNT_W'(3));
    end
  end

endmodule
