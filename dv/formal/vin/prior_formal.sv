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

  localparam int SLOTS = PRIOR_DEPTH + 1;
  localparam int QCNT_W = $clog2(SLOTS + 1);
  localparam int PTR_W = $clog2(PRIOR_DEPTH);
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
  // Returns: a done only for a context with a vector in flight, a credit
  // only for a record no longer in flight, as in the admission harness
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] credit_q;
  logic [SUM_W-1:0] inflight_sum;
  logic             handshake;

  assign handshake = vec_tvalid && vec_tready;

  always_comb begin
    inflight_sum = '0;
    for (int c = 0; c < NCTX; c++) begin
      inflight_sum = inflight_sum + SUM_W'(vin_regs_inflight[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CNT_W'(D_OUT);
    end else begin
      credit_q <= credit_q - CNT_W'(handshake) + CNT_W'(out_vin_credit);
    end
  end

  always_comb begin
    if (out_vin_done) begin
      assume (vin_regs_inflight[out_vin_done_ctx] != '0);
    end
    if (out_vin_credit) begin
      assume (SUM_W'(D_OUT) - SUM_W'(credit_q) > inflight_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue of accepted beats, oldest first, with drop and realignment
  // ---------------------------------------------------------------------------
  logic       [ SLOTS-1:0]                   q_ripe_q;
  logic       [ SLOTS-1:0]                   q_last_q;
  prior_tag_t [ SLOTS-1:0]                   q_tag_q;
  logic       [ SLOTS-1:0][PRIOR_DATA_W-1:0] q_data_q;
  logic       [QCNT_W-1:0]                   q_count_q;
  logic                                      drop_q;
  logic       [  NCTX-1:0]                   realign_q;
  logic                                      ready_q;

  logic                                      accept;
  logic                                      prior_bit;
  logic       [ CTX_W-1:0]                   ctx;
  logic                                      head_avail;
  logic                                      head_ok;
  logic                                      take;
  logic                                      mismatch;
  logic                                      drop_pop;
  logic                                      pop;

  assign accept     = prior_tvalid && prior_tready;
  assign prior_bit  = vec_tuser[VEC_USER_W-1];
  assign ctx        = vec_tuser[CTX_W-1:0];
  assign head_avail = (q_count_q != '0) && q_ripe_q[0];
  assign head_ok    = head_avail && !drop_q;
  assign take       = handshake && prior_bit && !realign_q[ctx] && head_ok;
  assign mismatch   = take && (q_tag_q[0] != vec_tuser[PRIOR_USER_W-1:0]);
  assign drop_pop   = drop_q && head_avail;
  assign pop        = take || drop_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q <= '0;
      q_ripe_q  <= '0;
      drop_q    <= 1'b0;
      realign_q <= '0;
      ready_q   <= 1'b1;
    end else begin
      for (int e = 0; e < SLOTS; e++) begin
        if (QCNT_W'(e) < q_count_q) q_ripe_q[e] <= 1'b1;
      end
      if (pop) begin
        for (int e = 0; e < SLOTS - 1; e++) begin
          q_ripe_q[e] <= (QCNT_W'(e + 1) < q_count_q);
          q_last_q[e] <= q_last_q[e+1];
          q_tag_q[e]  <= q_tag_q[e+1];
          q_data_q[e] <= q_data_q[e+1];
        end
      end
      if (accept) begin
        for (int e = 0; e < SLOTS; e++) begin
          if (QCNT_W'(e) == q_count_q - QCNT_W'(pop)) begin
            q_ripe_q[e] <= 1'b0;
            q_last_q[e] <= prior_tlast;
            q_tag_q[e]  <= prior_tuser;
            q_data_q[e] <= prior_tdata;
          end
        end
      end
      q_count_q <= q_count_q - QCNT_W'(pop) + QCNT_W'(accept);
      drop_q <= (mismatch && !q_last_q[0]) || (drop_q && !(drop_pop && q_last_q[0]));
      if (handshake) begin
        realign_q[ctx] <= (realign_q[ctx] || mismatch) && !vec_tlast;
      end
      ready_q <= ((QCNT_W + 1)'(q_count_q) + (QCNT_W + 1)'(accept)) < (QCNT_W + 1)'(PRIOR_DEPTH);
    end
  end

  // Expected beat of each first slot
  logic [     LAT_VIN-1:0]                   hist_valid_q;
  logic [     LAT_VIN-1:0][PRIOR_DATA_W-1:0] hist_prior_q;
  logic [PRIOR_DATA_W-1:0]                   first_prior_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= '0;
    end else begin
      hist_valid_q <= {hist_valid_q[LAT_VIN-2:0], handshake};
    end
  end

  always_ff @(posedge clk) begin
    hist_prior_q <= {
      hist_prior_q[LAT_VIN-2:0],
      (take && !mismatch && (u_dut.head_status == ST_OK)) ? q_data_q[0] : PRIOR_DATA_W'(0)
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
      assert (prior_tready == ready_q);
      assert (q_count_q <= QCNT_W'(PRIOR_DEPTH));

      // The head can be taken from the second cycle after its acceptance,
      // and is the oldest beat not yet taken
      assert (u_dut.beat_ok_q == head_ok);
      if (head_avail) begin
        assert (u_dut.prior_head_tag == q_tag_q[0]);
        assert (u_dut.prior_head_last == q_last_q[0]);
      end

      // Realignment as the rules give it
      assert (u_dut.realign_q == realign_q);

      // P1 and P2: without a beat only a PRIOR record
      if (handshake && prior_bit && !take) begin
        assert (u_dut.head_status == ST_PRIOR);
        assert (u_dut.head_accept_status == ST_PRIOR);
      end
      if (take) begin
        assert ((u_dut.head_accept_status == ST_PRIOR) == mismatch);
        assert (u_dut.head_status != ST_PRIOR);
      end
      if (handshake && !prior_bit) begin
        assert (u_dut.head_accept_status != ST_PRIOR);
      end

      // A PRIOR vector waits without a beat until the expiry
      if (vec_tvalid && prior_bit && !realign_q[ctx] && !head_ok && !u_dut.expired_q) begin
        assert (!vec_tready);
      end

      // The slot carries the taken beat, in both slots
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
  // Invariants that close the induction: the unit's FIFO holds the queue
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (QCNT_W'(u_dut.u_prior.fill_q) + QCNT_W'(u_dut.u_prior.port_valid_q) == q_count_q);
      assert (u_dut.u_prior.avail_q == (u_dut.u_prior.fill_q != '0));
      assert (u_dut.u_prior.drop_q == drop_q);
      assert (u_dut.u_prior.room_q == ready_q);
      assert (u_dut.u_prior.wr_ptr_q ==
              PTR_W'(u_dut.u_prior.rd_ptr_q + PTR_W'(u_dut.u_prior.fill_q)));
      for (int e = 0; e < SLOTS; e++) begin
        if (QCNT_W'(e) < q_count_q) begin
          assert (q_ripe_q[e] == (QCNT_W'(e) < QCNT_W'(u_dut.u_prior.fill_q)));
        end
      end
      for (int e = 0; e < PRIOR_DEPTH; e++) begin
        if (QCNT_W'(e) < QCNT_W'(u_dut.u_prior.fill_q)) begin
          assert (u_dut.u_prior.fifo_tag_q[PTR_W'(u_dut.u_prior.rd_ptr_q+PTR_W'(e))] == q_tag_q[e]);
          assert (u_dut.u_prior.fifo_last_q[PTR_W'(u_dut.u_prior.rd_ptr_q + PTR_W'(e))] ==
                  q_last_q[e]);
          assert (u_dut.u_prior.fifo_data_q[PTR_W'(u_dut.u_prior.rd_ptr_q + PTR_W'(e))] ==
                  q_data_q[e]);
        end
      end
      if (u_dut.u_prior.port_valid_q) begin
        assert (u_dut.u_prior.port_tag_q == q_tag_q[u_dut.u_prior.fill_q]);
        assert (u_dut.u_prior.port_last_q == q_last_q[u_dut.u_prior.fill_q]);
        assert (u_dut.u_prior.port_data_q == q_data_q[u_dut.u_prior.fill_q]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (q_count_q == QCNT_W'(PRIOR_DEPTH));
      cover (take && !mismatch && (u_dut.head_status == ST_OK));
      cover (take && mismatch && !q_last_q[0] && !vec_tlast);
      cover (drop_pop && q_last_q[0]);
      cover (handshake && prior_bit && realign_q[ctx]);
      cover (handshake && prior_bit && !realign_q[ctx] && !head_ok);
      cover (take && (u_dut.head_status == ST_HOLD));
      cover (vin_rot_meta.valid && vin_rot_meta.second && (vin_apri_prior != '0));
    end
  end

endmodule
