// =============================================================================
// dmd_top.sv : soft-output K-best MIMO detector
// =============================================================================

module dmd_top
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // Channel stream
    input  logic                   chan_tvalid,
    output logic                   chan_tready,
    input  logic [CHAN_DATA_W-1:0] chan_tdata,
    input  logic                   chan_tlast,
    input  logic [CHAN_USER_W-1:0] chan_tuser,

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

    // Record stream
    output logic                  rec_tvalid,
    input  logic                  rec_tready,
    output logic [REC_DATA_W-1:0] rec_tdata,
    output logic                  rec_tlast,
    output logic [REC_USER_W-1:0] rec_tuser,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Build check
  // ---------------------------------------------------------------------------
  if (NRX_MAX < NSS_MAX || NRX_MAX > 8) begin : g_build_check
    $error("NRX_MAX must lie between NSS_MAX and 8");
  end

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  dmd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Inter-unit signals
  // ---------------------------------------------------------------------------
  ctx_mode_t   [        NCTX-1:0]              regs_mode_active;
  ctx_mode_t   [        NCTX-1:0]              regs_mode_shadow;
  logic        [        NCTX-1:0]              regs_arm;
  logic        [        NCTX-1:0][  GEN_W-1:0] regs_arm_gen;
  logic        [      HOLD_W-1:0]              regs_hold_limit;
  logic                                        regs_chin_busy;

  logic        [        NCTX-1:0]              chin_pending;
  logic                                        chin_commit_valid;
  logic        [       CTX_W-1:0]              chin_commit_ctx;
  logic        [       GEN_W-1:0]              chin_commit_gen;
  logic                                        chin_error_valid;
  logic        [       CTX_W-1:0]              chin_error_ctx;
  logic        [       GEN_W-1:0]              chin_error_gen;
  logic                                        chin_regs_err_chan;
  logic                                        chin_regs_err_mode;
  logic                                        chin_qrd_valid;
  qrd_tone_t                                   chin_qrd_tone;

  qrd_mode_t   [        NCTX-1:0]              regs_qrd_mode;
  logic                                        qrd_chst_wr_valid;
  logic        [       CTX_W-1:0]              qrd_chst_wr_ctx;
  logic        [      ADDR_W-1:0]              qrd_chst_wr_addr;
  logic                                        qrd_chst_wr_last;
  entry_t                                      qrd_chst_wr_entry;
  logic                                        qrd_vin_slot_valid;
  logic        [       CTX_W-1:0]              qrd_vin_slot_ctx;
  logic        [      TONE_W-1:0]              qrd_vin_slot_tone;
  logic                                        qrd_vin_slot_two;

  ctx_state_e  [        NCTX-1:0]              chst_state;
  logic        [        NCTX-1:0][  GEN_W-1:0] chst_gen;
  logic        [        NCTX-1:0]              chst_fail_valid;
  logic        [        NCTX-1:0][  GEN_W-1:0] chst_fail_gen;
  logic                                        chst_regs_complete;
  entry_t                                      chst_vin_rd_entry;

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

  apri_pos_t   [     NSS_MAX-1:0]              apri_pos;
  apri_pos_t   [       NSS_MAX:1]              stage_pair;
  ped_t        [       NSS_MAX:0][    PAR-1:0] stage_prior;
  apri_pos_t   [     NSS_MAX-1:0]              llr_pair;

  slot_meta_t  [       NSS_MAX:0]              stage_meta;
  // verilator lint_off UNUSEDSIGNAL
  // The last stage has shed every column.
  lattice_t    [       NSS_MAX:0]              stage_lat;
  // verilator lint_on UNUSEDSIGNAL
  surv_t       [       NSS_MAX:0][    PAR-1:0] stage_surv;
  pen_band_t   [       NSS_MAX:1]              stage_pen;
  slot_meta_t                                  llr_meta;
  lattice_t                                    llr_lat;
  zfpen_t      [         PAR-1:0]              llr_pen;

  logic                                        llr_out_valid;
  llr_rec_t                                    llr_out_rec;

  logic                                        out_vin_credit;
  logic                                        out_vin_done;
  logic        [       CTX_W-1:0]              out_vin_done_ctx;
  logic                                        out_regs_sent;
  logic                                        out_regs_detected;
  logic        [       CTX_W-1:0]              out_regs_detected_ctx;
  logic        [       BIN_W-1:0]              out_regs_detected_bin;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  dmd_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_pready            (apb_pready),
      .apb_prdata            (apb_prdata),
      .apb_pslverr           (apb_pslverr),
      .regs_mode_active      (regs_mode_active),
      .regs_mode_shadow      (regs_mode_shadow),
      .regs_arm              (regs_arm),
      .regs_arm_gen          (regs_arm_gen),
      .regs_hold_limit       (regs_hold_limit),
      .regs_chin_busy        (regs_chin_busy),
      .chin_commit_valid     (chin_commit_valid),
      .chin_commit_ctx       (chin_commit_ctx),
      .chin_commit_gen       (chin_commit_gen),
      .chin_regs_err_chan    (chin_regs_err_chan),
      .chin_regs_err_mode    (chin_regs_err_mode),
      .chst_regs_complete    (chst_regs_complete),
      .chst_state            (chst_state),
      .chst_gen              (chst_gen),
      .chst_fail_valid       (chst_fail_valid),
      .chst_fail_gen         (chst_fail_gen),
      .vin_regs_accept       (vin_regs_accept),
      .vin_regs_accept_ctx   (vin_regs_accept_ctx),
      .vin_regs_accept_status(vin_regs_accept_status),
      .vin_regs_inflight     (vin_regs_inflight),
      .llr_regs_valid        (llr_out_valid),
      .llr_regs_sat_count    (llr_out_rec.sat_count),
      .llr_regs_clip_count   (llr_out_rec.clip_count),
      .out_regs_sent         (out_regs_sent),
      .out_regs_detected     (out_regs_detected),
      .out_regs_detected_ctx (out_regs_detected_ctx),
      .out_regs_detected_bin (out_regs_detected_bin),
      .irq                   (irq)
  );

  // ---------------------------------------------------------------------------
  // Channel path
  // ---------------------------------------------------------------------------
  dmd_chin u_chin (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .chan_tvalid       (chan_tvalid),
      .chan_tready       (chan_tready),
      .chan_tdata        (chan_tdata),
      .chan_tlast        (chan_tlast),
      .chan_tuser        (chan_tuser),
      .regs_mode_active  (regs_mode_active),
      .regs_mode_shadow  (regs_mode_shadow),
      .regs_arm          (regs_arm),
      .regs_arm_gen      (regs_arm_gen),
      .regs_chin_busy    (regs_chin_busy),
      .chst_state        (chst_state),
      .vin_chin_idle     (vin_chin_idle),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .chin_pending      (chin_pending),
      .chin_commit_valid (chin_commit_valid),
      .chin_commit_ctx   (chin_commit_ctx),
      .chin_commit_gen   (chin_commit_gen),
      .chin_error_valid  (chin_error_valid),
      .chin_error_ctx    (chin_error_ctx),
      .chin_error_gen    (chin_error_gen),
      .chin_regs_err_chan(chin_regs_err_chan),
      .chin_regs_err_mode(chin_regs_err_mode),
      .chin_qrd_valid    (chin_qrd_valid),
      .chin_qrd_tone     (chin_qrd_tone)
  );

  // Active fields that the QR unit's output stage reads
  for (genvar c = 0; c < NCTX; c++) begin : g_qrd_mode
    assign regs_qrd_mode[c].adapt = regs_mode_active[c].adapt;
    assign regs_qrd_mode[c].k     = regs_mode_active[c].k;
    assign regs_qrd_mode[c].m     = regs_mode_active[c].m;
    assign regs_qrd_mode[c].base  = regs_mode_active[c].base;
  end

  dmd_qrd u_qrd (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .chin_qrd_valid    (chin_qrd_valid),
      .chin_qrd_tone     (chin_qrd_tone),
      .regs_qrd_mode     (regs_qrd_mode),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr  (qrd_chst_wr_addr),
      .qrd_chst_wr_last  (qrd_chst_wr_last),
      .qrd_chst_wr_entry (qrd_chst_wr_entry),
      .qrd_vin_slot_valid(qrd_vin_slot_valid),
      .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
      .qrd_vin_slot_tone (qrd_vin_slot_tone),
      .qrd_vin_slot_two  (qrd_vin_slot_two)
  );

  dmd_chst u_chst (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .qrd_chst_wr_valid  (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx    (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr   (qrd_chst_wr_addr),
      .qrd_chst_wr_last   (qrd_chst_wr_last),
      .qrd_chst_wr_entry  (qrd_chst_wr_entry),
      .chin_pending       (chin_pending),
      .chin_commit_valid  (chin_commit_valid),
      .chin_commit_ctx    (chin_commit_ctx),
      .chin_commit_gen    (chin_commit_gen),
      .chin_error_valid   (chin_error_valid),
      .chin_error_ctx     (chin_error_ctx),
      .chin_error_gen     (chin_error_gen),
      .vin_chst_fail_valid(vin_chst_fail_valid),
      .vin_chst_fail_ctx  (vin_chst_fail_ctx),
      .vin_chst_fail_gen  (vin_chst_fail_gen),
      .vin_chst_rd_en     (vin_chst_rd_en),
      .vin_chst_rd_addr   (vin_chst_rd_addr),
      .chst_vin_rd_entry  (chst_vin_rd_entry),
      .chst_state         (chst_state),
      .chst_gen           (chst_gen),
      .chst_fail_valid    (chst_fail_valid),
      .chst_fail_gen      (chst_fail_gen),
      .chst_regs_complete (chst_regs_complete)
  );

  // ---------------------------------------------------------------------------
  // Vector path
  // ---------------------------------------------------------------------------
  dmd_vin u_vin (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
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
      .vin_rot_y             (vin_rot_y),
      .vin_rot_load          (vin_rot_load),
      .vin_rot_entry         (vin_rot_entry),
      .vin_apri_prior        (vin_apri_prior),
      .vin_apri_gain         (vin_apri_gain)
  );

  dmd_rot u_rot (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .vin_rot_meta  (vin_rot_meta),
      .vin_rot_load  (vin_rot_load),
      .vin_rot_y     (vin_rot_y),
      .vin_rot_entry (vin_rot_entry),
      .rot_stage_meta(stage_meta[0]),
      .rot_stage_lat (stage_lat[0]),
      .rot_stage_surv(stage_surv[0])
  );

  dmd_apri u_apri (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .vin_apri_meta (vin_rot_meta),
      .vin_apri_entry(vin_rot_entry),
      .vin_apri_prior(vin_apri_prior),
      .vin_apri_gain (vin_apri_gain),
      .apri_out_pos  (apri_pos)
  );

  // ---------------------------------------------------------------------------
  // Priors of each position, in line with the survivors of its stage
  // ---------------------------------------------------------------------------
  // The root carries no prior sum.
  assign stage_prior[0] = '0;

  for (genvar s = 1; s <= NSS_MAX; s++) begin : g_pair
    dmd_delay #(
        .WIDTH($bits(apri_pos_t)),
        .DEPTH((s == 1) ? 0 : LAT_STAGE1 + (s - 2) * LAT_STAGE)
    ) u_pair_delay (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .delay_in_data (apri_pos[NSS_MAX-s]),
        .delay_out_data(stage_pair[s])
    );
  end

  dmd_delay #(
      .WIDTH($bits(apri_pos)),
      .DEPTH(LAT_STAGE1 + (NSS_MAX - 1) * LAT_STAGE)
  ) u_llr_pair_delay (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .delay_in_data (apri_pos),
      .delay_out_data(llr_pair)
  );

  // ---------------------------------------------------------------------------
  // Detection stages, last stream position first
  // ---------------------------------------------------------------------------
  for (genvar s = 1; s <= NSS_MAX; s++) begin : g_stage
    dmd_stage #(
        .STAGE(s)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .stage_in_meta  (stage_meta[s-1]),
        .stage_in_lat   (stage_lat[s-1]),
        .stage_in_surv  (stage_surv[s-1]),
        .stage_in_prior (stage_prior[s-1]),
        .stage_in_pair  (stage_pair[s]),
        .stage_out_meta (stage_meta[s]),
        .stage_out_lat  (stage_lat[s]),
        .stage_out_surv (stage_surv[s]),
        .stage_out_prior(stage_prior[s]),
        .stage_out_pen  (stage_pen[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Penalty bands, each held until the last stage is done
  // ---------------------------------------------------------------------------
  // Zero-forcing layers never reorder survivors, so a band written beside its
  // stage's survivors still lines up with the final list.
  for (genvar s = 1; s <= NSS_MAX; s++) begin : g_pen
    pen_band_t band;

    dmd_delay #(
        .WIDTH($bits(pen_band_t)),
        .DEPTH((NSS_MAX - s) * LAT_STAGE)
    ) u_pen_delay (
        .clk           (clk),
        .rst_n         (rst_sync_n),
        .delay_in_data (stage_pen[s]),
        .delay_out_data(band)
    );

    always_comb begin
      for (int n = 0; n < PAR; n++) begin
        llr_pen[n][NSS_MAX-s] = band[n];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fields read only after detection, beside the stage chain
  // ---------------------------------------------------------------------------
  // The permutation and modulations leave a cycle ahead of the tag, because
  // the LLR unit registers them itself
  localparam int SIDE_DEPTH = LAT_STAGE1 + (NSS_MAX - 1) * LAT_STAGE;

  typedef struct packed {
    vtag_t  tag;
    lmode_t lmode;
  } side_t;

  side_t    side_in;
  side_t    side_out;
  llr_lat_t side_lat_in;
  llr_lat_t side_lat_out;

  assign side_in = '{tag: stage_meta[0].tag, lmode: stage_meta[0].lmode};
  assign side_lat_in = '{perm: stage_lat[0].perm, mods: stage_lat[0].mods};

  dmd_delay #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side_delay (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .delay_in_data (side_in),
      .delay_out_data(side_out)
  );

  dmd_delay #(
      .WIDTH($bits(llr_lat_t)),
      .DEPTH(SIDE_DEPTH - 1)
  ) u_side_lat_delay (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .delay_in_data (side_lat_in),
      .delay_out_data(side_lat_out)
  );

  // The last stage's slot fields are brought back in line with its survivors
  slot_meta_t last_meta;
  slot_meta_t last_meta_late;
  logic       last_valid_late;

  assign last_meta = stage_meta[NSS_MAX];

  dmd_delay #(
      .WIDTH($bits(slot_meta_t)),
      .DEPTH(LAT_LEAD)
  ) u_last_meta_delay (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .delay_in_data (last_meta),
      .delay_out_data(last_meta_late)
  );

  logic [LAT_LEAD:0] last_valid_d;

  assign last_valid_d[0] = last_meta.valid;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      last_valid_d[LAT_LEAD:1] <= '0;
    end else begin
      last_valid_d[LAT_LEAD:1] <= last_valid_d[LAT_LEAD-1:0];
    end
  end

  assign last_valid_late = last_valid_d[LAT_LEAD];

  always_comb begin
    llr_meta       = last_meta_late;
    llr_meta.valid = last_valid_late;
    llr_meta.tag   = side_out.tag;
    llr_meta.lmode = side_out.lmode;
    llr_lat        = '0;
    llr_lat.perm   = side_lat_out.perm;
    llr_lat.mods   = side_lat_out.mods;
  end

  // ---------------------------------------------------------------------------
  // LLRs and output
  // ---------------------------------------------------------------------------
  dmd_llr u_llr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .stage_llr_meta (llr_meta),
      .stage_llr_lat  (llr_lat),
      .stage_llr_surv (stage_surv[NSS_MAX]),
      .stage_llr_prior(stage_prior[NSS_MAX]),
      .stage_llr_pair (llr_pair),
      .stage_llr_pen  (llr_pen),
      .llr_out_valid  (llr_out_valid),
      .llr_out_rec    (llr_out_rec)
  );

  dmd_out u_out (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .llr_out_valid        (llr_out_valid),
      .llr_out_rec          (llr_out_rec),
      .rec_tvalid           (rec_tvalid),
      .rec_tready           (rec_tready),
      .rec_tdata            (rec_tdata),
      .rec_tlast            (rec_tlast),
      .rec_tuser            (rec_tuser),
      .out_vin_credit       (out_vin_credit),
      .out_vin_done         (out_vin_done),
      .out_vin_done_ctx     (out_vin_done_ctx),
      .out_regs_sent        (out_regs_sent),
      .out_regs_detected    (out_regs_detected),
      .out_regs_detected_ctx(out_regs_detected_ctx),
      .out_regs_detected_bin(out_regs_detected_bin)
  );

endmodule
