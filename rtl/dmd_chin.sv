// =============================================================================
// dmd_chin.sv : channel stream framing, commit and tone issue
// =============================================================================

module dmd_chin
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel stream
    input  logic                   chan_tvalid,
    output logic                   chan_tready,
    input  logic [          127:0] chan_tdata,
    input  logic                   chan_tlast,
    input  logic [CHAN_USER_W-1:0] chan_tuser,

    // Modes and context states
    input ctx_mode_t  [NCTX-1:0]            regs_mode_active,
    input ctx_mode_t  [NCTX-1:0]            regs_mode_shadow,
    input logic       [NCTX-1:0]            regs_arm,
    input logic       [NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input ctx_state_e [NCTX-1:0]            chst_state,
    input logic       [NCTX-1:0]            vin_chin_idle,

    // Store writes, for the per-context tone count
    input logic             qrd_chst_wr_valid,
    input logic [CTX_W-1:0] qrd_chst_wr_ctx,

    // Commit and error
    output logic [ NCTX-1:0] chin_pending,
    output logic             chin_commit_valid,
    output logic [CTX_W-1:0] chin_commit_ctx,
    output logic [GEN_W-1:0] chin_commit_gen,
    output logic             chin_error_valid,
    output logic [CTX_W-1:0] chin_error_ctx,
    output logic [GEN_W-1:0] chin_error_gen,
    output logic             chin_regs_err_chan,
    output logic             chin_regs_err_mode,

    // Tone issue
    output logic      chin_qrd_valid,
    output qrd_tone_t chin_qrd_tone
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int BEAT_W = (NSS_MAX > 1) ? $clog2(NSS_MAX) : 1;
  localparam int SPACE_W = 2;
  localparam int QCNT_W = LEN_W + 1;
  localparam logic [MOD_W-1:0] MOD_MAX = 3'd5;
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(NSS_MAX - 1);
  localparam logic [LEN_W:0] TONES_LIMIT = (LEN_W + 1)'(TONES);

  typedef enum logic [2:0] {
    WR_IDLE   = 3'd0,
    WR_PEND   = 3'd1,
    WR_STREAM = 3'd2,
    WR_DROP   = 3'd3,
    WR_FAIL   = 3'd4
  } wr_state_e;

  // ---------------------------------------------------------------------------
  // Beat fields
  // ---------------------------------------------------------------------------
  logic [ CTX_W-1:0] beat_ctx;
  logic [TONE_W-1:0] beat_tone;
  logic [ GEN_W-1:0] beat_gen;

  assign beat_ctx  = chan_tuser[1:0];
  assign beat_tone = chan_tuser[12:2];
  assign beat_gen  = chan_tuser[14:13];

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  wr_state_e                           state_q;
  logic      [  CTX_W-1:0]             wr_ctx_q;
  logic      [  GEN_W-1:0]             wr_gen_q;
  logic      [ TONE_W-1:0]             first_tone_q;
  logic                                first_last_q;
  logic      [ TONE_W-1:0]             exp_tone_q;
  logic      [ BEAT_W-1:0]             exp_beat_q;
  logic      [   NCTX-1:0]             pending_q;
  logic      [   NCTX-1:0][QCNT_W-1:0] qcnt_q;
  logic      [SPACE_W-1:0]             space_q;

  // Parameters of the committed write
  logic      [ ADDR_W-1:0]             par_base_q;
  logic      [ TONE_W-1:0]             par_last_tone_q;
  logic      [  NSS_W-1:0]             par_nss_q;
  logic      [        3:0][ MOD_W-1:0] par_mods_q;
  logic      [SIGMA_W-1:0]             par_sigma_q;

  // Tone assembly, doubling as the issue register
  logic                                asm_full_q;
  logic      [ TONE_W-1:0]             asm_tone_q;
  cpx16_t    [NSS_MAX-1:0][   NRX-1:0] asm_h_q;

  // ---------------------------------------------------------------------------
  // Mode that the pending write would make active
  // ---------------------------------------------------------------------------
  // Only the framing and QR fields of the selected mode are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_mode_t                           sel_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                sel_take_shadow;
  logic                                mode_ok;
  logic      [    LEN_W:0]             sel_end;
  logic      [   NCTX-1:0]             overlap;

  assign sel_take_shadow = regs_arm[wr_ctx_q] && (regs_arm_gen[wr_ctx_q] == wr_gen_q);
  assign sel_mode = sel_take_shadow ? regs_mode_shadow[wr_ctx_q] : regs_mode_active[wr_ctx_q];
  assign sel_end = {1'b0, sel_mode.length} + (LEN_W + 1)'(sel_mode.base);

  for (genvar c = 0; c < NCTX; c++) begin : g_overlap
    logic [LEN_W:0] other_end;
    assign other_end = {1'b0, regs_mode_active[c].length} + (LEN_W + 1)'(regs_mode_active[c].base);
    assign overlap[c] = (wr_ctx_q != CTX_W'(c)) && (chst_state[c] != CTX_EMPTY)
        && ((LEN_W + 1)'(sel_mode.base) < other_end)
        && ((LEN_W + 1)'(regs_mode_active[c].base) < sel_end);
  end

  always_comb begin
    mode_ok = 1'b1;
    if (sel_mode.nss == '0 || sel_mode.nss > NSS_W'(NSS_MAX)) begin
      mode_ok = 1'b0;
    end
    for (int n = 0; n < 4; n++) begin
      if (NSS_W'(n) < sel_mode.nss && sel_mode.mods[n] > MOD_MAX) begin
        mode_ok = 1'b0;
      end
    end
    if (sel_mode.k == '0 || sel_mode.k > K_W'(K_MAX)) begin
      mode_ok = 1'b0;
    end
    if (sel_mode.m > {sel_mode.nss, 1'b0}) begin
      mode_ok = 1'b0;
    end
    if (sel_mode.length == '0 || sel_end > TONES_LIMIT) begin
      mode_ok = 1'b0;
    end
    if (|overlap) begin
      mode_ok = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit decision
  // ---------------------------------------------------------------------------
  logic fire;
  logic commit_ready;
  logic first_bad;
  logic first_done;
  logic commit;
  logic pend_err_chan;
  logic pend_err_mode;
  logic fail_err;

  assign commit_ready = (state_q == WR_PEND) && vin_chin_idle[wr_ctx_q] && (qcnt_q[wr_ctx_q] == '0);

  // The first beat ends the write only in a one-stream build with LENGTH 1
  assign first_done = (NSS_MAX == 1) && (sel_mode.length == LEN_W'(1));
  assign first_bad = (first_last_q != first_done);

  // A first beat that is not tone 0 fails without a commit. A first beat
  // with the wrong tlast fails in the cycle after its commit, as any later
  // beat would.
  assign pend_err_chan = commit_ready && (first_tone_q != '0);
  assign pend_err_mode = commit_ready && (first_tone_q == '0) && !mode_ok;
  assign commit = commit_ready && (first_tone_q == '0) && mode_ok;
  assign fail_err = (state_q == WR_FAIL);

  // ---------------------------------------------------------------------------
  // Beat handling
  // ---------------------------------------------------------------------------
  logic can_take;
  logic beat;
  logic beat_other;
  logic beat_tone_end;
  logic beat_write_end;
  logic beat_bad;
  logic stream_err;
  logic new_write;

  // The synchronized reset gates ready directly, so the first beat can be
  // taken in the cycle right after the release edge.
  assign can_take = !asm_full_q || fire;
  assign chan_tready = rst_n && (state_q != WR_PEND) && (state_q != WR_FAIL) && can_take;
  assign beat = chan_tvalid && chan_tready;
  assign beat_other = (beat_ctx != wr_ctx_q) || (beat_gen != wr_gen_q);
  assign beat_tone_end = (exp_beat_q == BEAT_LAST);
  assign beat_write_end = beat_tone_end && (exp_tone_q == par_last_tone_q);
  assign beat_bad = (beat_tone != exp_tone_q) || (chan_tlast != beat_write_end);

  assign stream_err = beat && (state_q == WR_STREAM) && (beat_other || beat_bad);
  assign new_write = beat && ((state_q == WR_IDLE) || beat_other);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= WR_IDLE;
      wr_ctx_q     <= '0;
      wr_gen_q     <= '0;
      first_tone_q <= '0;
      first_last_q <= 1'b0;
      exp_tone_q   <= '0;
      exp_beat_q   <= '0;
      pending_q    <= '0;
    end else begin
      if (new_write) begin
        state_q             <= WR_PEND;
        wr_ctx_q            <= beat_ctx;
        wr_gen_q            <= beat_gen;
        first_tone_q        <= beat_tone;
        first_last_q        <= chan_tlast;
        pending_q           <= '0;
        pending_q[beat_ctx] <= 1'b1;
      end else if (commit) begin
        pending_q <= '0;
        if (NSS_MAX == 1) begin
          exp_tone_q <= TONE_W'(1);
          exp_beat_q <= '0;
        end else begin
          exp_tone_q <= '0;
          exp_beat_q <= BEAT_W'(1);
        end
        if (first_bad) begin
          state_q <= WR_FAIL;
        end else if (first_done) begin
          state_q <= WR_IDLE;
        end else begin
          state_q <= WR_STREAM;
        end
      end else if (pend_err_chan || pend_err_mode) begin
        pending_q <= '0;
        state_q   <= WR_DROP;
      end else if (stream_err || fail_err) begin
        state_q <= WR_DROP;
      end else if (beat && state_q == WR_STREAM) begin
        if (beat_tone_end) begin
          exp_beat_q <= '0;
          exp_tone_q <= exp_tone_q + 1'b1;
        end else begin
          exp_beat_q <= exp_beat_q + 1'b1;
        end
        if (beat_write_end) begin
          state_q <= WR_IDLE;
        end
      end else if (beat && state_q == WR_DROP && chan_tlast) begin
        state_q <= WR_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Committed write parameters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (commit) begin
      par_base_q      <= sel_mode.base;
      par_last_tone_q <= TONE_W'(sel_mode.length - 1'b1);
      par_nss_q       <= sel_mode.nss;
      par_mods_q      <= sel_mode.mods;
      par_sigma_q     <= sel_mode.sigma;
    end
  end

  // ---------------------------------------------------------------------------
  // Tone assembly and issue
  // ---------------------------------------------------------------------------
  // A full tone waits while its write is pending or failing on its first
  // beat, so a one-stream build issues no first beat outside a good commit.
  assign fire = asm_full_q && (state_q != WR_PEND) && (state_q != WR_FAIL) && (space_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q <= 1'b0;
      asm_tone_q <= '0;
      space_q    <= '0;
    end else begin
      if (fire) begin
        space_q <= SPACE_W'(3);
      end else if (space_q != '0) begin
        space_q <= space_q - 1'b1;
      end

      if (new_write) begin
        asm_full_q <= (NSS_MAX == 1);
        asm_tone_q <= '0;
      end else if (pend_err_chan || pend_err_mode || stream_err || fail_err) begin
        asm_full_q <= 1'b0;
      end else if (beat && state_q == WR_STREAM && beat_tone_end) begin
        asm_full_q <= 1'b1;
        asm_tone_q <= exp_tone_q;
      end else if (fire) begin
        asm_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (new_write) begin
      asm_h_q[0] <= chan_tdata;
    end else if (beat && state_q == WR_STREAM && !beat_other) begin
      asm_h_q[exp_beat_q] <= chan_tdata;
    end
  end

  always_comb begin
    chin_qrd_tone       = '0;
    chin_qrd_tone.ctx   = wr_ctx_q;
    chin_qrd_tone.addr  = par_base_q + ADDR_W'(asm_tone_q);
    chin_qrd_tone.last  = (asm_tone_q == par_last_tone_q);
    chin_qrd_tone.nss   = par_nss_q;
    chin_qrd_tone.mods  = par_mods_q;
    chin_qrd_tone.sigma = par_sigma_q;
    chin_qrd_tone.h     = asm_h_q;
  end

  assign chin_qrd_valid = fire;

  // ---------------------------------------------------------------------------
  // Tones in the QR unit, per context
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NCTX; c++) begin : g_qcnt
    logic up;
    logic down;
    assign up   = fire && (wr_ctx_q == CTX_W'(c));
    assign down = qrd_chst_wr_valid && (qrd_chst_wr_ctx == CTX_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        qcnt_q[c] <= '0;
      end else if (up && !down) begin
        qcnt_q[c] <= qcnt_q[c] + 1'b1;
      end else if (down && !up) begin
        qcnt_q[c] <= qcnt_q[c] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign chin_pending       = pending_q;
  assign chin_commit_valid  = commit;
  assign chin_commit_ctx    = wr_ctx_q;
  assign chin_commit_gen    = wr_gen_q;
  assign chin_error_valid   = pend_err_chan || pend_err_mode || stream_err || fail_err;
  assign chin_error_ctx     = wr_ctx_q;
  assign chin_error_gen     = wr_gen_q;
  assign chin_regs_err_chan = pend_err_chan || stream_err || fail_err;
  assign chin_regs_err_mode = pend_err_mode;

endmodule
