// =============================================================================
// dmd_chfail_ref.sv : reference channel write events and failed generations
// =============================================================================

module dmd_chfail_ref
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channel stream handshake
    input logic                   chan_tvalid,
    input logic                   chan_tready,
    input logic [CHAN_USER_W-1:0] chan_tuser,
    input logic                   chan_tlast,

    // Registers, context states and ingress
    input ctx_mode_t  [NCTX-1:0]            regs_mode_active,
    input ctx_mode_t  [NCTX-1:0]            regs_mode_shadow,
    input logic       [NCTX-1:0]            regs_arm,
    input logic       [NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input logic                             regs_chin_busy,
    input ctx_state_e [NCTX-1:0]            chst_state,
    input logic       [NCTX-1:0]            vin_chin_idle,

    // Tones entering and leaving the QR unit
    input logic             chin_qrd_valid,
    input logic [CTX_W-1:0] chin_qrd_ctx,
    input logic             qrd_chst_wr_valid,
    input logic [CTX_W-1:0] qrd_chst_wr_ctx,

    // Hold expiry
    input logic             vin_chst_fail_valid,
    input logic [CTX_W-1:0] vin_chst_fail_ctx,
    input logic [GEN_W-1:0] vin_chst_fail_gen,

    // Reference events, beat rule and failed generations
    output logic                       ref_commit_valid,
    output logic                       ref_error_valid,
    output logic [    CTX_W-1:0]       ref_event_ctx,
    output logic [    GEN_W-1:0]       ref_event_gen,
    output logic                       ref_no_beat,
    output logic [     NCTX-1:0]       ref_fail_valid,
    output logic [     NCTX-1:0][GEN_W-1:0] ref_fail_gen
);

  localparam int QCNT_W = LEN_W + 1;
  localparam logic [MOD_W-1:0] MOD_LAST = 3'd5;
  localparam int BEATS_W = (NSS_MAX > 1) ? $clog2(NSS_MAX) : 1;

  typedef enum logic [2:0] {
    REF_IDLE = 3'd0,
    REF_PEND = 3'd1,
    REF_OPEN = 3'd2,
    REF_DROP = 3'd3,
    REF_CUT  = 3'd4,
    REF_LATE = 3'd5
  } ref_state_e;

  // ---------------------------------------------------------------------------
  // State of the write in progress
  // ---------------------------------------------------------------------------
  ref_state_e                        state_q;
  logic       [   CTX_W-1:0]         ctx_q;
  logic       [   GEN_W-1:0]         gen_q;
  logic       [  TONE_W-1:0]         tone_q;
  logic       [ BEATS_W-1:0]         beat_q;
  logic       [  TONE_W-1:0]         last_tone_q;
  logic                              first_last_q;
  logic                              pend_prev_q;
  logic                              mode_ok_q;
  logic       [   LEN_W-1:0]         length_q;
  logic                              busy_prev_q;
  logic                              event_prev_q;
  logic       [    NCTX-1:0]         event_ctx_prev_q;
  logic       [    NCTX-1:0][QCNT_W-1:0] tones_q;

  // ---------------------------------------------------------------------------
  // Mode check at the commit, section 7.4
  // ---------------------------------------------------------------------------
  ctx_mode_t         sel_mode;
  logic              mode_ok;
  logic      [LEN_W:0] sel_end;

  assign sel_mode = (regs_arm[ctx_q] && (regs_arm_gen[ctx_q] == gen_q)) ?
      regs_mode_shadow[ctx_q] : regs_mode_active[ctx_q];
  assign sel_end = (LEN_W + 1)'(sel_mode.base) + (LEN_W + 1)'(sel_mode.length);

  always_comb begin
    logic [LEN_W:0] other_end;
    mode_ok = (sel_mode.nss != '0) && (int'(sel_mode.nss) <= NSS_MAX) &&
        (sel_mode.nrx != '0) && (int'(sel_mode.nrx) <= NRX_MAX) &&
        (int'(sel_mode.nss) <= int'(sel_mode.nrx)) &&
        (sel_mode.k != '0) && (int'(sel_mode.k) <= K_MAX) &&
        (int'(sel_mode.m) <= 2 * int'(sel_mode.nss)) &&
        (sel_mode.length != '0) && (int'(sel_end) <= TONES);
    for (int n = 0; n < 4; n++) begin
      if (n < int'(sel_mode.nss) && sel_mode.mods[n] > MOD_LAST) mode_ok = 1'b0;
    end
    for (int b = 0; b < NBIN - 1; b++) begin
      if (sel_mode.adapt.on && (sel_mode.adapt.k[b] == '0 || int'(sel_mode.adapt.k[b]) > K_MAX ||
          int'(sel_mode.adapt.m[b]) > 2 * int'(sel_mode.nss))) begin
        mode_ok = 1'b0;
      end
    end
    for (int c = 0; c < NCTX; c++) begin
      other_end = (LEN_W + 1)'(regs_mode_active[c].base) + (LEN_W + 1)'(regs_mode_active[c].length);
      if (c != int'(ctx_q) && chst_state[c] != CTX_EMPTY &&
          (LEN_W + 1)'(sel_mode.base) < other_end &&
          (LEN_W + 1)'(regs_mode_active[c].base) < sel_end) begin
        mode_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit decision and beat rules, section 5.1
  // ---------------------------------------------------------------------------
  logic [ CTX_W-1:0] beat_ctx;
  logic [TONE_W-1:0] beat_tone;
  logic [ GEN_W-1:0] beat_gen;
  logic              beat;
  logic              decide;
  logic              one_beat;

  assign beat_ctx  = chan_tuser[1:0];
  assign beat_tone = chan_tuser[12:2];
  assign beat_gen  = chan_tuser[14:13];
  assign beat      = chan_tvalid && chan_tready;
  assign decide    = (state_q == REF_PEND) && pend_prev_q && vin_chin_idle[ctx_q] &&
      (tones_q[ctx_q] == '0) && !regs_chin_busy && !busy_prev_q && !event_prev_q;
  assign one_beat  = (NSS_MAX == 1) && (length_q == LEN_W'(1));
  assign ref_no_beat = (state_q == REF_PEND) || (state_q == REF_CUT) || (state_q == REF_LATE);

  ref_state_e             state_d;
  logic       [CTX_W-1:0] ctx_d;
  logic       [GEN_W-1:0] gen_d;
  logic                   commit_d;
  logic                   error_d;
  logic       [CTX_W-1:0] event_ctx_d;
  logic       [GEN_W-1:0] event_gen_d;

  always_comb begin
    logic other;
    logic final_beat;
    state_d     = state_q;
    ctx_d       = ctx_q;
    gen_d       = gen_q;
    commit_d    = 1'b0;
    error_d     = 1'b0;
    event_ctx_d = ctx_q;
    event_gen_d = gen_q;
    other       = (beat_ctx != ctx_q) || (beat_gen != gen_q);
    final_beat  = (tone_q == last_tone_q) && (int'(beat_q) == NSS_MAX - 1);

    case (state_q)
      REF_PEND: begin
        if (decide && !mode_ok_q) begin
          error_d = 1'b1;
          state_d = REF_DROP;
        end else if (decide) begin
          commit_d = 1'b1;
          state_d  = (first_last_q != one_beat) ? REF_LATE : one_beat ? REF_IDLE : REF_OPEN;
        end
      end
      REF_CUT, REF_LATE: begin
        error_d = 1'b1;
        state_d = REF_DROP;
      end
      default: ;
    endcase

    if (beat && !ref_no_beat) begin
      if (state_q == REF_OPEN && !other) begin
        if (beat_tone != tone_q || chan_tlast != final_beat) begin
          error_d = 1'b1;
          state_d = REF_DROP;
        end else if (final_beat) begin
          state_d = REF_IDLE;
        end
      end else if (state_q == REF_DROP && !other) begin
        if (chan_tlast) state_d = REF_IDLE;
      end else begin
        // First beat of a write, cutting an open one
        ctx_d = beat_ctx;
        gen_d = beat_gen;
        if (state_q == REF_OPEN) error_d = 1'b1;
        if (beat_tone != '0 && state_q == REF_OPEN) begin
          state_d = REF_CUT;
        end else if (beat_tone != '0) begin
          error_d     = 1'b1;
          event_ctx_d = beat_ctx;
          event_gen_d = beat_gen;
          state_d     = REF_DROP;
        end else begin
          state_d = REF_PEND;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= REF_IDLE;
      ctx_q            <= '0;
      gen_q            <= '0;
      tone_q           <= '0;
      beat_q           <= '0;
      last_tone_q      <= '0;
      first_last_q     <= 1'b0;
      pend_prev_q      <= 1'b0;
      mode_ok_q        <= 1'b0;
      length_q         <= '0;
      busy_prev_q      <= 1'b1;
      event_prev_q     <= 1'b0;
      event_ctx_prev_q <= '0;
      ref_commit_valid <= 1'b0;
      ref_error_valid  <= 1'b0;
      ref_event_ctx    <= '0;
      ref_event_gen    <= '0;
    end else begin
      state_q          <= state_d;
      ctx_q            <= ctx_d;
      gen_q            <= gen_d;
      pend_prev_q      <= (state_q == REF_PEND);
      mode_ok_q        <= mode_ok;
      length_q         <= sel_mode.length;
      busy_prev_q      <= regs_chin_busy;
      event_prev_q     <= ref_commit_valid || ref_error_valid;
      event_ctx_prev_q <= (ref_commit_valid || ref_error_valid) ? NCTX'(1) << ref_event_ctx : '0;
      ref_commit_valid <= commit_d;
      ref_error_valid  <= error_d;
      ref_event_ctx    <= event_ctx_d;
      ref_event_gen    <= event_gen_d;

      // Next beat expected of the write
      if (beat && !ref_no_beat && state_d == REF_PEND) begin
        first_last_q <= chan_tlast;
      end
      if (commit_d) begin
        last_tone_q <= TONE_W'(length_q - 1'b1);
        tone_q      <= TONE_W'(NSS_MAX == 1);
        beat_q      <= BEATS_W'(NSS_MAX > 1);
      end else if (beat && state_q == REF_OPEN && state_d == REF_OPEN) begin
        if (int'(beat_q) == NSS_MAX - 1) begin
          beat_q <= '0;
          tone_q <= tone_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tones in the QR unit
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NCTX; c++) begin : g_tones
    logic up;
    logic down;
    assign up   = chin_qrd_valid && (chin_qrd_ctx == CTX_W'(c));
    assign down = qrd_chst_wr_valid && (qrd_chst_wr_ctx == CTX_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tones_q[c] <= '0;
      end else begin
        tones_q[c] <= tones_q[c] + QCNT_W'(up) - QCNT_W'(down);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Failed generations, sections 5.1, 5.2 and 8
  // ---------------------------------------------------------------------------
  // A commit clears the failed generation and a write error sets it. A hold
  // expiry reaches the store a cycle after its admission and sets it, unless
  // a commit or write error of its context takes effect in the admission
  // cycle or the one after it.
  for (genvar c = 0; c < NCTX; c++) begin : g_fail
    logic commit;
    logic error;
    logic expiry;
    assign commit = ref_commit_valid && (ref_event_ctx == CTX_W'(c));
    assign error  = ref_error_valid && (ref_event_ctx == CTX_W'(c));
    assign expiry = vin_chst_fail_valid && (vin_chst_fail_ctx == CTX_W'(c)) && !event_ctx_prev_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_fail_valid[c] <= 1'b0;
        ref_fail_gen[c]   <= '0;
      end else if (commit) begin
        ref_fail_valid[c] <= 1'b0;
      end else if (error) begin
        ref_fail_valid[c] <= 1'b1;
        ref_fail_gen[c]   <= ref_event_gen;
      end else if (expiry) begin
        ref_fail_valid[c] <= 1'b1;
        ref_fail_gen[c]   <= vin_chst_fail_gen;
      end
    end
  end

endmodule
