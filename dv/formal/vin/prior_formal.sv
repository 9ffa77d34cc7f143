// =============================================================================
// prior_formal.sv : formal harness of prior pairing
// =============================================================================

module prior_formal
  import dmd_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     vec_tvalid,
    input logic       [  VEC_DATA_W-1:0]            vec_tdata,
    input logic                                     vec_tlast,
    input logic       [  VEC_USER_W-1:0]            vec_tuser,
    input logic                                     prior_tvalid,
    input logic       [PRIOR_DATA_W-1:0]            prior_tdata,
    input logic                                     prior_tlast,
    input logic       [PRIOR_USER_W-1:0]            prior_tuser,
    input ctx_mode_t  [        NCTX-1:0]            regs_mode_active,
    input logic       [      HOLD_W-1:0]            regs_hold_limit,
    input ctx_state_e [        NCTX-1:0]            chst_state,
    input logic       [        NCTX-1:0][GEN_W-1:0] chst_gen,
    input logic       [        NCTX-1:0]            chst_fail_valid,
    input logic       [        NCTX-1:0][GEN_W-1:0] chst_fail_gen,
    input logic       [        NCTX-1:0]            chin_pending,
    input entry_t                                   chst_vin_rd_entry,
    input logic                                     qrd_vin_slot_valid,
    input logic       [       CTX_W-1:0]            qrd_vin_slot_ctx,
    input logic       [      TONE_W-1:0]            qrd_vin_slot_tone,
    input logic                                     qrd_vin_slot_two,
    input logic                                     out_vin_credit,
    input logic                                     out_vin_done,
    input logic       [       CTX_W-1:0]            out_vin_done_ctx
);

  localparam int LATE = PRIOR_LATE_DEPTH;
  localparam int LATE_ENTRIES = 4;
  localparam int OWED_BITS = 16;
  localparam int CNT_W = D_OUT_W + 1;
  localparam int SUM_W = CNT_W + 2;

  logic                                        vec_tready;
  logic                                        prior_tready;
  logic        [        NCTX-1:0]              vin_chin_idle;
  logic                                        vin_chst_rd_en;
  logic        [      ADDR_W-1:0]              vin_chst_rd_addr;
  logic                                        vin_chst_fail_valid;
  logic        [       CTX_W-1:0]              vin_chst_fail_ctx;
  logic        [       GEN_W-1:0]              vin_chst_fail_gen;
  logic                                        vin_regs_accept;
  logic        [       CTX_W-1:0]              vin_regs_accept_ctx;
  rec_status_e                                 vin_regs_accept_status;
  logic        [        NCTX-1:0][D_OUT_W-1:0] vin_regs_inflight;
  slot_meta_t                                  vin_rot_meta;
  logic        [   ROT_LOADS-1:0]              vin_rot_load;
  cpx16_t      [     NRX_MAX-1:0]              vin_rot_y;
  entry_t                                      vin_rot_entry;
  logic        [PRIOR_DATA_W-1:0]              vin_apri_prior;
  logic        [      GAIN_W-1:0]              vin_apri_gain;

  dmd_vin u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .vec_tvalid            (vec_tvalid),
      .vec_tready            (vec_tready),
      .vec_tdata             (vec_tdata),
      .vec_tlast             (vec_tlast),
      .vec_tuser             (vec_tuser),
      .prior_tvalid          (prior_tvalid),
      .prior_tready          (prior_tready),
      .prior_tdata           (prior_tdata),
      .prior_tlast           (prior_tlast),
      .prior_tuser           (prior_tuser),
      .regs_mode_active      (regs_mode_active),
      .regs_hold_limit       (regs_hold_limit),
      .chst_state            (chst_state),
      .chst_gen              (chst_gen),
      .chst_fail_valid       (chst_fail_valid),
      .chst_fail_gen         (chst_fail_gen),
      .chin_pending          (chin_pending),
      .chst_vin_rd_entry     (chst_vin_rd_entry),
      .qrd_vin_slot_valid    (qrd_vin_slot_valid),
      .qrd_vin_slot_ctx      (qrd_vin_slot_ctx),
      .qrd_vin_slot_tone     (qrd_vin_slot_tone),
      .qrd_vin_slot_two      (qrd_vin_slot_two),
      .out_vin_credit        (out_vin_credit),
      .out_vin_done          (out_vin_done),
      .out_vin_done_ctx      (out_vin_done_ctx),
      .vin_chin_idle         (vin_chin_idle),
      .vin_chst_rd_en        (vin_chst_rd_en),
      .vin_chst_rd_addr      (vin_chst_rd_addr),
      .vin_chst_fail_valid   (vin_chst_fail_valid),
      .vin_chst_fail_ctx     (vin_chst_fail_ctx),
      .vin_chst_fail_gen     (vin_chst_fail_gen),
      .vin_regs_accept       (vin_regs_accept),
      .vin_regs_accept_ctx   (vin_regs_accept_ctx),
      .vin_regs_accept_status(vin_regs_accept_status),
      .vin_regs_inflight     (vin_regs_inflight),
      .vin_rot_meta          (vin_rot_meta),
      .vin_rot_load          (vin_rot_load),
      .vin_rot_y             (vin_rot_y),
      .vin_rot_entry         (vin_rot_entry),
      .vin_apri_prior        (vin_apri_prior),
      .vin_apri_gain         (vin_apri_gain)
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
  // Admission table of the vector's own outcome, first match
  // ---------------------------------------------------------------------------
  logic        [ CTX_W-1:0] ctx;
  logic        [TONE_W-1:0] tone;
  logic        [ GEN_W-1:0] gen;
  prior_tag_t               vec_tag;
  logic                     prior_bit;
  logic                     live;
  logic                     gen_now;
  logic                     gen_next;
  logic                     rule1;
  logic                     rule2;
  logic                     rule3;
  logic                     rule4;
  logic                     rule5;
  logic                     rule_held;
  logic                     drained;
  logic                     in_range;
  rec_status_e              own_status;

  assign ctx = vec_tuser[CTX_W-1:0];
  assign tone = vec_tuser[CTX_W+:TONE_W];
  assign gen = vec_tuser[CTX_W+TONE_W+:GEN_W];
  assign vec_tag = prior_tag_t'(vec_tuser[PRIOR_USER_W-1:0]);
  assign prior_bit = vec_tuser[VEC_USER_W-1];
  assign live = (chst_state[ctx] == CTX_READY) || (chst_state[ctx] == CTX_DRAIN);
  assign gen_now = (gen == chst_gen[ctx]);
  assign gen_next = (gen == GEN_W'(chst_gen[ctx] + 2'd1));

  assign rule1 = chst_fail_valid[ctx] && (chst_fail_gen[ctx] == gen);
  assign rule2 = !rule1 && (chst_state[ctx] == CTX_EMPTY);
  assign rule3 = !rule1 && !rule2 && live && gen_now;
  assign rule4 = !rule1 && !rule2 && !rule3 && live && gen_next;
  assign rule5 = !rule1 && !rule2 && !rule3 && !rule4 && (chst_state[ctx] == CTX_WRITE) &&
      (gen_now || gen_next);
  assign in_range = {1'b0, tone} < regs_mode_active[ctx].length;
  assign rule_held = rule2 || (rule3 && drained) || rule4 || rule5;

  always_comb begin
    if (rule1) begin
      own_status = ST_NOCHAN;
    end else if (rule_held) begin
      own_status = ST_HOLD;
    end else if (rule3) begin
      own_status = in_range ? ST_OK : ST_RANGE;
    end else begin
      own_status = ST_STALE;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference of section 5.4
  // ---------------------------------------------------------------------------
  logic                                     ref_prior_tready;
  logic       [$clog2(PRIOR_DEPTH + 2)-1:0] ref_count;
  logic                                     ref_head_ripe;
  prior_tag_t                               ref_head_tag;
  logic       [           PRIOR_DATA_W-1:0] ref_head_data;
  logic                                     ref_head_repeat;
  logic       [                   LATE-1:0] ref_late_hit;
  logic       [                   LATE-1:0] ref_late_gone;
  logic       [                   LATE-1:0] ref_late_oldest;
  logic                                     ref_oldest_hit;
  logic                                     ref_head_late;
  logic                                     ref_head_suspect;
  logic                                     ref_beat_ok;
  logic                                     ref_drop;
  logic                                     ref_take;
  logic                                     ref_match;
  logic                                     ref_refuse;
  logic                                     ref_consume;
  logic                                     ref_beatless;
  logic                                     ref_weaken;
  logic                                     ref_harden;
  logic                                     ref_shed;
  logic                                     ref_enlist;
  logic                                     ref_join_weak;
  logic                                     ref_refused;
  logic       [                   LATE-1:0] ref_late_valid;
  prior_tag_t [                   LATE-1:0] ref_late_tag;
  logic       [                   LATE-1:0] ref_late_weak;
  logic       [                   LATE-1:0] ref_late_expiry;
  logic       [           PRIOR_OWED_W-1:0] ref_owed;

  dmd_vin_prior_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .prior_tvalid    (prior_tvalid),
      .prior_tready    (prior_tready),
      .prior_tdata     (prior_tdata),
      .prior_tuser     (prior_tuser),
      .vec_tvalid      (vec_tvalid),
      .vec_tready      (vec_tready),
      .vec_tuser       (vec_tuser),
      .ref_prior_tready(ref_prior_tready),
      .ref_count       (ref_count),
      .ref_head_ripe   (ref_head_ripe),
      .ref_head_tag    (ref_head_tag),
      .ref_head_data   (ref_head_data),
      .ref_head_repeat (ref_head_repeat),
      .ref_late_hit    (ref_late_hit),
      .ref_late_gone   (ref_late_gone),
      .ref_late_oldest (ref_late_oldest),
      .ref_oldest_hit  (ref_oldest_hit),
      .ref_head_late   (ref_head_late),
      .ref_head_suspect(ref_head_suspect),
      .ref_beat_ok     (ref_beat_ok),
      .ref_drop        (ref_drop),
      .ref_take        (ref_take),
      .ref_match       (ref_match),
      .ref_refuse      (ref_refuse),
      .ref_consume     (ref_consume),
      .ref_beatless    (ref_beatless),
      .ref_weaken      (ref_weaken),
      .ref_harden      (ref_harden),
      .ref_shed        (ref_shed),
      .ref_enlist      (ref_enlist),
      .ref_join_weak   (ref_join_weak),
      .ref_refused     (ref_refused),
      .ref_late_valid  (ref_late_valid),
      .ref_late_tag    (ref_late_tag),
      .ref_late_weak   (ref_late_weak),
      .ref_late_expiry (ref_late_expiry),
      .ref_owed        (ref_owed)
  );

  logic handshake;
  logic waits;
  logic mismatch;

  assign handshake = vec_tvalid && vec_tready;
  assign waits     = prior_bit && !ref_beat_ok;
  assign mismatch  = ref_take && !ref_match;

  // ---------------------------------------------------------------------------
  // Hold count, credits and in-flight counts
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0]            hold_q;
  logic [HOLD_W-1:0]            limit_q;
  logic                         expired;
  logic                         blocked;
  logic                         counts;
  logic                         two_slot;
  logic [ CNT_W-1:0]            credit_q;
  logic [  NCTX-1:0][CNT_W-1:0] inflight_q;
  logic [ SUM_W-1:0]            inflight_sum;
  logic                         second_due_q;

  // A drained context with a write pending holds its current vectors
  assign drained  = chin_pending[ctx] && (inflight_q[ctx] == '0);

  // The hold rule reads the limit of the previous cycle
  assign expired  = (limit_q != '0) && (hold_q >= limit_q);
  assign blocked  = waits || rule_held;
  assign counts   = waits || (rule_held && !chin_pending[ctx] && (chst_state[ctx] != CTX_WRITE));

  // A mismatch keeps the slots of the vector's own outcome. The slot table
  // is free here, and the slot proof shows that its bit at the port is the
  // one last written for the context and tone.
  assign two_slot = !waits && (own_status == ST_OK) && u_dut.head_slot_two;

  always_comb begin
    inflight_sum = '0;
    for (int c = 0; c < NCTX; c++) begin
      inflight_sum = inflight_sum + SUM_W'(inflight_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= '0;
      limit_q      <= '0;
      credit_q     <= CNT_W'(D_OUT);
      inflight_q   <= '0;
      second_due_q <= 1'b0;
    end else begin
      if (handshake) begin
        hold_q <= '0;
      end else if (vec_tvalid && counts && (hold_q != '1)) begin
        hold_q <= hold_q + 1'b1;
      end
      limit_q  <= regs_hold_limit;
      credit_q <= credit_q - CNT_W'(handshake) + CNT_W'(out_vin_credit);
      for (int c = 0; c < NCTX; c++) begin
        inflight_q[c] <= inflight_q[c]
            + CNT_W'(handshake && !waits && (own_status == ST_OK) && (ctx == CTX_W'(c)))
            - CNT_W'(out_vin_done && (out_vin_done_ctx == CTX_W'(c)));
      end
      second_due_q <= handshake && two_slot;
    end
  end

  // Records come back only for vectors admitted: a done for an OK vector in
  // flight, a credit for a record no longer in flight
  always_comb begin
    if (out_vin_done) begin
      assume (inflight_q[out_vin_done_ctx] != '0);
    end
    if (out_vin_credit) begin
      assume (SUM_W'(D_OUT) - SUM_W'(credit_q) > inflight_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Admission events and the beat beside each slot
  // ---------------------------------------------------------------------------
  logic                                             acc_q;
  logic                                             acc_fail_q;
  rec_status_e                                      acc_record_q;
  logic        [     LAT_VIN-1:0]                   hist_valid_q;
  logic        [     LAT_VIN-1:0][PRIOR_DATA_W-1:0] hist_prior_q;
  logic        [PRIOR_DATA_W-1:0]                   first_prior_q;
  rec_status_e                                      record;

  always_comb begin
    if (waits || mismatch) begin
      record = ST_PRIOR;
    end else begin
      record = own_status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q        <= 1'b0;
      acc_fail_q   <= 1'b0;
      hist_valid_q <= '0;
    end else begin
      acc_q        <= handshake;
      acc_fail_q   <= handshake && !waits && rule_held;
      hist_valid_q <= {hist_valid_q[LAT_VIN-2:0], handshake};
    end
  end

  always_ff @(posedge clk) begin
    if (handshake) begin
      acc_record_q <= record;
    end
    hist_prior_q <= {
      hist_prior_q[LAT_VIN-2:0],
      (ref_take && ref_match && (own_status == ST_OK)) ? ref_head_data : PRIOR_DATA_W'(0)
    };
    if (vin_rot_meta.valid && !vin_rot_meta.second) begin
      first_prior_q <= vin_apri_prior;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Ready rule and depth
      assert (prior_tready == ref_prior_tready);
      assert (ref_count <= PRIOR_DEPTH);

      // A beat can be taken from the second cycle after its acceptance
      // unless it is late, and the head is the oldest beat not yet taken,
      // with its repeat mark
      assert (u_dut.beat_ok == ref_beat_ok);
      if (ref_head_ripe) begin
        assert (u_dut.prior_head_tag == ref_head_tag);
        assert (u_dut.prior_head_repeat == ref_head_repeat);
      end

      // Refused mark, late list with its weak marks and owed count
      assert (PRIOR_LATE_DEPTH == LATE_ENTRIES);
      assert (PRIOR_OWED_W == OWED_BITS);
      if (ref_count != '0) begin
        assert (u_dut.prior_refused == ref_refused);
      end
      assert (u_dut.prior_late_valid == ref_late_valid);
      assert (u_dut.prior_owed == ref_owed);
      for (int i = 0; i < LATE; i++) begin
        if (ref_late_valid[i]) begin
          assert (u_dut.prior_late_tag[i] == ref_late_tag[i]);
          assert (u_dut.prior_late_weak[i] == ref_late_weak[i]);
        end
      end

      // The reference fills the list from the newest entry and keeps every
      // weak entry older than every firm one
      for (int i = 1; i < LATE; i++) begin
        if (ref_late_valid[i]) begin
          assert (ref_late_valid[i-1]);
          assert (ref_late_weak[i] || !ref_late_weak[i-1]);
        end
      end

      // P1: a PRIOR vector waits for a beat up to the expiry, and goes then
      // with a PRIOR record of its own
      if (vec_tvalid && blocked && !expired) begin
        assert (!vec_tready);
      end
      if (vec_tvalid && (credit_q != '0) && !second_due_q && !(blocked && !expired)) begin
        assert (vec_tready);
      end
      if (ref_beatless) begin
        assert (expired);
        assert (u_dut.head_status == ST_PRIOR);
      end

      // P2 and P3: the vector's own outcome, the record PRIOR on a mismatch
      if (handshake && !waits) begin
        assert (u_dut.head_status == own_status);
      end
      if (ref_take) begin
        assert (u_dut.head_mismatch == mismatch);
      end
      if (handshake) begin
        assert (record_status(u_dut.head_accept_status) == record);
      end
      assert (vin_regs_accept == acc_q);
      if (vin_regs_accept) begin
        assert (record_status(vin_regs_accept_status) == acc_record_q);
      end

      // Only a held vector that takes a beat fails its generation
      assert (vin_chst_fail_valid == acc_fail_q);

      // A mismatch keeps the in-flight count and the slots of its own outcome
      for (int c = 0; c < NCTX; c++) begin
        assert (CNT_W'(vin_regs_inflight[c]) == inflight_q[c]);
      end
      if (second_due_q) begin
        assert (!vec_tready);
      end

      // The slot carries the consumed beat, in both slots
      assert ((vin_rot_meta.valid && !vin_rot_meta.second) == hist_valid_q[LAT_VIN-1]);
      if (vin_rot_meta.valid && !vin_rot_meta.second) begin
        assert (vin_apri_prior == hist_prior_q[LAT_VIN-1]);
      end
      if (vin_rot_meta.valid && vin_rot_meta.second) begin
        assert (vin_apri_prior == first_prior_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (ref_count == PRIOR_DEPTH);
      cover (ref_take && ref_match && (own_status == ST_OK) && (ref_head_data != '0));
      cover (ref_refuse);
      cover (ref_consume && ref_refused && !ref_match);
      cover (ref_take && ref_match && ref_refused);
      cover (ref_drop && (|ref_late_hit));
      cover (ref_drop && (|(ref_late_hit & ref_late_expiry)));
      cover (ref_drop && ((ref_late_hit & (ref_late_hit - 1'b1)) != '0));
      cover (ref_drop && (ref_owed != '0) && !(|ref_late_hit));
      cover (ref_drop && (ref_owed != '0) && (|ref_late_hit));
      cover (ref_beatless && (&ref_late_valid) && !ref_drop);
      cover (ref_beatless && ref_drop);
      cover (ref_take && !ref_match && (own_status == ST_HOLD));

      // Repeat marks and weak entries
      cover (ref_consume && !ref_match && ref_head_repeat);
      cover (ref_weaken && (|ref_late_valid));
      cover (ref_consume && ref_head_suspect && (|(ref_late_hit & ref_late_weak)));
      cover (ref_consume && ref_match && ref_head_suspect && !ref_refused);
      cover (ref_drop && (ref_owed == '0) && (|(ref_late_gone & ref_late_weak)));
      cover (ref_beatless && (&ref_late_valid) && ref_late_weak[LATE-1] && !ref_drop);
      cover (vin_rot_meta.valid && vin_rot_meta.second && (vin_apri_prior != '0));

      // Transitions at the oldest weak entry
      cover (ref_join_weak && ref_late_valid[1] && !ref_late_weak[0]);
      cover (ref_harden && ref_late_valid[1] && ref_late_weak[0]);
      cover (ref_refuse && (|(ref_late_valid & ref_late_weak)) &&
             (|(ref_late_valid & ~ref_late_weak)));
      cover (ref_take && ref_match && ref_refused && ref_late_valid[1]);
      cover (ref_shed && ref_head_repeat && (|(ref_late_valid & ref_late_weak)));
      cover (ref_take && (|(ref_late_hit & ref_late_weak & ~ref_late_oldest)));
    end
  end

endmodule
