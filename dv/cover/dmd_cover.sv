// =============================================================================
// dmd_cover.sv : test plan cover points at the top level
// =============================================================================

module dmd_cover
  import dmd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        vec_tvalid,
    input logic                        vec_tready,
    input logic       [VEC_USER_W-1:0] vec_tuser,
    input logic                        rec_tvalid,
    input logic                        rec_tready,
    input logic       [REC_USER_W-1:0] rec_tuser,
    input ctx_state_e [      NCTX-1:0] chst_state,
    input logic                        chin_commit_valid,
    input logic       [     CTX_W-1:0] chin_commit_ctx,
    input logic                        vin_regs_accept,
    input logic       [     CTX_W-1:0] vin_regs_accept_ctx,
    input slot_meta_t                  vin_rot_meta,
    input entry_t                      vin_rot_entry,
    input logic                        vin_head_held,
    input logic       [   D_OUT_W-1:0] vin_credit,
    input logic                        llr_out_valid,
    input llr_rec_t                    llr_out_rec
);

  localparam int STATUS_LSB = CTX_W + TONE_W + GEN_W;

  // ---------------------------------------------------------------------------
  // Sampled terms
  // ---------------------------------------------------------------------------
  logic                    slot_ok;
  logic                    vector_ok;
  logic        [NSS_W-1:0] slot_nss;
  logic        [  K_W-1:0] slot_k;
  logic        [  M_W-1:0] slot_m;
  logic                    rec_beat;
  rec_status_e             rec_status;
  logic        [CTX_W-1:0] vec_ctx;
  ctx_state_e              vec_state;
  logic                    vec_waiting_q;
  logic                    vec_arrival;

  assign slot_ok    = vin_rot_meta.valid && (vin_rot_meta.tag.status == ST_OK);
  assign vector_ok  = slot_ok && !vin_rot_meta.second;
  assign slot_nss   = vin_rot_meta.dmode.nss;
  assign slot_k     = vin_rot_meta.dmode.k;
  assign slot_m     = vin_rot_meta.dmode.m;

  assign rec_beat   = rec_tvalid && rec_tready;
  assign rec_status = rec_status_e'(rec_tuser[STATUS_LSB+:STATUS_W]);

  assign vec_ctx    = vec_tuser[CTX_W-1:0];
  assign vec_state  = chst_state[vec_ctx];

  // A beat arrives in the first cycle it is presented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_waiting_q <= 1'b0;
    end else begin
      vec_waiting_q <= vec_tvalid && !vec_tready;
    end
  end

  assign vec_arrival = vec_tvalid && !vec_waiting_q;

  // ---------------------------------------------------------------------------
  // Modulation at every stream position, and every NSS
  // ---------------------------------------------------------------------------
  // Every point is written out on a line of its own, because points of a
  // generate loop share one source location and so one count in the database.
  `define DMD_COVER_POSITION_MOD(POSITION, CODE) \
  if (POSITION < NSS_MAX) begin : g_position``POSITION``_mod``CODE \
    cover_position``POSITION``_mod``CODE : \
    cover property (@(posedge clk) disable iff (!rst_n) \
        vector_ok && (32'(slot_nss) >= NSS_MAX - POSITION) && \
        (vin_rot_entry.lat.mods[POSITION] == MOD_W'(CODE))); \
  end

  `DMD_COVER_POSITION_MOD(0, 0)
  `DMD_COVER_POSITION_MOD(0, 1)
  `DMD_COVER_POSITION_MOD(0, 2)
  `DMD_COVER_POSITION_MOD(0, 3)
  `DMD_COVER_POSITION_MOD(0, 4)
  `DMD_COVER_POSITION_MOD(0, 5)
  `DMD_COVER_POSITION_MOD(1, 0)
  `DMD_COVER_POSITION_MOD(1, 1)
  `DMD_COVER_POSITION_MOD(1, 2)
  `DMD_COVER_POSITION_MOD(1, 3)
  `DMD_COVER_POSITION_MOD(1, 4)
  `DMD_COVER_POSITION_MOD(1, 5)
  `DMD_COVER_POSITION_MOD(2, 0)
  `DMD_COVER_POSITION_MOD(2, 1)
  `DMD_COVER_POSITION_MOD(2, 2)
  `DMD_COVER_POSITION_MOD(2, 3)
  `DMD_COVER_POSITION_MOD(2, 4)
  `DMD_COVER_POSITION_MOD(2, 5)
  `DMD_COVER_POSITION_MOD(3, 0)
  `DMD_COVER_POSITION_MOD(3, 1)
  `DMD_COVER_POSITION_MOD(3, 2)
  `DMD_COVER_POSITION_MOD(3, 3)
  `DMD_COVER_POSITION_MOD(3, 4)
  `DMD_COVER_POSITION_MOD(3, 5)

  `undef DMD_COVER_POSITION_MOD

  `define DMD_COVER_NSS(NSS) \
  if (NSS <= NSS_MAX) begin : g_nss``NSS \
    cover_nss``NSS : \
    cover property (@(posedge clk) disable iff (!rst_n) vector_ok && (slot_nss == NSS_W'(NSS))); \
  end

  `DMD_COVER_NSS(1)
  `DMD_COVER_NSS(2)
  `DMD_COVER_NSS(3)
  `DMD_COVER_NSS(4)

  `undef DMD_COVER_NSS

  // ---------------------------------------------------------------------------
  // K and slots
  // ---------------------------------------------------------------------------
  cover_k_one :
  cover property (@(posedge clk) disable iff (!rst_n) vector_ok && (slot_k == K_W'(1)));

  cover_k_max :
  cover property (@(posedge clk) disable iff (!rst_n) vector_ok && (slot_k == K_W'(K_MAX)));

  // Slots of consecutive vectors leave the admission with no idle cycle between
  if (SLOTS_MAX > 1) begin : g_two_slot
    cover_one_then_two :
    cover property (@(posedge clk) disable iff (!rst_n)
        vin_rot_meta.valid && !vin_rot_meta.two_slot ##1
        vin_rot_meta.valid && vin_rot_meta.two_slot && !vin_rot_meta.second);

    cover_two_then_one :
    cover property (@(posedge clk) disable iff (!rst_n)
        vin_rot_meta.valid && vin_rot_meta.two_slot && vin_rot_meta.second ##1
        vin_rot_meta.valid && !vin_rot_meta.two_slot);
  end

  // ---------------------------------------------------------------------------
  // M
  // ---------------------------------------------------------------------------
  cover_m_zero :
  cover property (@(posedge clk) disable iff (!rst_n) vector_ok && (slot_m == '0));

  cover_m_odd :
  cover property (@(posedge clk) disable iff (!rst_n) vector_ok && slot_m[0]);

  cover_m_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      vector_ok && (32'(slot_m) == 2 * 32'(slot_nss)));

  // ---------------------------------------------------------------------------
  // Record status, and context state seen by an arriving vector
  // ---------------------------------------------------------------------------
  `define DMD_COVER_STATUS(STATUS) \
  cover_record_``STATUS : \
  cover property (@(posedge clk) disable iff (!rst_n) rec_beat && (rec_status == STATUS));

  `DMD_COVER_STATUS(ST_OK)
  `DMD_COVER_STATUS(ST_NOCHAN)
  `DMD_COVER_STATUS(ST_STALE)
  `DMD_COVER_STATUS(ST_RANGE)
  `DMD_COVER_STATUS(ST_HOLD)

  `undef DMD_COVER_STATUS

  `define DMD_COVER_STATE(STATE) \
  cover_arrival_``STATE : \
  cover property (@(posedge clk) disable iff (!rst_n) vec_arrival && (vec_state == STATE));

  `DMD_COVER_STATE(CTX_EMPTY)
  `DMD_COVER_STATE(CTX_READY)
  `DMD_COVER_STATE(CTX_DRAIN)
  `DMD_COVER_STATE(CTX_WRITE)

  `undef DMD_COVER_STATE

  // ---------------------------------------------------------------------------
  // Commits against admission
  // ---------------------------------------------------------------------------
  cover_commit_with_admit :
  cover property (@(posedge clk) disable iff (!rst_n)
      chin_commit_valid && vin_regs_accept && (chin_commit_ctx != vin_regs_accept_ctx));

  cover_commit_while_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      chin_commit_valid && vec_tvalid && vin_head_held && (chin_commit_ctx != vec_ctx));

  // ---------------------------------------------------------------------------
  // Credits and LLR limits
  // ---------------------------------------------------------------------------
  cover_credits_out_sink_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      (vin_credit == '0) && rec_tvalid && !rec_tready);

  cover_llr_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_out_valid && (llr_out_rec.sat_count != '0));

  cover_llr_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_out_valid && (llr_out_rec.clip_count != '0));

endmodule

bind dmd_top dmd_cover u_dmd_cover (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .vec_tvalid         (vec_tvalid),
    .vec_tready         (vec_tready),
    .vec_tuser          (vec_tuser),
    .rec_tvalid         (rec_tvalid),
    .rec_tready         (rec_tready),
    .rec_tuser          (rec_tuser),
    .chst_state         (chst_state),
    .chin_commit_valid  (chin_commit_valid),
    .chin_commit_ctx    (chin_commit_ctx),
    .vin_regs_accept    (u_vin.admit),
    .vin_regs_accept_ctx(u_vin.head_ctx),
    .vin_rot_meta       (vin_rot_meta),
    .vin_rot_entry      (vin_rot_entry),
    .vin_head_held      (u_vin.head_held),
    .vin_credit         (u_vin.credit_q),
    .llr_out_valid      (llr_out_valid),
    .llr_out_rec        (llr_out_rec)
);
