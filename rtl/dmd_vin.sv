// =============================================================================
// dmd_vin.sv : vector stream admission and store read
// =============================================================================

module dmd_vin
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Vector stream
    input  logic                  vec_tvalid,
    output logic                  vec_tready,
    input  logic [VEC_DATA_W-1:0] vec_tdata,
    input  logic                  vec_tlast,
    input  logic [VEC_USER_W-1:0] vec_tuser,

    // Prior stream
    input  logic                    prior_tvalid,
    output logic                    prior_tready,
    input  logic [PRIOR_DATA_W-1:0] prior_tdata,
    input  logic                    prior_tlast,
    input  logic [PRIOR_USER_W-1:0] prior_tuser,

    // Context modes and states
    input ctx_mode_t  [  NCTX-1:0]            regs_mode_active,
    input logic       [HOLD_W-1:0]            regs_hold_limit,
    input ctx_state_e [  NCTX-1:0]            chst_state,
    input logic       [  NCTX-1:0][GEN_W-1:0] chst_gen,
    input logic       [  NCTX-1:0]            chst_fail_valid,
    input logic       [  NCTX-1:0][GEN_W-1:0] chst_fail_gen,
    input logic       [  NCTX-1:0]            chin_pending,
    input entry_t                             chst_vin_rd_entry,

    // Slot table writes, beside the store writes
    input logic              qrd_vin_slot_valid,
    input logic [ CTX_W-1:0] qrd_vin_slot_ctx,
    input logic [TONE_W-1:0] qrd_vin_slot_tone,
    input logic              qrd_vin_slot_two,

    // Output buffer returns
    input logic             out_vin_credit,
    input logic             out_vin_done,
    input logic [CTX_W-1:0] out_vin_done_ctx,

    output logic [NCTX-1:0] vin_chin_idle,

    // Store read and hold expiry
    output logic              vin_chst_rd_en,
    output logic [ADDR_W-1:0] vin_chst_rd_addr,
    output logic              vin_chst_fail_valid,
    output logic [ CTX_W-1:0] vin_chst_fail_ctx,
    output logic [ GEN_W-1:0] vin_chst_fail_gen,

    // Register events
    output logic                                 vin_regs_accept,
    output logic        [CTX_W-1:0]              vin_regs_accept_ctx,
    output rec_status_e                          vin_regs_accept_status,
    output logic        [ NCTX-1:0][D_OUT_W-1:0] vin_regs_inflight,

    // Slot to the rotation, with load copies of its valid
    output slot_meta_t                 vin_rot_meta,
    output logic       [ROT_LOADS-1:0] vin_rot_load,
    output cpx16_t     [  NRX_MAX-1:0] vin_rot_y,
    output entry_t                     vin_rot_entry,

    // Prior beat and gain of the slot, beside the rotation's inputs
    output logic [PRIOR_DATA_W-1:0] vin_apri_prior,
    output logic [      GAIN_W-1:0] vin_apri_gain
);

  localparam int SCALE_DIGIT = 2;
  localparam int SCALE_DIGITS = SCALE_W / SCALE_DIGIT;
  localparam int PP_W = INV_W + SCALE_DIGIT;
  localparam int NGEN = 2 ** GEN_W;

  // Error records travel with the smallest legal mode
  localparam dmode_t DMODE_ERROR = '{nss: NSS_W'(1), k: K_W'(1), m: '0, ped_shift: '0};

  // Outcome of the admission table for one context and generation
  typedef enum logic [1:0] {
    RULE_NOCHAN,
    RULE_HOLD,
    RULE_CURRENT,
    RULE_STALE
  } rule_e;

  // ---------------------------------------------------------------------------
  // Head of the stream
  // ---------------------------------------------------------------------------
  logic        [ CTX_W-1:0] head_ctx;
  logic        [TONE_W-1:0] head_tone;
  logic        [ GEN_W-1:0] head_gen;
  // Modulations and noise terms of the mode are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_mode_t                head_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  rule_e                    head_rule;
  logic                     head_held;
  logic                     head_counts;
  logic                     head_in_range;
  rec_status_e              head_own_status;
  rec_status_e              head_status;
  rec_status_e              head_record_status;
  rec_status_e              head_accept_status;
  logic                     head_two_slot;
  logic                     head_ok;
  logic                     head_prior;
  logic                     head_take;
  logic                     head_void;
  logic                     head_mismatch;

  assign head_ctx   = vec_tuser[CTX_W-1:0];
  assign head_tone  = vec_tuser[CTX_W+:TONE_W];
  assign head_gen   = vec_tuser[CTX_W+TONE_W+:GEN_W];
  assign head_mode  = regs_mode_active[head_ctx];
  assign head_prior = vec_tuser[VEC_USER_W-1];

  // ---------------------------------------------------------------------------
  // Admission rules of every context and generation
  // ---------------------------------------------------------------------------
  // The rules are decided for all generations of every context from registers
  // alone, so the head's context and generation only select a result. The
  // tone takes no part, because a tone beyond the length changes only the
  // status of an admitted vector.
  rule_e [NCTX-1:0][NGEN-1:0] rule;
  logic  [NCTX-1:0][NGEN-1:0] rule_open;
  logic  [NCTX-1:0][NGEN-1:0] rule_counts;
  logic  [NCTX-1:0][NGEN-1:0] prior_open;
  logic  [NCTX-1:0][NGEN-1:0] prior_counts;
  logic                       beat_ok;
  logic  [NCTX-1:0]           drained;
  logic  [NCTX-1:0]           idle_q;
  logic  [NCTX-1:0]           in_range;
  logic                       expired_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_rule
    logic live;

    assign live = (chst_state[c] == CTX_READY) || (chst_state[c] == CTX_DRAIN);

    // A pending write commits as soon as its context has nothing in flight,
    // so from then on a vector of that context is held rather than admitted.
    // The idle flags are registered and carry no admission of the current
    // cycle.
    assign drained[c] = chin_pending[c] && idle_q[c];

    for (genvar g = 0; g < NGEN; g++) begin : g_gen
      logic gen_now;
      logic gen_next;

      assign gen_now  = (chst_gen[c] == GEN_W'(g));
      assign gen_next = (GEN_W'(chst_gen[c] + GEN_W'(1)) == GEN_W'(g));

      // First match wins
      always_comb begin
        if (chst_fail_valid[c] && (chst_fail_gen[c] == GEN_W'(g))) begin
          rule[c][g] = RULE_NOCHAN;
        end else if (chst_state[c] == CTX_EMPTY) begin
          rule[c][g] = RULE_HOLD;
        end else if (live && gen_now) begin
          rule[c][g] = drained[c] ? RULE_HOLD : RULE_CURRENT;
        end else if (live && gen_next) begin
          rule[c][g] = RULE_HOLD;
        end else if ((chst_state[c] == CTX_WRITE) && (gen_now || gen_next)) begin
          rule[c][g] = RULE_HOLD;
        end else begin
          rule[c][g] = RULE_STALE;
        end
      end

      assign rule_open[c][g] = (rule[c][g] != RULE_HOLD) || expired_q;

      // The count stands still while a write of the context is pending or in
      // progress, so the hold limit bounds only waits that no write will end
      assign rule_counts[c][g] = (rule[c][g] == RULE_HOLD) && !chin_pending[c] &&
          (chst_state[c] != CTX_WRITE);

      // A vector with PRIOR set needs a beat, and without one it waits and
      // counts whatever its context does, until the expiry lets it go
      always_comb begin
        if (beat_ok) begin
          prior_open[c][g]   = rule_open[c][g];
          prior_counts[c][g] = rule_counts[c][g];
        end else begin
          prior_open[c][g]   = expired_q;
          prior_counts[c][g] = 1'b1;
        end
      end
    end

    assign in_range[c] = (LEN_W'(head_tone) < regs_mode_active[c].length);
  end

  // Head selection. The PRIOR bit picks between two terms formed from registers.
  assign head_rule = rule[head_ctx][head_gen];
  assign head_held = head_prior ? !prior_open[head_ctx][head_gen] : !rule_open[head_ctx][head_gen];
  assign head_counts = head_prior ? prior_counts[head_ctx][head_gen] :
      rule_counts[head_ctx][head_gen];
  assign head_in_range = in_range[head_ctx];

  always_comb begin
    case (head_rule)
      RULE_NOCHAN:  head_own_status = ST_NOCHAN;
      RULE_HOLD:    head_own_status = ST_HOLD;
      RULE_CURRENT: head_own_status = head_in_range ? ST_OK : ST_RANGE;
      default:      head_own_status = ST_STALE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Pairing with the prior stream
  // ---------------------------------------------------------------------------
  // A vector with PRIOR set takes the head beat, or at an expiry with no beat
  // leaves a PRIOR record without one. The void case decides the slots, the
  // store read, the credit and the in-flight count. The tuser compare changes
  // only the record's status and whether the beat leaves the FIFO.
  prior_tag_t head_tag;
  prior_tag_t prior_head_tag;
  logic       head_tag_equal;

  assign head_tag       = vec_tuser[PRIOR_USER_W-1:0];
  assign head_tag_equal = (prior_head_tag == head_tag);
  assign head_take      = head_prior && beat_ok;
  assign head_void      = head_prior && !beat_ok;
  assign head_mismatch  = head_take && !head_tag_equal;
  assign head_status    = head_void ? ST_PRIOR : head_own_status;

  always_comb begin
    head_record_status = head_status;
    head_accept_status = head_status;
    if (head_mismatch) begin
      head_record_status = (head_status == ST_OK) ? ST_PRIOR_LIVE : ST_PRIOR;
      head_accept_status = ST_PRIOR;
    end
  end

  assign head_ok = (head_status == ST_OK);

  // ---------------------------------------------------------------------------
  // Slot count
  // ---------------------------------------------------------------------------
  // A vector that reads its entry takes the slots of its tone, a tuser
  // mismatch included, so the compare stays off this path. The table bit
  // never reaches the ready. It loads only the slot and open registers that
  // close the next cycle and the slot's registered two-slot flag.
  logic head_slot_two;

  if (SLOTS_MAX > 1) begin : g_slot
    dmd_vin_slot u_slot (
        .clk               (clk),
        .qrd_vin_slot_valid(qrd_vin_slot_valid),
        .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
        .qrd_vin_slot_tone (qrd_vin_slot_tone),
        .qrd_vin_slot_two  (qrd_vin_slot_two),
        .vin_slot_ctx      (head_ctx),
        .vin_slot_tone     (head_tone),
        .slot_vin_two      (head_slot_two)
    );
  end else begin : g_one_slot
    logic unused_slot;
    assign unused_slot = ^{qrd_vin_slot_valid, qrd_vin_slot_ctx, qrd_vin_slot_tone,
                           qrd_vin_slot_two};
    assign head_slot_two = 1'b0;
  end

  assign head_two_slot = head_ok && head_slot_two;

  // ---------------------------------------------------------------------------
  // Credits, slot and admission
  // ---------------------------------------------------------------------------
  logic [D_OUT_W-1:0] credit_q;
  logic [D_OUT_W-1:0] credit_keep;
  logic [D_OUT_W-1:0] credit_take;
  logic               slot_busy_q;
  logic               open_q;
  logic               admit;

  assign credit_keep = credit_q + D_OUT_W'(out_vin_credit);
  assign credit_take = credit_keep - D_OUT_W'(1);

  // Ready is gated by the synchronized reset so that the first transfer can
  // happen on the edge that ends reset. The shared admission leaves the gate
  // out to keep it off the port's net, because every control register it
  // drives is held in reset while the gate is closed. The per-context
  // admission below still carries the gate, where it is redundant.
  assign vec_tready = rst_n && open_q && !head_held;
  assign admit = vec_tvalid && open_q && !head_held;

  // Open means a credit is free and no second slot is due
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q    <= D_OUT_W'(D_OUT);
      slot_busy_q <= 1'b0;
      open_q      <= 1'b1;
    end else begin
      credit_q    <= admit ? credit_take : credit_keep;
      slot_busy_q <= admit && head_two_slot;
      open_q      <= admit ? ((credit_take != '0) && !head_two_slot) : (credit_keep != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Prior FIFO, refusal, late list and owed count
  // ---------------------------------------------------------------------------
  logic                              prior_take;
  logic                              prior_void;
  logic       [    PRIOR_DATA_W-1:0] prior_taken_data;
  logic                              unused_prior_tlast;

  // Refusal, repeat mark, late list and owed count are read only by the bound
  // checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              prior_refused;
  logic                              prior_head_repeat;
  logic       [PRIOR_LATE_DEPTH-1:0] prior_late_valid;
  logic       [PRIOR_LATE_DEPTH-1:0] prior_late_weak;
  prior_tag_t [PRIOR_LATE_DEPTH-1:0] prior_late_tag;
  logic       [    PRIOR_OWED_W-1:0] prior_owed;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prior_take = admit && head_take;
  assign prior_void = admit && head_void;

  // Pairing ignores the prior stream's tlast
  assign unused_prior_tlast = prior_tlast;

  dmd_vin_prior u_prior (
      .clk                  (clk),
      .rst_n                (rst_n),
      .prior_tvalid         (prior_tvalid),
      .prior_tready         (prior_tready),
      .prior_tdata          (prior_tdata),
      .prior_tuser          (prior_tuser),
      .vin_prior_take       (prior_take),
      .vin_prior_void       (prior_void),
      .vin_prior_tag_equal  (head_tag_equal),
      .vin_prior_tag        (head_tag),
      .prior_vin_beat_ok    (beat_ok),
      .prior_vin_refused    (prior_refused),
      .prior_vin_head_tag   (prior_head_tag),
      .prior_vin_head_repeat(prior_head_repeat),
      .prior_vin_late_valid (prior_late_valid),
      .prior_vin_late_weak  (prior_late_weak),
      .prior_vin_late_tag   (prior_late_tag),
      .prior_vin_owed       (prior_owed),
      .prior_vin_taken_data (prior_taken_data)
  );

  // ---------------------------------------------------------------------------
  // Hold limit
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0] hold_count_q;
  logic              hold_advance;
  logic              hold_reach_now;
  logic              hold_reach_step;
  logic              expired_next;

  assign hold_advance = vec_tvalid && head_counts;

  // The expiry is decided for the count of the next cycle against the limit
  // of this one, which is why a HOLD_LIMIT write reaches it a cycle late
  assign hold_reach_now = (hold_count_q >= regs_hold_limit);
  assign hold_reach_step = ((HOLD_W + 1)'(hold_count_q) + (HOLD_W + 1)'(1)) >=
      (HOLD_W + 1)'(regs_hold_limit);
  assign expired_next = (regs_hold_limit != '0) && !admit &&
      (hold_advance ? hold_reach_step : hold_reach_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
    end else if (admit) begin
      hold_count_q <= '0;
    end else if (hold_advance && (hold_count_q != '1)) begin
      hold_count_q <= hold_count_q + HOLD_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_q <= 1'b0;
    end else begin
      expired_q <= expired_next;
    end
  end

  // ---------------------------------------------------------------------------
  // In-flight counts
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0]              admit_ctx;
  logic [NCTX-1:0]              done_ctx;
  logic [NCTX-1:0][D_OUT_W-1:0] inflight_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    logic [D_OUT_W-1:0] inflight_next;
    logic               idle_next;

    // Error records read neither the store nor the mode, so only vectors
    // admitted OK are in flight. A current-generation vector is never held
    // unless it waits for a beat, so its admission needs only the open flag
    // and the pairing terms, which come from registers.
    assign admit_ctx[c] = vec_tvalid && rst_n && open_q && (head_ctx == CTX_W'(c)) &&
        (rule[c][head_gen] == RULE_CURRENT) && in_range[c] && !(head_prior && !beat_ok);
    assign done_ctx[c] = out_vin_done && (out_vin_done_ctx == CTX_W'(c));

    // The next idle flag comes from the present count, not the next one, to
    // keep the admission off a compare
    always_comb begin
      inflight_next = inflight_q[c];
      idle_next     = (inflight_q[c] == '0);
      if (admit_ctx[c] && !done_ctx[c]) begin
        inflight_next = inflight_q[c] + D_OUT_W'(1);
        idle_next     = 1'b0;
      end else if (done_ctx[c] && !admit_ctx[c]) begin
        inflight_next = inflight_q[c] - D_OUT_W'(1);
        idle_next     = (inflight_q[c] == D_OUT_W'(1));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[c] <= '0;
        idle_q[c]     <= 1'b1;
      end else begin
        inflight_q[c] <= inflight_next;
        idle_q[c]     <= idle_next;
      end
    end
  end

  assign vin_chin_idle     = idle_q;
  assign vin_regs_inflight = inflight_q;

  // ---------------------------------------------------------------------------
  // Admission events, registered
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vin_regs_accept     <= 1'b0;
      vin_chst_fail_valid <= 1'b0;
    end else begin
      vin_regs_accept     <= admit;
      vin_chst_fail_valid <= admit && (head_status == ST_HOLD);
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      vin_regs_accept_ctx    <= head_ctx;
      vin_regs_accept_status <= head_accept_status;
      vin_chst_fail_ctx      <= head_ctx;
      vin_chst_fail_gen      <= head_gen;
    end
  end

  // ---------------------------------------------------------------------------
  // LLR factor of every context
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0][SCALE_DIGITS-1:0][PP_W-1:0] ctx_factor_pp_q;
  logic [NCTX-1:0][    FACTOR_W-1:0]           ctx_factor;
  logic [NCTX-1:0][    FACTOR_W-1:0]           ctx_factor_q;

  // The factor follows the active mode two cycles late. A mode changes only at
  // a commit, which leaves the context in WRITE until its whole channel is
  // stored, so no vector of the context is admitted OK before the factor has
  // settled.
  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      logic [FACTOR_W-1:0] level[SCALE_DIGITS];
      for (int d = 0; d < SCALE_DIGITS; d++) begin
        level[d] = FACTOR_W'(ctx_factor_pp_q[c][d]) << (d * SCALE_DIGIT);
      end
      for (int width = SCALE_DIGITS; width > 1; width = width / 2) begin
        for (int i = 0; i < width / 2; i++) begin
          level[i] = level[2*i] + level[2*i+1];
        end
      end
      ctx_factor[c] = level[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      for (int d = 0; d < SCALE_DIGITS; d++) begin
        ctx_factor_pp_q[c][d] <=
            regs_mode_active[c].n0_inv * regs_mode_active[c].llr_scale[d*SCALE_DIGIT+:SCALE_DIGIT];
      end
    end
    ctx_factor_q <= ctx_factor;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: beat register and store address, repeated for the second slot
  // ---------------------------------------------------------------------------
  logic                 s1_valid_q;
  logic                 s1_second_q;
  logic                 s1_two_slot_q;
  logic                 s1_read_q;
  logic                 s1_prior_ok_q;
  logic   [NRX_MAX-1:0] s1_lane_q;
  vtag_t                s1_tag_q;
  cpx16_t [NRX_MAX-1:0] s1_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q     <= 1'b0;
      s1_second_q    <= 1'b0;
      vin_chst_rd_en <= 1'b0;
    end else begin
      s1_valid_q     <= admit || slot_busy_q;
      s1_second_q    <= slot_busy_q;
      vin_chst_rd_en <= (admit && head_ok) || (slot_busy_q && s1_read_q);
    end
  end

  // The tag is loaded whenever it is offered outside a second slot, so the
  // admission decision drives only the valid and count registers. A beat
  // that is not admitted leaves no valid slot behind it.
  always_ff @(posedge clk) begin
    if (vec_tvalid && !slot_busy_q) begin
      s1_two_slot_q <= head_two_slot;
      s1_read_q     <= head_ok;
      s1_prior_ok_q <= head_take && !head_mismatch && head_ok;
      for (int r = 0; r < NRX_MAX; r++) begin
        s1_lane_q[r] <= head_ok && (NRX_W'(r) < head_mode.nrx);
      end
      s1_tag_q.ctx     <= head_ctx;
      s1_tag_q.tone    <= head_tone;
      s1_tag_q.gen     <= head_gen;
      s1_tag_q.last    <= vec_tlast;
      s1_tag_q.status  <= head_record_status;
      s1_tag_q.bin     <= '0;
      vin_chst_rd_addr <= head_mode.base + ADDR_W'(head_tone);
    end
  end

  // y loads in every cycle with no enable, and stage 2 takes it from the
  // registered slot flags
  always_ff @(posedge clk) begin
    s1_y_q <= vec_tdata;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: mode fields of the slot
  // ---------------------------------------------------------------------------
  logic                          s2_valid_q;
  logic                          s2_read_q;
  slot_meta_t                    s2_meta_q;
  cpx16_t     [     NRX_MAX-1:0] s2_y_q;
  logic       [PRIOR_DATA_W-1:0] s2_prior_q;
  logic       [      GAIN_W-1:0] s2_gain_q;
  // Only the detection and LLR fields of the mode are read here. K and M
  // come from the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_mode_t                     s2_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  // The mode is read a cycle after admission, from the registered context.
  // An admitted vector is in flight, and a context's mode changes only while
  // it has none, so this is the mode that admission saw.
  assign s2_mode = regs_mode_active[s1_tag_q.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_read_q          <= s1_read_q;
      s2_meta_q.valid    <= 1'b1;
      s2_meta_q.two_slot <= s1_two_slot_q;
      s2_meta_q.second   <= s1_second_q;
      s2_meta_q.tag      <= s1_tag_q;
      if (s1_read_q) begin
        s2_meta_q.dmode.nss        <= s2_mode.nss;
        s2_meta_q.dmode.ped_shift  <= s2_mode.ped_shift;
        s2_meta_q.lmode.llr_factor <= ctx_factor_q[s1_tag_q.ctx];
        s2_meta_q.lmode.clip       <= s2_mode.clip;
        s2_meta_q.lmode.ext        <= s2_mode.ext;
        s2_meta_q.lmode.label_map  <= s2_mode.label_map;
        s2_meta_q.lmode.label_inv  <= s2_mode.label_inv;
        s2_gain_q                  <= s2_mode.gain;
      end else begin
        s2_meta_q.dmode <= DMODE_ERROR;
        s2_meta_q.lmode <= '0;
        s2_gain_q       <= '0;
      end
    end
  end

  // The second slot keeps the y and the beat of the first, and an error
  // record carries neither. Lanes at or above NRX are zeroed so that unknown
  // values there never reach a record in simulation.
  always_ff @(posedge clk) begin
    if (s1_valid_q && !s1_second_q) begin
      for (int r = 0; r < NRX_MAX; r++) begin
        s2_y_q[r] <= s1_lane_q[r] ? s1_y_q[r] : '0;
      end
      s2_prior_q <= s1_prior_ok_q ? prior_taken_data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment with the store data
  // ---------------------------------------------------------------------------
  // The entry leaves the store RAM_RD_LAT cycles after the address register,
  // so the slot waits RAM_RD_LAT - 1 cycles more after stage 2.
  localparam int ALIGN = RAM_RD_LAT - 1;

  logic                          align_valid_q   [ALIGN];
  logic                          align_read_q    [ALIGN];
  slot_meta_t                    align_meta_q    [ALIGN];
  cpx16_t     [     NRX_MAX-1:0] align_y_q       [ALIGN];
  logic       [PRIOR_DATA_W-1:0] align_prior_q   [ALIGN];
  logic       [      GAIN_W-1:0] align_gain_q    [ALIGN];
  // Each group of the rotation loads on a copy of the slot valid. Synthesis
  // would merge the copies, so they are kept.
  (* keep *)
  logic       [   ROT_LOADS-1:0] align_load_q;
  logic                          align_last_next;

  if (ALIGN > 1) begin : g_align_last
    assign align_last_next = align_valid_q[ALIGN-2];
  end else begin : g_align_first
    assign align_last_next = s2_valid_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < ALIGN; a++) begin
        align_valid_q[a] <= 1'b0;
      end
      align_load_q <= '0;
    end else begin
      align_valid_q[0] <= s2_valid_q;
      for (int a = 1; a < ALIGN; a++) begin
        align_valid_q[a] <= align_valid_q[a-1];
      end
      align_load_q <= {ROT_LOADS{align_last_next}};
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      align_read_q[0]  <= s2_read_q;
      align_meta_q[0]  <= s2_meta_q;
      align_y_q[0]     <= s2_y_q;
      align_prior_q[0] <= s2_prior_q;
      align_gain_q[0]  <= s2_gain_q;
    end
    for (int a = 1; a < ALIGN; a++) begin
      if (align_valid_q[a-1]) begin
        align_read_q[a]  <= align_read_q[a-1];
        align_meta_q[a]  <= align_meta_q[a-1];
        align_y_q[a]     <= align_y_q[a-1];
        align_prior_q[a] <= align_prior_q[a-1];
        align_gain_q[a]  <= align_gain_q[a-1];
      end
    end
  end

  // K and M of a slot that reads its entry come from the entry, and the bin
  // only for a record with status OK
  always_comb begin
    vin_rot_meta       = align_meta_q[ALIGN-1];
    vin_rot_meta.valid = align_valid_q[ALIGN-1];
    if (align_read_q[ALIGN-1]) begin
      vin_rot_meta.dmode.k = chst_vin_rd_entry.tmode.k;
      vin_rot_meta.dmode.m = chst_vin_rd_entry.tmode.m;
    end else begin
      vin_rot_meta.dmode.k = DMODE_ERROR.k;
      vin_rot_meta.dmode.m = DMODE_ERROR.m;
    end
    if (align_meta_q[ALIGN-1].tag.status == ST_OK) begin
      vin_rot_meta.tag.bin = chst_vin_rd_entry.tmode.bin;
    end
  end

  assign vin_rot_y      = align_y_q[ALIGN-1];
  assign vin_rot_load   = align_load_q;
  assign vin_apri_prior = align_prior_q[ALIGN-1];
  assign vin_apri_gain  = align_gain_q[ALIGN-1];

  assign vin_rot_entry  = align_read_q[ALIGN-1] ? chst_vin_rd_entry : '0;

endmodule
