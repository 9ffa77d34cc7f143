// =============================================================================
// dmd_vin_chk.sv : vector admission assertions
// =============================================================================

// Every property is one clocked expression over the checker's own history,
// so the formal flow reads them unchanged.
module dmd_vin_chk
  import dmd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      vec_tvalid,
    input logic                                      vec_tready,
    input logic        [VEC_USER_W-1:0]              vec_tuser,
    input logic                                      out_vin_credit,
    input logic                                      out_vin_done,
    input logic        [     CTX_W-1:0]              out_vin_done_ctx,
    input logic        [      NCTX-1:0]              vin_chin_idle,
    input logic                                      vin_chst_rd_en,
    input logic                                      vin_chst_fail_valid,
    input logic        [     CTX_W-1:0]              vin_chst_fail_ctx,
    input logic                                      admit,
    input rec_status_e                               head_status,
    input rec_status_e                               head_record_status,
    input rec_status_e                               head_accept_status,
    input logic                                      vin_regs_accept,
    input logic        [     CTX_W-1:0]              vin_regs_accept_ctx,
    input rec_status_e                               vin_regs_accept_status,
    input logic        [      NCTX-1:0][D_OUT_W-1:0] vin_regs_inflight,
    input slot_meta_t                                vin_rot_meta,
    input entry_t                                    chst_vin_rd_entry,
    input logic        [   D_OUT_W-1:0]              credit_q,
    input logic                                      slot_busy_q,
    input logic                                      open_q,
    input logic                                      expired_q,
    input logic        [    HOLD_W-1:0]              hold_count_q,
    input logic        [    HOLD_W-1:0]              regs_hold_limit,
    input ctx_mode_t   [      NCTX-1:0]              regs_mode_active,
    input logic        [      NCTX-1:0]              chin_pending
);

  localparam int HIST = LAT_VIN + 1;
  localparam int KPAR_MAX = 8;

  typedef struct packed {
    logic              valid;
    logic              two_slot;
    logic [CTX_W-1:0]  ctx;
    logic [TONE_W-1:0] tone;
    logic [GEN_W-1:0]  gen;
    rec_status_e       status;
    rec_status_e       record;
  } adm_t;

  adm_t                                  adm_now;
  adm_t        [  HIST-1:0]              adm_hist_q;
  logic        [ D_OUT_W:0]              outstanding_q;
  logic        [  NCTX-1:0][D_OUT_W-1:0] inflight_model_q;
  logic        [  NCTX-1:0]              idle_model;
  logic                                  handshake;

  logic                                  accept_ok;
  logic                                  adm_valid;
  logic        [ CTX_W-1:0]              adm_ctx;
  rec_status_e                           adm_status;

  // Mode of the admitted context in the admission cycle and the cycle before
  ctx_mode_t   [  NCTX-1:0]              mode_prev_q;
  logic                                  adm_ok_q;
  logic        [ CTX_W-1:0]              adm_ctx_q;
  ctx_mode_t                             adm_mode_q;
  ctx_mode_t                             adm_mode_prev_q;
  logic        [HOLD_W-1:0]              limit_prev_q;

  assign handshake = vec_tvalid && vec_tready;

  // Admission in its own cycle, at the port
  assign adm_valid  = handshake;
  assign adm_ctx    = vec_tuser[CTX_W-1:0];
  assign adm_status = head_status;

  // Only vectors admitted OK count as in flight
  assign accept_ok  = adm_valid && (adm_status == ST_OK);

  always_comb begin
    adm_now.valid    = adm_valid;
    adm_now.two_slot = slot_busy_q;
    adm_now.ctx      = adm_ctx;
    adm_now.tone     = vec_tuser[CTX_W+:TONE_W];
    adm_now.gen      = vec_tuser[CTX_W+TONE_W+:GEN_W];
    adm_now.status   = adm_status;
    adm_now.record   = head_record_status;
  end

  // ---------------------------------------------------------------------------
  // Checker history
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_hist_q       <= '0;
      outstanding_q    <= '0;
      inflight_model_q <= '0;
    end else begin
      adm_hist_q <= {adm_hist_q[HIST-2:0], adm_now};
      // the two-slot flag of an admission is seen one cycle later
      adm_hist_q[1].two_slot <= slot_busy_q;
      outstanding_q <= outstanding_q + (D_OUT_W + 1)'(adm_valid) - (D_OUT_W + 1)'(out_vin_credit);
      for (int c = 0; c < NCTX; c++) begin
        inflight_model_q[c] <= inflight_model_q[c] +
            D_OUT_W'(accept_ok && (adm_ctx == CTX_W'(c))) -
            D_OUT_W'(out_vin_done && (out_vin_done_ctx == CTX_W'(c)));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      idle_model[c] = (vin_regs_inflight[c] == '0);
    end
  end

  always_ff @(posedge clk) begin
    mode_prev_q     <= regs_mode_active;
    limit_prev_q    <= regs_hold_limit;
    adm_ok_q        <= rst_n && accept_ok;
    adm_ctx_q       <= adm_ctx;
    adm_mode_q      <= regs_mode_active[adm_ctx];
    adm_mode_prev_q <= mode_prev_q[adm_ctx];
  end

  // ---------------------------------------------------------------------------
  // Handshake and reset
  // ---------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !vec_tready);

  a_accept_is_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) admit == handshake);

  a_second_slot_gap :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy_q |-> !vec_tready);

  // The admission events leave the unit registered, one cycle later
  a_accept_event :
  assert property (@(posedge clk) disable iff (!rst_n) vin_regs_accept == $past(adm_valid));

  a_accept_fields :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      adm_valid
  ) |-> ((vin_regs_accept_ctx == $past(
      adm_ctx
  )) && (vin_regs_accept_status == $past(
      head_accept_status
  ))));

  // A tuser mismatch changes only the record, never the outcome that takes
  // the slots, the credit and the in-flight count
  a_record_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid |-> ((head_record_status == adm_status) ||
                     ((head_accept_status == ST_PRIOR) &&
                      (head_record_status == ((adm_status == ST_OK) ? ST_PRIOR_LIVE : ST_PRIOR)))));

  a_record_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid |-> (head_accept_status == record_status(
      head_record_status
  )));

  a_hold_fail_event :
  assert property (@(posedge clk) disable iff (!rst_n) vin_chst_fail_valid == $past(
      adm_valid && (adm_status == ST_HOLD)
  ));

  a_hold_fail_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      vin_chst_fail_valid |-> (vin_chst_fail_ctx == vin_regs_accept_ctx));

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= D_OUT_W'(D_OUT));

  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((D_OUT_W + 1)'(credit_q) + outstanding_q) == (D_OUT_W + 1)'(D_OUT));

  a_admit_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> (credit_q != '0));

  // ---------------------------------------------------------------------------
  // Registered terms of the ready
  // ---------------------------------------------------------------------------
  a_open_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q == ((credit_q != '0) && !slot_busy_q));

  // The expiry compares the count with the limit of the previous cycle
  a_expiry_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      expired_q == ((limit_prev_q != '0) && (hold_count_q >= limit_prev_q)));

  // ---------------------------------------------------------------------------
  // In-flight counts
  // ---------------------------------------------------------------------------
  a_inflight_counts :
  assert property (@(posedge clk) disable iff (!rst_n) vin_regs_inflight == inflight_model_q);

  a_done_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_vin_done |-> (vin_regs_inflight[out_vin_done_ctx] != '0));

  a_idle_flags :
  assert property (@(posedge clk) disable iff (!rst_n) vin_chin_idle == idle_model);

  // A pending write may commit in any cycle in which its context is idle, so
  // no vector of that context is admitted OK then
  a_no_admission_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_ok |-> !(chin_pending[adm_ctx] && vin_chin_idle[adm_ctx]));

  // ---------------------------------------------------------------------------
  // Slots leave LAT_VIN cycles after admission
  // ---------------------------------------------------------------------------
  a_first_slot_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && !vin_rot_meta.second) == adm_hist_q[LAT_VIN-1].valid);

  a_second_slot_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && vin_rot_meta.second) ==
      (adm_hist_q[LAT_VIN].valid && adm_hist_q[LAT_VIN].two_slot));

  a_slot_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && !vin_rot_meta.second) |->
      ((vin_rot_meta.tag.ctx == adm_hist_q[LAT_VIN-1].ctx) &&
       (vin_rot_meta.tag.tone == adm_hist_q[LAT_VIN-1].tone) &&
       (vin_rot_meta.tag.gen == adm_hist_q[LAT_VIN-1].gen) &&
       (vin_rot_meta.tag.status == adm_hist_q[LAT_VIN-1].record)));

  // The unit reads the mode a cycle after admission and the LLR factor from
  // the mode a cycle before it, so both must hold across an admission
  a_mode_held_after_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_ok_q |-> ((regs_mode_active[adm_ctx_q] == adm_mode_q) &&
                    (adm_mode_prev_q.n0_inv == adm_mode_q.n0_inv) &&
                    (adm_mode_prev_q.llr_scale == adm_mode_q.llr_scale)));

  // ---------------------------------------------------------------------------
  // Slot count, K, M and bin from the entry
  // ---------------------------------------------------------------------------
  // A slot reads its entry when its vector's own outcome is OK, a tuser
  // mismatch included. A second slot belongs to such a vector.
  logic slot_reads;

  assign slot_reads = vin_rot_meta.valid &&
      (vin_rot_meta.second || (adm_hist_q[LAT_VIN-1].status == ST_OK));

  a_slot_count_from_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_reads |-> (vin_rot_meta.two_slot == (chst_vin_rd_entry.tmode.k > K_W'(KPAR_MAX))));

  a_mode_from_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_reads |-> ((vin_rot_meta.dmode.k == chst_vin_rd_entry.tmode.k) &&
                      (vin_rot_meta.dmode.m == chst_vin_rd_entry.tmode.m)));

  a_error_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && !slot_reads) |->
      ((vin_rot_meta.dmode.k == K_W'(1)) && (vin_rot_meta.dmode.m == '0) &&
       !vin_rot_meta.two_slot));

  // Every error record carries bin 0, a mismatch of a vector that read its
  // entry included
  a_bin_from_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      vin_rot_meta.valid |-> (vin_rot_meta.tag.bin ==
                              ((vin_rot_meta.tag.status == ST_OK) ?
                               chst_vin_rd_entry.tmode.bin : BIN_W'(0))));

  // Error vectors never read the store. The read follows the admission by
  // one cycle, and the second slot's read by two.
  a_store_read_ok_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      vin_chst_rd_en |-> (adm_hist_q[0].status == ST_OK) ||
      (adm_hist_q[1].two_slot && (adm_hist_q[1].status == ST_OK)));

endmodule

bind dmd_vin dmd_vin_chk u_dmd_vin_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .vec_tvalid            (vec_tvalid),
    .vec_tready            (vec_tready),
    .vec_tuser             (vec_tuser),
    .out_vin_credit        (out_vin_credit),
    .out_vin_done          (out_vin_done),
    .out_vin_done_ctx      (out_vin_done_ctx),
    .vin_chin_idle         (vin_chin_idle),
    .vin_chst_rd_en        (vin_chst_rd_en),
    .vin_chst_fail_valid   (vin_chst_fail_valid),
    .vin_chst_fail_ctx     (vin_chst_fail_ctx),
    .admit                 (admit),
    .head_status           (head_status),
    .head_record_status    (head_record_status),
    .head_accept_status    (head_accept_status),
    .vin_regs_accept       (vin_regs_accept),
    .vin_regs_accept_ctx   (vin_regs_accept_ctx),
    .vin_regs_accept_status(vin_regs_accept_status),
    .vin_regs_inflight     (vin_regs_inflight),
    .vin_rot_meta          (vin_rot_meta),
    .chst_vin_rd_entry     (chst_vin_rd_entry),
    .credit_q              (credit_q),
    .slot_busy_q           (slot_busy_q),
    .open_q                (open_q),
    .expired_q             (expired_q),
    .hold_count_q          (hold_count_q),
    .regs_hold_limit       (regs_hold_limit),
    .regs_mode_active      (regs_mode_active),
    .chin_pending          (chin_pending)
);
