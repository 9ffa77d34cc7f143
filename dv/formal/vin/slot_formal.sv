// =============================================================================
// slot_formal.sv : formal harness of the slot table
// =============================================================================

module slot_formal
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
    input logic       [       CTX_W-1:0]            out_vin_done_ctx,
    input logic       [       CTX_W-1:0]            watch_ctx,
    input logic       [      TONE_W-1:0]            watch_tone
);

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
  // Watched context and tone, a free input held constant over the run
  // ---------------------------------------------------------------------------
  logic [ CTX_W-1:0] watch_ctx_q;
  logic [TONE_W-1:0] watch_tone_q;

  always_ff @(posedge clk) begin
    watch_ctx_q  <= watch_ctx;
    watch_tone_q <= watch_tone;
  end

  // The QR unit writes tones below TONES only, as store addresses less BASE
  always_comb begin
    assume (int'(watch_tone) < TONES);
    assume (int'(qrd_vin_slot_tone) < TONES);
    if (started_q) begin
      assume (watch_ctx == watch_ctx_q);
      assume (watch_tone == watch_tone_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Last write of the watched bit
  // ---------------------------------------------------------------------------
  logic written_q;
  logic last_two_q;
  logic rewritten_q;
  logic watch_write;
  logic watch_read;
  logic admit;

  assign watch_write = qrd_vin_slot_valid && (qrd_vin_slot_ctx == watch_ctx) &&
      (qrd_vin_slot_tone == watch_tone);
  assign watch_read = (vec_tuser[CTX_W-1:0] == watch_ctx) &&
      (vec_tuser[CTX_W+:TONE_W] == watch_tone);
  assign admit = vec_tvalid && vec_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= 1'b0;
      last_two_q  <= 1'b0;
      rewritten_q <= 1'b0;
    end else if (watch_write) begin
      written_q   <= 1'b1;
      last_two_q  <= qrd_vin_slot_two;
      rewritten_q <= written_q && (last_two_q != qrd_vin_slot_two);
    end
  end

  // Admission of the watched tone, and the slot count it must leave
  logic adm_q;
  logic adm_two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_q     <= 1'b0;
      adm_two_q <= 1'b0;
    end else begin
      adm_q     <= admit && watch_read && written_q;
      adm_two_q <= u_dut.head_ok && last_two_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0][TONES-1:0] table_bits;

  assign table_bits = u_dut.g_slot.u_slot.table_q;

  always_comb begin
    if (rst_n) begin
      // The bit at the port is the one last written, and the slot register
      // and the slot's two-slot flag take it at admission
      if (vec_tvalid && watch_read && written_q) begin
        assert (u_dut.head_slot_two == last_two_q);
      end
      if (admit && watch_read && written_q) begin
        assert (u_dut.head_two_slot == (u_dut.head_ok && last_two_q));
      end
      if (adm_q) begin
        assert (u_dut.slot_busy_q == adm_two_q);
        assert (u_dut.s1_two_slot_q == adm_two_q);
      end

      // Closes the induction
      if (written_q) begin
        assert (table_bits[watch_ctx][watch_tone] == last_two_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (admit && watch_read && written_q && u_dut.head_ok && last_two_q);
      cover (admit && watch_read && written_q && u_dut.head_ok && !last_two_q && rewritten_q);
      cover (admit && watch_read && written_q && u_dut.head_ok && watch_write &&
             (qrd_vin_slot_two != last_two_q));
      cover (vin_rot_meta.valid && vin_rot_meta.second);
    end
  end

endmodule
