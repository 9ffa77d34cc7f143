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
    input  logic [CHAN_DATA_W-1:0] chan_tdata,
    input  logic                   chan_tlast,
    input  logic [CHAN_USER_W-1:0] chan_tuser,

    // Modes and context states
    input ctx_mode_t  [NCTX-1:0]            regs_mode_active,
    input ctx_mode_t  [NCTX-1:0]            regs_mode_shadow,
    input logic       [NCTX-1:0]            regs_arm,
    input logic       [NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input logic                             regs_chin_busy,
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

  assign beat_ctx  = chan_tuser[CTX_W-1:0];
  assign beat_tone = chan_tuser[CTX_W+:TONE_W];
  assign beat_gen  = chan_tuser[CTX_W+TONE_W+:GEN_W];

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  wr_state_e                                state_q;
  wr_state_e                                state_d;
  logic      [      CTX_W-1:0]              wr_ctx_q;
  logic      [      GEN_W-1:0]              wr_gen_q;
  logic                                     first_last_q;
  logic      [     TONE_W-1:0]              exp_tone_q;
  logic      [     BEAT_W-1:0]              exp_beat_q;
  logic      [       NCTX-1:0]              pending_q;
  logic      [       NCTX-1:0][ QCNT_W-1:0] qcnt_q;
  logic      [    SPACE_W-1:0]              space_q;

  // Parameters of the committed write
  logic      [     ADDR_W-1:0]              par_base_q;
  logic      [     TONE_W-1:0]              par_last_tone_q;
  logic      [      NSS_W-1:0]              par_nss_q;
  logic      [            3:0][  MOD_W-1:0] par_mods_q;
  logic      [    SIGMA_W-1:0]              par_sigma_q;
  logic      [      NRX_W-1:0]              par_nrx_q;

  // Registered beat and the column loads decided with it
  logic      [CHAN_DATA_W-1:0]              beat_data_q;
  logic      [    NSS_MAX-1:0]              load_q;
  logic                                     load_end_q;
  logic      [     TONE_W-1:0]              load_tone_q;

  // Tone assembly, doubling as the issue register
  logic                                     asm_full_q;
  logic                                     asm_full_d;
  logic      [     ADDR_W-1:0]              asm_addr_q;
  logic                                     asm_last_q;
  cpx16_t    [    NSS_MAX-1:0][NRX_MAX-1:0] asm_h_q;
  logic                                     issue_q;
  logic      [      CTX_W-1:0]              issue_ctx_q;

  // ---------------------------------------------------------------------------
  // Mode that the pending write would make active
  // ---------------------------------------------------------------------------
  // Only the framing and QR fields of the selected mode are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_mode_t [       NCTX-1:0]              cand_mode;
  ctx_mode_t                                sel_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       NCTX-1:0][    LEN_W:0] active_end;
  logic      [       NCTX-1:0]              cand_ok;
  logic                                     mode_ok;

  for (genvar c = 0; c < NCTX; c++) begin : g_overlap
    logic [LEN_W:0] other_end;
    assign other_end = {1'b0, regs_mode_active[c].length} + (LEN_W + 1)'(regs_mode_active[c].base);
    assign active_end[c] = other_end;
  end

  // Both candidates of every context are checked, and the ARM match and the
  // write's context select the result, so neither drives the checks
  for (genvar x = 0; x < NCTX; x++) begin : g_check
    logic            take_shadow;
    logic      [1:0] pair_ok;
    ctx_mode_t [1:0] pair_mode;

    assign take_shadow  = regs_arm[x] && (regs_arm_gen[x] == wr_gen_q);
    assign pair_mode[0] = regs_mode_active[x];
    assign pair_mode[1] = regs_mode_shadow[x];
    assign cand_mode[x] = take_shadow ? regs_mode_shadow[x] : regs_mode_active[x];
    assign cand_ok[x]   = pair_ok[take_shadow];

    for (genvar p = 0; p < 2; p++) begin : g_pair
      logic [ LEN_W:0] pair_end;
      logic [NCTX-1:0] overlap;

      assign pair_end = {1'b0, pair_mode[p].length} + (LEN_W + 1)'(pair_mode[p].base);

      for (genvar c = 0; c < NCTX; c++) begin : g_other
        if (c == x) begin : g_self
          assign overlap[c] = 1'b0;
        end else begin : g_ctx
          assign overlap[c] = (chst_state[c] != CTX_EMPTY)
              && ((LEN_W + 1)'(pair_mode[p].base) < active_end[c])
              && ((LEN_W + 1)'(regs_mode_active[c].base) < pair_end);
        end
      end

      always_comb begin
        pair_ok[p] = 1'b1;
        if (pair_mode[p].nss == '0 || pair_mode[p].nss > NSS_W'(NSS_MAX)) begin
          pair_ok[p] = 1'b0;
        end
        if (pair_mode[p].nrx == '0 || pair_mode[p].nrx > NRX_W'(NRX_MAX) ||
            NRX_W'(pair_mode[p].nss) > pair_mode[p].nrx) begin
          pair_ok[p] = 1'b0;
        end
        for (int n = 0; n < 4; n++) begin
          if (NSS_W'(n) < pair_mode[p].nss && pair_mode[p].mods[n] > MOD_MAX) begin
            pair_ok[p] = 1'b0;
          end
        end
        if (pair_mode[p].k == '0 || pair_mode[p].k > K_W'(K_MAX)) begin
          pair_ok[p] = 1'b0;
        end
        if (pair_mode[p].m > {pair_mode[p].nss, 1'b0}) begin
          pair_ok[p] = 1'b0;
        end
        for (int b = 0; b < NBIN - 1; b++) begin
          if (pair_mode[p].adapt.on && (pair_mode[p].adapt.k[b] == '0 ||
              pair_mode[p].adapt.k[b] > K_W'(K_MAX) ||
              pair_mode[p].adapt.m[b] > {pair_mode[p].nss, 1'b0})) begin
            pair_ok[p] = 1'b0;
          end
        end
        if (pair_mode[p].length == '0 || pair_end > TONES_LIMIT) begin
          pair_ok[p] = 1'b0;
        end
        if (|overlap) begin
          pair_ok[p] = 1'b0;
        end
      end
    end
  end

  assign sel_mode = cand_mode[wr_ctx_q];
  assign mode_ok  = cand_ok[wr_ctx_q];

  // ---------------------------------------------------------------------------
  // Commit decision
  // ---------------------------------------------------------------------------
  logic fire_q;
  logic check_valid_q;
  logic mode_ok_q;
  logic first_done_q;
  logic first_bad_q;
  logic commit_ready;
  logic first_done;
  logic commit;
  logic pend_err_mode;
  logic fail_err;
  logic event_out;

  // The first beat ends the write only in a one-stream build with LENGTH 1
  assign first_done = (NSS_MAX == 1) && (sel_mode.length == LEN_W'(1));

  // The mode is checked a cycle ahead of the decision, and the commit reaches
  // the registers a cycle after it. The check is good only if no register
  // write takes effect and no earlier event lands in either of those cycles,
  // so the mode checked is the mode copied.
  assign event_out  = chin_commit_valid || chin_error_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      mode_ok_q     <= 1'b0;
      first_done_q  <= 1'b0;
      first_bad_q   <= 1'b0;
    end else begin
      check_valid_q <= (state_q == WR_PEND) && !regs_chin_busy && !event_out;
      mode_ok_q     <= mode_ok;
      first_done_q  <= first_done;
      first_bad_q   <= (first_last_q != first_done);
    end
  end

  assign commit_ready = (state_q == WR_PEND) && check_valid_q && vin_chin_idle[wr_ctx_q] &&
      (qcnt_q[wr_ctx_q] == '0) && !regs_chin_busy;

  // A first beat with the wrong tlast fails in the cycle after its commit,
  // as any later beat would
  assign pend_err_mode = commit_ready && !mode_ok_q;
  assign commit = commit_ready && mode_ok_q;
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
  logic first_beat;
  logic first_err;
  logic first_err_now;
  logic new_write;

  // The synchronized reset gates ready directly, so the first beat can be
  // taken in the cycle right after the release edge.
  assign can_take = !asm_full_q || fire_q || (state_q == WR_DROP);
  assign chan_tready = rst_n && (state_q != WR_PEND) && (state_q != WR_FAIL) && can_take;
  assign beat = chan_tvalid && chan_tready;
  assign beat_other = (beat_ctx != wr_ctx_q) || (beat_gen != wr_gen_q);
  assign beat_tone_end = (exp_beat_q == BEAT_LAST);
  assign beat_write_end = beat_tone_end && (exp_tone_q == par_last_tone_q);
  assign beat_bad = (beat_tone != exp_tone_q) || (chan_tlast != beat_write_end);

  assign stream_err = beat && (state_q == WR_STREAM) && (beat_other || beat_bad);
  assign first_beat = beat && ((state_q == WR_IDLE) || beat_other);

  // A first beat that is not tone 0 fails at the beat, with no pending flag.
  // When the same beat cuts an open write, that write's error takes the
  // next cycle, and the new write fails a cycle later from WR_FAIL.
  assign first_err = first_beat && (beat_tone != '0);
  assign first_err_now = first_err && (state_q != WR_STREAM);
  assign new_write = first_beat && (beat_tone == '0);

  always_comb begin
    state_d = state_q;
    if (new_write) begin
      state_d = WR_PEND;
    end else if (first_err && stream_err) begin
      state_d = WR_FAIL;
    end else if (commit) begin
      if (first_bad_q) begin
        state_d = WR_FAIL;
      end else if (first_done_q) begin
        state_d = WR_IDLE;
      end else begin
        state_d = WR_STREAM;
      end
    end else if (pend_err_mode || stream_err || fail_err || first_err) begin
      state_d = WR_DROP;
    end else if (beat && state_q == WR_STREAM && beat_write_end) begin
      state_d = WR_IDLE;
    end else if (beat && state_q == WR_DROP && chan_tlast) begin
      state_d = WR_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= WR_IDLE;
      wr_ctx_q     <= '0;
      wr_gen_q     <= '0;
      first_last_q <= 1'b0;
      exp_tone_q   <= '0;
      exp_beat_q   <= '0;
      pending_q    <= '0;
    end else begin
      state_q <= state_d;
      if (first_beat) begin
        wr_ctx_q <= beat_ctx;
        wr_gen_q <= beat_gen;
      end
      if (new_write) begin
        first_last_q        <= chan_tlast;
        pending_q           <= '0;
        pending_q[beat_ctx] <= 1'b1;
        // The first beat is framed at the commit, so the write resumes from
        // the beat after it
        if (NSS_MAX == 1) begin
          exp_tone_q <= TONE_W'(1);
          exp_beat_q <= '0;
        end else begin
          exp_tone_q <= '0;
          exp_beat_q <= BEAT_W'(1);
        end
      end else if (commit || pend_err_mode) begin
        pending_q <= '0;
      end else if (beat && state_q == WR_STREAM && !stream_err) begin
        if (beat_tone_end) begin
          exp_beat_q <= '0;
          exp_tone_q <= exp_tone_q + 1'b1;
        end else begin
          exp_beat_q <= exp_beat_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Committed write parameters
  // ---------------------------------------------------------------------------
  // Loaded in every pending cycle, so the commit decision does not drive
  // their enables
  always_ff @(posedge clk) begin
    if (state_q == WR_PEND) begin
      par_base_q      <= sel_mode.base;
      par_last_tone_q <= TONE_W'(sel_mode.length - 1'b1);
      par_nss_q       <= sel_mode.nss;
      par_mods_q      <= sel_mode.mods;
      par_sigma_q     <= sel_mode.sigma;
      par_nrx_q       <= sel_mode.nrx;
    end
  end

  // ---------------------------------------------------------------------------
  // Tone assembly and issue
  // ---------------------------------------------------------------------------
  // A full tone waits while its write is pending or failing on its first
  // beat, so a one-stream build issues no first beat outside a good commit.
  // A write refused at its commit leaves its first tone behind, which the
  // first cycle of the drop clears, so the refusal does not drive the flag.
  // The issue is decided a cycle ahead from the next state, so the valid
  // leaves the unit from a register.
  //
  // The columns reach the assembly a cycle after their beats, so the fire
  // decision is followed by a further register and the tone leaves a cycle
  // after it. A beat accepted in the fire cycle is written a cycle later, at
  // the end of the issue cycle, so the issued tone is still whole.
  logic [SPACE_W-1:0] space_d;
  logic               fire_next;

  always_comb begin
    if (new_write) begin
      asm_full_d = (NSS_MAX == 1);
    end else if (stream_err || fail_err || first_err || (state_q == WR_DROP)) begin
      asm_full_d = 1'b0;
    end else if (beat && state_q == WR_STREAM && beat_tone_end) begin
      asm_full_d = 1'b1;
    end else if (fire_q) begin
      asm_full_d = 1'b0;
    end else begin
      asm_full_d = asm_full_q;
    end

    if (fire_q) begin
      space_d = SPACE_W'(3);
    end else if (space_q != '0) begin
      space_d = space_q - 1'b1;
    end else begin
      space_d = '0;
    end
  end

  assign fire_next = asm_full_d && (state_d != WR_PEND) && (state_d != WR_FAIL) &&
      (state_d != WR_DROP) && (space_d == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q <= 1'b0;
      space_q    <= '0;
      fire_q     <= 1'b0;
    end else begin
      asm_full_q <= asm_full_d;
      space_q    <= space_d;
      fire_q     <= fire_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= fire_q;
    end
  end

  always_ff @(posedge clk) begin
    issue_ctx_q <= wr_ctx_q;
  end

  // ---------------------------------------------------------------------------
  // Beat register and column loads
  // ---------------------------------------------------------------------------
  // The beat data loads in every cycle, and the acceptance drives only the
  // few load flags beside it, so the wide assembly takes its enables from
  // registers
  always_ff @(posedge clk) begin
    beat_data_q <= chan_tdata;
    load_tone_q <= exp_tone_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q     <= '0;
      load_end_q <= 1'b0;
    end else begin
      load_q <= '0;
      if (first_beat) begin
        load_q[0] <= 1'b1;
      end else if (beat && state_q == WR_STREAM && !beat_other) begin
        load_q[exp_beat_q] <= 1'b1;
      end
      load_end_q <= beat && (state_q == WR_STREAM) && beat_tone_end;
    end
  end

  for (genvar j = 0; j < NSS_MAX; j++) begin : g_column
    always_ff @(posedge clk) begin
      if (load_q[j]) begin
        asm_h_q[j] <= beat_data_q;
      end
    end
  end

  // Store address and last flag of the assembled tone, tone 0 from the
  // pending mode
  always_ff @(posedge clk) begin
    if (state_q == WR_PEND) begin
      asm_addr_q <= sel_mode.base;
      asm_last_q <= (sel_mode.length == LEN_W'(1));
    end else if (load_end_q) begin
      asm_addr_q <= par_base_q + ADDR_W'(load_tone_q);
      asm_last_q <= (load_tone_q == par_last_tone_q);
    end
  end

  always_comb begin
    chin_qrd_tone       = '0;
    chin_qrd_tone.ctx   = issue_ctx_q;
    chin_qrd_tone.addr  = asm_addr_q;
    chin_qrd_tone.last  = asm_last_q;
    chin_qrd_tone.nss   = par_nss_q;
    chin_qrd_tone.nrx   = par_nrx_q;
    chin_qrd_tone.mods  = par_mods_q;
    chin_qrd_tone.sigma = par_sigma_q;
    chin_qrd_tone.h     = asm_h_q;
  end

  assign chin_qrd_valid = issue_q;

  // ---------------------------------------------------------------------------
  // Tones in the QR unit, per context
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NCTX; c++) begin : g_qcnt
    logic up;
    logic down;
    assign up   = issue_q && (issue_ctx_q == CTX_W'(c));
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
  // Registered events
  // ---------------------------------------------------------------------------
  // The pending flag stays up through the cycle in which the commit or error
  // is on the outputs, so admission holds the context until its state has
  // moved.
  logic [NCTX-1:0] decide_ctx;
  logic            event_any;

  always_comb begin
    decide_ctx = '0;
    decide_ctx[wr_ctx_q] = commit_ready;
  end

  assign event_any = commit_ready || stream_err || fail_err || first_err_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chin_pending       <= '0;
      chin_commit_valid  <= 1'b0;
      chin_error_valid   <= 1'b0;
      chin_regs_err_chan <= 1'b0;
      chin_regs_err_mode <= 1'b0;
      chin_commit_ctx    <= '0;
      chin_commit_gen    <= '0;
    end else begin
      chin_commit_valid  <= commit;
      chin_error_valid   <= pend_err_mode || stream_err || fail_err || first_err_now;
      chin_regs_err_chan <= stream_err || fail_err || first_err_now;
      chin_regs_err_mode <= pend_err_mode;
      if (new_write) begin
        chin_pending           <= '0;
        chin_pending[beat_ctx] <= 1'b1;
      end else if (commit_ready) begin
        chin_pending <= decide_ctx;
      end else begin
        chin_pending <= pending_q;
      end
      if (first_err_now) begin
        chin_commit_ctx <= beat_ctx;
        chin_commit_gen <= beat_gen;
      end else if (event_any) begin
        chin_commit_ctx <= wr_ctx_q;
        chin_commit_gen <= wr_gen_q;
      end
    end
  end

  assign chin_error_ctx = chin_commit_ctx;
  assign chin_error_gen = chin_commit_gen;

endmodule
