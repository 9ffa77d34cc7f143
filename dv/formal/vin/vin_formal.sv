// =============================================================================
// vin_formal.sv : formal harness of vector admission
// =============================================================================

module vin_formal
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

  localparam int CNT_W = D_OUT_W + 1;
  localparam int SUM_W = CNT_W + 2;

  logic                                        vec_tready;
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
  cpx16_t      [     NRX_MAX-1:0]              vin_rot_y;
  entry_t                                      vin_rot_entry;
  logic                                        prior_tready;
  logic        [   ROT_LOADS-1:0]              vin_rot_load;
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

  // Vectors with PRIOR set are paired by the rules of the prior harness
  // (prior_formal.sv); this one proves the table for PRIOR clear, with the
  // prior port driven freely
  always_comb begin
    assume (rst_n == started_q);
    assume (!vec_tuser[VEC_USER_W-1]);
  end

  // ---------------------------------------------------------------------------
  // Admission table, first match, as the interface document gives it
  // ---------------------------------------------------------------------------
  logic        [ CTX_W-1:0] ctx;
  logic        [TONE_W-1:0] tone;
  logic        [ GEN_W-1:0] gen;
  logic                     live;
  logic                     gen_now;
  logic                     gen_next;
  logic                     rule1;
  logic                     rule2;
  logic                     rule3;
  logic                     rule4;
  logic                     rule5;
  logic                     rule6;
  logic                     rule_held;
  logic                     expired;
  logic                     two_slot;
  logic                     accept;
  logic                     drained;
  logic                     in_range;
  rec_status_e              expect_status;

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
  assign in_range = {1'b0, tone} < regs_mode_active[ctx].length;
  assign rule_held = rule2 || (rule3 && drained) || rule4 || rule5;

  always_comb begin
    if (rule1) begin
      expect_status = ST_NOCHAN;
    end else if (rule_held) begin
      expect_status = ST_HOLD;
    end else if (rule3) begin
      expect_status = in_range ? ST_OK : ST_RANGE;
    end else begin
      expect_status = ST_STALE;
    end
  end

  assign accept   = vec_tvalid && vec_tready;
  // The slot table is free here. The slot proof (slot_formal.sv) shows that
  // its bit at the port is the one last written for the context and tone.
  assign two_slot = (expect_status == ST_OK) && u_dut.head_slot_two;

  // ---------------------------------------------------------------------------
  // Hold count, credits and in-flight counts kept apart from the design
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0]            hold_q;
  logic [HOLD_W-1:0]            limit_q;
  logic [ CNT_W-1:0]            credit_q;
  logic [  NCTX-1:0][CNT_W-1:0] inflight_q;
  logic [ SUM_W-1:0]            inflight_sum;
  logic                         second_due_q;

  // A drained context with a write pending holds its current vectors
  assign drained = chin_pending[ctx] && (inflight_q[ctx] == '0);

  // The hold rule reads the limit of the previous cycle
  assign expired = (limit_q != '0) && (hold_q >= limit_q);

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
      if (accept) begin
        hold_q <= '0;
      end else if (vec_tvalid && rule_held && !chin_pending[ctx] &&
                   (chst_state[ctx] != CTX_WRITE) && (hold_q != '1)) begin
        hold_q <= hold_q + 1'b1;
      end
      limit_q  <= regs_hold_limit;
      credit_q <= credit_q - CNT_W'(accept) + CNT_W'(out_vin_credit);
      for (int c = 0; c < NCTX; c++) begin
        inflight_q[c] <= inflight_q[c]
            + CNT_W'(accept && (expect_status == ST_OK) && (ctx == CTX_W'(c)))
            - CNT_W'(out_vin_done && (out_vin_done_ctx == CTX_W'(c)));
      end
      second_due_q <= accept && two_slot;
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
  // Slot history
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  valid;
    logic  two_slot;
    vtag_t tag;
  } adm_t;

  adm_t adm_now;
  adm_t [LAT_VIN-1:0] adm_q;
  slot_meta_t meta_q;

  always_comb begin
    adm_now.valid      = accept;
    adm_now.two_slot   = two_slot;
    adm_now.tag.ctx    = ctx;
    adm_now.tag.tone   = tone;
    adm_now.tag.gen    = gen;
    adm_now.tag.last   = vec_tlast;
    adm_now.tag.status = expect_status;
    adm_now.tag.bin    = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_q <= '0;
    end else begin
      adm_q <= {adm_q[LAT_VIN-2:0], adm_now};
    end
  end

  always_ff @(posedge clk) begin
    meta_q <= vin_rot_meta;
  end

  // Admission as the registered events report it
  logic                    acc_q;
  logic        [CTX_W-1:0] acc_ctx_q;
  logic        [GEN_W-1:0] acc_gen_q;
  rec_status_e             acc_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= 1'b0;
    end else begin
      acc_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      acc_ctx_q    <= ctx;
      acc_gen_q    <= gen;
      acc_status_q <= expect_status;
    end
  end

  // The bin comes from the entry, which is a free input here, so tags are
  // compared without it and the bin is checked against the entry alone
  function automatic logic same_tag(vtag_t seen, vtag_t expected);
    seen.bin     = '0;
    expected.bin = '0;
    return seen == expected;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Accept only on the handshake, reported a cycle later with the
      // table's status
      if (accept) begin
        assert (u_dut.head_status == expect_status);
      end
      assert (vin_regs_accept == acc_q);
      if (vin_regs_accept) begin
        assert (vin_regs_accept_ctx == acc_ctx_q);
        assert (vin_regs_accept_status == acc_status_q);
      end

      // Table rules, first match wins
      if (accept && rule1) begin
        assert (u_dut.head_status == ST_NOCHAN);
      end
      if (accept && rule3 && !rule_held) begin
        assert (u_dut.head_status == ST_OK || u_dut.head_status == ST_RANGE);
      end
      if (accept && rule6) begin
        assert (u_dut.head_status == ST_STALE);
      end
      if (accept && rule_held) begin
        assert (expired);
        assert (u_dut.head_status == ST_HOLD);
      end
      if (vec_tvalid && rule_held && !expired) begin
        assert (!vec_tready);
      end

      // No vector waits inside: ready whenever a credit and the slot are free
      // and the head is not held
      if (vec_tvalid && (credit_q != '0) && !second_due_q && !(rule_held && !expired)) begin
        assert (vec_tready);
      end

      // Hold expiry fails the vector's generation
      assert (vin_chst_fail_valid == (acc_q && (acc_status_q == ST_HOLD)));
      if (vin_chst_fail_valid) begin
        assert (vin_chst_fail_ctx == acc_ctx_q);
        assert (vin_chst_fail_gen == acc_gen_q);
      end

      // Credits stay between zero and D_OUT
      assert (credit_q <= CNT_W'(D_OUT));
      if (accept) begin
        assert (credit_q != '0);
      end

      // In-flight counts follow admissions and records, and never wrap
      for (int c = 0; c < NCTX; c++) begin
        assert (CNT_W'(vin_regs_inflight[c]) == inflight_q[c]);
        assert (vin_chin_idle[c] == (inflight_q[c] == '0));
      end
      assert (inflight_sum <= SUM_W'(D_OUT) - SUM_W'(credit_q));
      for (int c = 0; c < NCTX; c++) begin
        assert (inflight_q[c] <= CNT_W'(D_OUT));
      end

      // A two-slot vector takes the next slot, and the port is closed for it
      if (second_due_q) begin
        assert (!vec_tready);
      end
      if (meta_q.valid && meta_q.two_slot && !meta_q.second) begin
        assert (vin_rot_meta.valid && vin_rot_meta.second && vin_rot_meta.two_slot);
        assert (same_tag(vin_rot_meta.tag, meta_q.tag));
      end
      if (vin_rot_meta.valid && vin_rot_meta.second) begin
        assert (meta_q.valid && meta_q.two_slot && !meta_q.second);
      end

      // K, M and the bin of a slot that reads its entry come from the entry,
      // and every error record carries bin 0 and the error mode
      if (vin_rot_meta.valid && (vin_rot_meta.second || (adm_q[LAT_VIN-1].tag.status == ST_OK)))
      begin
        assert (vin_rot_meta.dmode.k == chst_vin_rd_entry.tmode.k);
        assert (vin_rot_meta.dmode.m == chst_vin_rd_entry.tmode.m);
        assert (vin_rot_meta.tag.bin == chst_vin_rd_entry.tmode.bin);
      end else if (vin_rot_meta.valid) begin
        assert (vin_rot_meta.dmode.k == K_W'(1));
        assert (vin_rot_meta.dmode.m == '0);
        assert (vin_rot_meta.tag.bin == '0);
      end

      // First slots leave LAT_VIN cycles after admission, in order
      assert ((vin_rot_meta.valid && !vin_rot_meta.second) == adm_q[LAT_VIN-1].valid);
      if (adm_q[LAT_VIN-1].valid) begin
        assert (same_tag(vin_rot_meta.tag, adm_q[LAT_VIN-1].tag));
        assert (vin_rot_meta.two_slot == adm_q[LAT_VIN-1].two_slot);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that close the induction
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (u_dut.hold_count_q == hold_q);
      assert (CNT_W'(u_dut.credit_q) == credit_q);
      assert (u_dut.slot_busy_q == second_due_q);
      assert (u_dut.open_q == ((credit_q != '0) && !second_due_q));
      assert (u_dut.expired_q == expired);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (accept && rule_held);
      cover (vec_tvalid && rule3 && in_range && drained);
      cover (vec_tvalid && rule3 && !in_range && drained);
      cover (accept && rule_held && (regs_hold_limit != limit_q));
      cover (accept && rule1);
      cover (accept && rule6);
      cover (accept && rule3 && expect_status == ST_RANGE);
      cover (vin_rot_meta.valid && vin_rot_meta.second);
      cover (credit_q < CNT_W'(D_OUT - 3));
      cover (vin_chin_idle == '1 && inflight_sum == '0 && credit_q != CNT_W'(D_OUT));
    end
  end

endmodule
