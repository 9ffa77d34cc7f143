// =============================================================================
// dmd_chfail_chk.sv : write events and failed generations for simulation
// =============================================================================

module dmd_chfail_chk
  import dmd_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    chan_tvalid,
    input logic                                    chan_tready,
    input logic       [CHAN_USER_W-1:0]            chan_tuser,
    input logic                                    chan_tlast,
    input ctx_mode_t  [       NCTX-1:0]            regs_mode_active,
    input ctx_mode_t  [       NCTX-1:0]            regs_mode_shadow,
    input logic       [       NCTX-1:0]            regs_arm,
    input logic       [       NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input logic                                    regs_chin_busy,
    input ctx_state_e [       NCTX-1:0]            chst_state,
    input logic       [       NCTX-1:0]            vin_chin_idle,
    input logic                                    chin_qrd_valid,
    input qrd_tone_t                               chin_qrd_tone,
    input logic                                    qrd_chst_wr_valid,
    input logic       [      CTX_W-1:0]            qrd_chst_wr_ctx,
    input logic                                    vin_chst_fail_valid,
    input logic       [      CTX_W-1:0]            vin_chst_fail_ctx,
    input logic       [      GEN_W-1:0]            vin_chst_fail_gen,
    input logic                                    chin_commit_valid,
    input logic       [      CTX_W-1:0]            chin_commit_ctx,
    input logic       [      GEN_W-1:0]            chin_commit_gen,
    input logic                                    chin_error_valid,
    input logic       [      CTX_W-1:0]            chin_error_ctx,
    input logic       [      GEN_W-1:0]            chin_error_gen,
    input logic       [       NCTX-1:0]            chst_fail_valid,
    input logic       [       NCTX-1:0][GEN_W-1:0] chst_fail_gen
);

  logic                        ref_commit_valid;
  logic                        ref_error_valid;
  logic [CTX_W-1:0]            ref_event_ctx;
  logic [GEN_W-1:0]            ref_event_gen;
  logic                        ref_no_beat;
  logic [ NCTX-1:0]            ref_fail_valid;
  logic [ NCTX-1:0][GEN_W-1:0] ref_fail_gen;

  dmd_chfail_ref u_ref (
      .clk                (clk),
      .rst_n              (rst_n),
      .chan_tvalid        (chan_tvalid),
      .chan_tready        (chan_tready),
      .chan_tuser         (chan_tuser),
      .chan_tlast         (chan_tlast),
      .regs_mode_active   (regs_mode_active),
      .regs_mode_shadow   (regs_mode_shadow),
      .regs_arm           (regs_arm),
      .regs_arm_gen       (regs_arm_gen),
      .regs_chin_busy     (regs_chin_busy),
      .chst_state         (chst_state),
      .vin_chin_idle      (vin_chin_idle),
      .chin_qrd_valid     (chin_qrd_valid),
      .chin_qrd_ctx       (chin_qrd_tone.ctx),
      .qrd_chst_wr_valid  (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx    (qrd_chst_wr_ctx),
      .vin_chst_fail_valid(vin_chst_fail_valid),
      .vin_chst_fail_ctx  (vin_chst_fail_ctx),
      .vin_chst_fail_gen  (vin_chst_fail_gen),
      .ref_commit_valid   (ref_commit_valid),
      .ref_error_valid    (ref_error_valid),
      .ref_event_ctx      (ref_event_ctx),
      .ref_event_gen      (ref_event_gen),
      .ref_no_beat        (ref_no_beat),
      .ref_fail_valid     (ref_fail_valid),
      .ref_fail_gen       (ref_fail_gen)
  );

  // ---------------------------------------------------------------------------
  // Write events
  // ---------------------------------------------------------------------------
  a_ref_commit :
  assert property (@(posedge clk) disable iff (!rst_n) chin_commit_valid == ref_commit_valid);

  a_ref_error :
  assert property (@(posedge clk) disable iff (!rst_n) chin_error_valid == ref_error_valid);

  a_ref_commit_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chin_commit_valid || (chin_commit_ctx == ref_event_ctx && chin_commit_gen == ref_event_gen));

  a_ref_error_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chin_error_valid || (chin_error_ctx == ref_event_ctx && chin_error_gen == ref_event_gen));

  a_ref_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_no_beat || !chan_tready);

  // ---------------------------------------------------------------------------
  // Failed generations
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_ref_fail :
    assert property (@(posedge clk) disable iff (!rst_n) chst_fail_valid[c] == ref_fail_valid[c]);

    a_ref_fail_gen :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ref_fail_valid[c] || (chst_fail_gen[c] == ref_fail_gen[c]));
  end

endmodule

bind dmd_top dmd_chfail_chk u_dmd_chfail_chk (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .chan_tvalid        (chan_tvalid),
    .chan_tready        (chan_tready),
    .chan_tuser         (chan_tuser),
    .chan_tlast         (chan_tlast),
    .regs_mode_active   (regs_mode_active),
    .regs_mode_shadow   (regs_mode_shadow),
    .regs_arm           (regs_arm),
    .regs_arm_gen       (regs_arm_gen),
    .regs_chin_busy     (regs_chin_busy),
    .chst_state         (chst_state),
    .vin_chin_idle      (vin_chin_idle),
    .chin_qrd_valid     (chin_qrd_valid),
    .chin_qrd_tone      (chin_qrd_tone),
    .qrd_chst_wr_valid  (qrd_chst_wr_valid),
    .qrd_chst_wr_ctx    (qrd_chst_wr_ctx),
    .vin_chst_fail_valid(vin_chst_fail_valid),
    .vin_chst_fail_ctx  (vin_chst_fail_ctx),
    .vin_chst_fail_gen  (vin_chst_fail_gen),
    .chin_commit_valid  (chin_commit_valid),
    .chin_commit_ctx    (chin_commit_ctx),
    .chin_commit_gen    (chin_commit_gen),
    .chin_error_valid   (chin_error_valid),
    .chin_error_ctx     (chin_error_ctx),
    .chin_error_gen     (chin_error_gen),
    .chst_fail_valid    (chst_fail_valid),
    .chst_fail_gen      (chst_fail_gen)
);
