// =============================================================================
// dmd_vin_formal_chk.sv : formal admission properties for simulation
// =============================================================================

module dmd_vin_formal_chk
  import dmd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      vec_tvalid,
    input logic                                      vec_tready,
    input logic                                      vec_tlast,
    input logic        [VEC_USER_W-1:0]              vec_tuser,
    input ctx_mode_t   [      NCTX-1:0]              regs_mode_active,
    input logic        [    HOLD_W-1:0]              regs_hold_limit,
    input ctx_state_e  [      NCTX-1:0]              chst_state,
    input logic        [      NCTX-1:0][  GEN_W-1:0] chst_gen,
    input logic        [      NCTX-1:0]              chst_fail_valid,
    input logic        [      NCTX-1:0][  GEN_W-1:0] chst_fail_gen,
    input logic        [      NCTX-1:0]              chin_pending,
    input logic                                      out_vin_credit,
    input logic                                      vin_chst_fail_valid,
    input logic        [     CTX_W-1:0]              vin_chst_fail_ctx,
    input logic        [     GEN_W-1:0]              vin_chst_fail_gen,
    input rec_status_e                               head_status,
    input logic                                      head_slot_two,
    input logic                                      slot_busy_q,
    input logic                                      qrd_vin_slot_valid,
    input logic        [     CTX_W-1:0]              qrd_vin_slot_ctx,
    input logic        [    TONE_W-1:0]              qrd_vin_slot_tone,
    input logic                                      qrd_vin_slot_two,
    input logic        [      NCTX-1:0][D_OUT_W-1:0] vin_regs_inflight,
    input slot_meta_t                                vin_rot_meta,
    input logic                                      beat_ok
);

  localparam int CNT_W = D_OUT_W + 1;
  localparam int SUM_W = CNT_W + 2;

  // ---------------------------------------------------------------------------
  // Admission table, first match
  // ---------------------------------------------------------------------------
  logic [ CTX_W-1:0] ctx;
  logic [TONE_W-1:0] tone;
  logic [ GEN_W-1:0] gen;
  logic              live;
  logic              gen_now;
  logic              gen_next;
  logic              rule1;
  logic              rule2;
  logic              rule3;
  logic              rule4;
  logic              rule5;
  logic              rule6;
  logic              rule_held;
  logic              expired;
  logic              accept;
  logic              in_range;
  logic              drained;
  logic              two_slot;
  logic              prior_bit;
  logic              take;
  logic              beatless;
  logic              blocked;
  logic              counts;
  logic              own_ok;
  logic              table_written;
  logic              table_two;

  assign ctx = vec_tuser[CTX_W-1:0];
  assign tone = vec_tuser[CTX_W+:TONE_W];
  assign gen = vec_tuser[CTX_W+TONE_W+:GEN_W];
  assign live = (chst_state[ctx] == CTX_READY) || (chst_state[ctx] == CTX_DRAIN);
  assign gen_now = (gen == chst_gen[ctx]);
  assign gen_next = (gen == GEN_W'(chst_gen[ctx] + 2'd1));

  assign rule1 = chst_fail_valid[ctx] && (chst_fail_gen[ctx] == gen);
  assign rule2 = !rule1 && (chst_state[ctx] == CTX_EMPTY);
  assign rule3 = !rule1 && !rule2 && live && gen_now;
  assign rule4 = !rule1 && !rule2 && !rule3 && live && gen_next;
  assign rule5 = !rule1 && !rule2 && !rule3 && !rule4 && (chst_state[ctx] == CTX_WRITE) &&
      (gen_now || gen_next);
  assign rule6 = !rule1 && !rule2 && !rule3 && !rule4 && !rule5;
  assign accept = vec_tvalid && vec_tready;
  assign in_range = {1'b0, tone} < regs_mode_active[ctx].length;

  // A drained context with a write pending holds its current vectors
  assign drained = chin_pending[ctx] && (vin_regs_inflight[ctx] == '0);
  assign rule_held = rule2 || (rule3 && drained) || rule4 || rule5;

  // Pairing rule P1 of a vector with PRIOR set. Whether a beat can be taken
  // is checked against a model of the prior stream in dmd_vin_prior_chk.
  assign prior_bit = vec_tuser[VEC_USER_W-1];
  assign take = prior_bit && beat_ok;
  assign beatless = prior_bit && !beat_ok;
  assign blocked = beatless || rule_held;
  assign counts = beatless || (rule_held && !chin_pending[ctx] && (chst_state[ctx] != CTX_WRITE));
  assign two_slot = !beatless && rule3 && in_range && !rule_held && table_two;

  // ---------------------------------------------------------------------------
  // Slot table, as last written for every context and tone
  // ---------------------------------------------------------------------------
  // Like the table, the model keeps its bits through a reset. A context's
  // written flags clear when it enters WRITE, so an OK admission must read a
  // bit written by its own generation's tones.
  logic       [NCTX-1:0][TONES-1:0] table_bit_q;
  logic       [NCTX-1:0][TONES-1:0] table_set_q = '0;
  ctx_state_e [NCTX-1:0]            state_prev_q;

  always_ff @(posedge clk) begin
    state_prev_q <= chst_state;
    for (int c = 0; c < NCTX; c++) begin
      if ((chst_state[c] == CTX_WRITE) && (state_prev_q[c] != CTX_WRITE)) begin
        table_set_q[c] <= '0;
      end
    end
    if (qrd_vin_slot_valid && (int'(qrd_vin_slot_tone) < TONES)) begin
      table_bit_q[qrd_vin_slot_ctx][qrd_vin_slot_tone] <= qrd_vin_slot_two;
      table_set_q[qrd_vin_slot_ctx][qrd_vin_slot_tone] <= 1'b1;
    end
  end

  assign own_ok = !beatless && rule3 && in_range && !rule_held;
  assign table_written = (int'(tone) < TONES) && table_set_q[ctx][tone];
  assign table_two = (SLOTS_MAX > 1) && table_written && table_bit_q[ctx][tone];

  // ---------------------------------------------------------------------------
  // Hold count, credits and slot, kept apart from the design
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0] hold_q;
  logic [HOLD_W-1:0] limit_q;
  logic [ CNT_W-1:0] credit_q;
  logic              second_due_q;
  logic [ SUM_W-1:0] inflight_sum;

  // The hold rule reads the limit of the previous cycle
  assign expired = (limit_q != '0) && (hold_q >= limit_q);

  always_comb begin
    inflight_sum = '0;
    for (int c = 0; c < NCTX; c++) begin
      inflight_sum = inflight_sum + SUM_W'(vin_regs_inflight[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= '0;
      limit_q      <= '0;
      credit_q     <= CNT_W'(D_OUT);
      second_due_q <= 1'b0;
    end else begin
      if (accept) begin
        hold_q <= '0;
      end else if (vec_tvalid && counts && (hold_q != '1)) begin
        hold_q <= hold_q + 1'b1;
      end
      limit_q      <= regs_hold_limit;
      credit_q     <= credit_q - CNT_W'(accept) + CNT_W'(out_vin_credit);
      second_due_q <= accept && two_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Table rules
  // ---------------------------------------------------------------------------
  a_rule_nochan :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && !beatless && rule1) |-> (head_status == ST_NOCHAN));

  a_rule_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vec_tvalid && blocked && !expired) |-> !vec_tready);

  a_rule_hold_expiry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && !beatless && rule_held) |-> (expired && (head_status == ST_HOLD)));

  a_rule_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && !beatless && rule3 && !rule_held) |->
      (head_status == (in_range ? ST_OK : ST_RANGE)));

  a_rule_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && !beatless && rule6) |-> (head_status == ST_STALE));

  // Without a beat only at the expiry, and the generation does not fail
  a_rule_prior_void :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && beatless) |-> ((head_status == ST_PRIOR) && expired));

  a_rule_prior_void_keeps_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && beatless) |=> !vin_chst_fail_valid);

  // With a beat at the expiry the vector fails its generation, matching or not
  a_rule_prior_hold_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && take && rule_held) |=> vin_chst_fail_valid);

  a_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vec_tvalid && (credit_q != '0) && !second_due_q && !(blocked && !expired)) |->
      vec_tready);

  // The expiry leaves registered, naming the head admitted a cycle earlier
  a_fail_names_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      vin_chst_fail_valid |-> ((vin_chst_fail_ctx == $past(
      ctx
  )) && (vin_chst_fail_gen == $past(
      gen
  ))));

  // ---------------------------------------------------------------------------
  // Credits and in-flight counts
  // ---------------------------------------------------------------------------
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (credit_q <= CNT_W'(D_OUT)) && (!accept || (credit_q != '0)));

  a_inflight_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      inflight_sum <= SUM_W'(D_OUT) - SUM_W'(credit_q));

  // ---------------------------------------------------------------------------
  // Two-slot vectors
  // ---------------------------------------------------------------------------
  a_second_closed :
  assert property (@(posedge clk) disable iff (!rst_n) second_due_q |-> !vec_tready);

  a_second_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && vin_rot_meta.two_slot && !vin_rot_meta.second) |=>
      (vin_rot_meta.valid && vin_rot_meta.second && vin_rot_meta.two_slot &&
       (vin_rot_meta.tag == $past(
      vin_rot_meta.tag
  ))));

  a_second_has_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && vin_rot_meta.second) |->
      $past(
      vin_rot_meta.valid && vin_rot_meta.two_slot && !vin_rot_meta.second
  ));

  // The table bit at the port is the one last written for the head's context
  // and tone, and the slot register takes it at admission
  a_slot_bit_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vec_tvalid && own_ok && table_written) |->
      (head_slot_two == ((SLOTS_MAX > 1) && table_bit_q[ctx][tone])));

  a_slot_busy_from_table :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy_q == second_due_q);

  // Every vector admitted OK reads a bit written since its context's commit
  a_slot_bit_written :
  assert property (@(posedge clk) disable iff (!rst_n) (accept && own_ok) |-> table_written);

  // Each accepted vector keeps its tlast
  a_slot_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && !vin_rot_meta.second) |->
      (vin_rot_meta.tag.last == $past(
      vec_tlast, LAT_VIN
  )));

endmodule

bind dmd_vin dmd_vin_formal_chk u_dmd_vin_formal_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .vec_tvalid         (vec_tvalid),
    .vec_tready         (vec_tready),
    .vec_tlast          (vec_tlast),
    .vec_tuser          (vec_tuser),
    .regs_mode_active   (regs_mode_active),
    .regs_hold_limit    (regs_hold_limit),
    .chst_state         (chst_state),
    .chst_gen           (chst_gen),
    .chst_fail_valid    (chst_fail_valid),
    .chst_fail_gen      (chst_fail_gen),
    .chin_pending       (chin_pending),
    .out_vin_credit     (out_vin_credit),
    .vin_chst_fail_valid(vin_chst_fail_valid),
    .vin_chst_fail_ctx  (vin_chst_fail_ctx),
    .vin_chst_fail_gen  (vin_chst_fail_gen),
    .head_status        (head_status),
    .head_slot_two      (head_slot_two),
    .slot_busy_q        (slot_busy_q),
    .qrd_vin_slot_valid (qrd_vin_slot_valid),
    .qrd_vin_slot_ctx   (qrd_vin_slot_ctx),
    .qrd_vin_slot_tone  (qrd_vin_slot_tone),
    .qrd_vin_slot_two   (qrd_vin_slot_two),
    .vin_regs_inflight  (vin_regs_inflight),
    .vin_rot_meta       (vin_rot_meta),
    .beat_ok            (beat_ok)
);
