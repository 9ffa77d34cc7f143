// =============================================================================
// dmd_cover.sv : test plan cover points at the top level
// =============================================================================

module dmd_cover
  import dmd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              vec_tvalid,
    input logic                              vec_tready,
    input logic       [      VEC_USER_W-1:0] vec_tuser,
    input logic                              vec_tlast,
    input logic                              prior_tvalid,
    input logic                              prior_tready,
    input logic                              prior_tlast,
    input logic                              rec_tvalid,
    input logic                              rec_tready,
    input logic                              rec_tlast,
    input logic       [      REC_USER_W-1:0] rec_tuser,
    input ctx_state_e [            NCTX-1:0] chst_state,
    input logic                              chin_commit_valid,
    input logic       [           CTX_W-1:0] chin_commit_ctx,
    input logic                              vin_regs_accept,
    input logic       [           CTX_W-1:0] vin_regs_accept_ctx,
    input slot_meta_t                        vin_rot_meta,
    input entry_t                            vin_rot_entry,
    input logic                              vin_head_held,
    input logic       [         D_OUT_W-1:0] vin_credit,
    input logic                              vin_beat_ok,
    input logic                              vin_prior_refused,
    input logic                              vin_prior_head_repeat,
    input logic       [PRIOR_LATE_DEPTH-1:0] vin_prior_late_valid,
    input logic       [PRIOR_LATE_DEPTH-1:0] vin_prior_late_weak,
    input prior_tag_t [PRIOR_LATE_DEPTH-1:0] vin_prior_late_tag,
    input prior_tag_t                        vin_prior_head_tag,
    input logic                              llr_out_valid,
    input llr_rec_t                          llr_out_rec,
    input logic                              apb_psel,
    input logic                              apb_penable,
    input logic                              apb_pwrite,
    input logic       [                11:0] apb_paddr,
    input logic       [                31:0] apb_pwdata,
    input logic       [                 3:0] apb_pstrb,
    input logic                              apb_pready,
    input logic                              apb_pslverr,
    input logic                              chan_tvalid,
    input logic                              chan_tready,
    input logic       [     CHAN_USER_W-1:0] chan_tuser,
    input logic                              chin_qrd_valid,
    input qrd_tone_t                         chin_qrd_tone,
    input logic                              chin_regs_err_mode,
    input ctx_mode_t  [            NCTX-1:0] regs_mode_active
);

  localparam int STATUS_LSB = CTX_W + TONE_W + GEN_W;
  localparam int PRIOR_BIT = CTX_W + TONE_W + GEN_W;
  localparam int STATUS_PRIOR = 5;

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

  // ---------------------------------------------------------------------------
  // Prior stream
  // ---------------------------------------------------------------------------
  logic prior_beat;
  logic prior_vector;
  logic prior_record;
  logic prior_open_q;
  logic prior_vector_q;
  logic prior_first_q;

  assign prior_beat   = prior_tvalid && prior_tready;
  assign prior_vector = vec_tvalid && vec_tready && vec_tuser[PRIOR_BIT];
  assign prior_record = rec_beat && (rec_tuser[STATUS_LSB+:STATUS_W] == STATUS_W'(STATUS_PRIOR));

  // The first cycle in which the internal reset is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_open_q   <= 1'b0;
      prior_vector_q <= 1'b0;
      prior_first_q  <= 1'b1;
    end else begin
      prior_open_q   <= 1'b1;
      prior_vector_q <= vec_tvalid && vec_tready && !vec_tuser[PRIOR_BIT];
      prior_first_q  <= !prior_open_q;
    end
  end

  cover_prior_beat_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) prior_first_q && prior_beat);

  cover_prior_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) prior_tvalid && !prior_tready);

  cover_prior_beat_with_vector :
  cover property (@(posedge clk) disable iff (!rst_n) prior_beat && prior_vector);

  cover_prior_vector_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) prior_vector && !prior_tready);

  cover_prior_vector_waits_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      vec_tvalid && !vec_tready && vec_tuser[PRIOR_BIT] && !prior_tvalid);

  cover_prior_tlast_beat :
  cover property (@(posedge clk) disable iff (!rst_n) prior_beat && prior_tlast);

  cover_prior_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n) prior_vector && prior_vector_q);

  cover_record_prior :
  cover property (@(posedge clk) disable iff (!rst_n) prior_record);

  cover_prior_record_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) prior_record && rec_tlast);

  // Refused mark and late list
  localparam int LATE_CNT_W = $clog2(PRIOR_LATE_DEPTH + 1);

  prior_tag_t                        prior_vec_tag;
  logic                              prior_mismatch;
  logic       [PRIOR_LATE_DEPTH-1:0] prior_late_oldest;
  logic                              prior_late_hit;
  logic                              prior_oldest_hit;
  logic                              prior_newer_weak_hit;
  logic                              prior_weak_listed;
  logic       [      LATE_CNT_W-1:0] prior_late_count;
  logic                              prior_late_hit_q;
  logic       [      LATE_CNT_W-1:0] prior_late_count_q;
  prior_tag_t                        prior_head_tag_q;
  logic                              prior_void_q;
  prior_tag_t                        prior_void_tag_q;

  assign prior_vec_tag  = prior_tag_t'(vec_tuser[PRIOR_USER_W-1:0]);
  assign prior_mismatch = prior_vector && vin_beat_ok && (vin_prior_head_tag != prior_vec_tag);

  // The oldest entry is the last valid one, the list filling from index 0
  always_comb begin
    prior_late_oldest = vin_prior_late_valid;
    for (int i = 0; i < PRIOR_LATE_DEPTH - 1; i++) begin
      if (vin_prior_late_valid[i+1]) prior_late_oldest[i] = 1'b0;
    end
  end

  always_comb begin
    prior_late_hit       = 1'b0;
    prior_oldest_hit     = 1'b0;
    prior_newer_weak_hit = 1'b0;
    prior_weak_listed    = 1'b0;
    prior_late_count     = '0;
    for (int i = 0; i < PRIOR_LATE_DEPTH; i++) begin
      prior_late_hit = prior_late_hit ||
          (vin_prior_late_valid[i] && (vin_prior_late_tag[i] == vin_prior_head_tag));
      prior_oldest_hit = prior_oldest_hit || (prior_late_oldest[i] && vin_prior_late_weak[i] &&
          (vin_prior_late_tag[i] == vin_prior_head_tag));
      prior_newer_weak_hit = prior_newer_weak_hit || (vin_prior_late_valid[i] &&
          !prior_late_oldest[i] && vin_prior_late_weak[i] &&
          (vin_prior_late_tag[i] == vin_prior_head_tag));
      prior_weak_listed = prior_weak_listed || (vin_prior_late_valid[i] && vin_prior_late_weak[i]);
      prior_late_count = prior_late_count + LATE_CNT_W'(vin_prior_late_valid[i]);
    end
  end

  // With no vector admitted, entries leave the list only by a drop. The last
  // vector admitted without a beat at its expiry is kept, to see its beat
  // dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_late_hit_q   <= 1'b0;
      prior_late_count_q <= '0;
      prior_void_q       <= 1'b0;
    end else begin
      prior_late_hit_q   <= prior_late_hit && !prior_vector;
      prior_late_count_q <= prior_late_count;
      if (prior_vector && !vin_beat_ok) begin
        prior_void_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    prior_head_tag_q <= vin_prior_head_tag;
    if (prior_vector && !vin_beat_ok) begin
      prior_void_tag_q <= prior_vec_tag;
    end
  end

  cover_prior_refused_kept :
  cover property (@(posedge clk) disable iff (!rst_n) prior_mismatch && !vin_prior_refused);

  cover_prior_refused_consumed :
  cover property (@(posedge clk) disable iff (!rst_n) prior_mismatch && vin_prior_refused);

  cover_prior_repeat_consumed :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_mismatch && vin_prior_head_repeat && !vin_prior_refused);

  cover_prior_refused_matched :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_vector && vin_beat_ok && !prior_mismatch && vin_prior_refused);

  cover_prior_weak_consumed :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_mismatch && prior_oldest_hit && !vin_prior_head_repeat);

  cover_prior_weak_joined :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_vector && vin_beat_ok && !prior_mismatch && prior_oldest_hit);

  cover_prior_weak_refusal :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_mismatch && prior_weak_listed && !vin_prior_refused && !vin_prior_head_repeat &&
      !prior_oldest_hit);

  cover_prior_newer_weak_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_vector && vin_beat_ok && prior_newer_weak_hit);

  cover_prior_weak_pushed_by_expiry :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_vector && !vin_beat_ok && (&vin_prior_late_valid) &&
      vin_prior_late_weak[PRIOR_LATE_DEPTH-1]);

  cover_prior_late_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_late_hit_q && (prior_late_count < prior_late_count_q));

  cover_prior_expiry_beat_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      prior_late_hit_q && (prior_late_count < prior_late_count_q) && prior_void_q &&
      (prior_head_tag_q == prior_void_tag_q));

  // ---------------------------------------------------------------------------
  // Receive antennas
  // ---------------------------------------------------------------------------
  localparam logic [3:0] CTX_PAGE = 4'h1;
  localparam logic [5:0] MODE_OFFSET = 6'h00;
  localparam logic [5:0] NRX_OFFSET = 6'h34;

  logic                        apb_ctx_write;
  logic [CTX_W-1:0]            apb_ctx;
  logic [ NCTX-1:0][NRX_W-1:0] shadow_nrx_q;
  logic [ NCTX-1:0][NSS_W-1:0] shadow_nss_q;
  logic [CTX_W-1:0]            chan_ctx_q;
  logic [NRX_W-1:0]            refused_nrx;
  logic [NSS_W-1:0]            refused_nss;
  logic [CTX_W-1:0]            tone_ctx;
  logic [ NCTX-1:0][NRX_W-1:0] tone_nrx_q;
  logic [ NCTX-1:0]            tone_seen_q;
  logic [ NCTX-1:0]            drain_commit_q;

  // Shadow NRX and NSS as the host wrote them, and the context of the open
  // write, which is the one a mode error at the commit belongs to
  assign apb_ctx_write = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
      apb_pstrb[0] && (apb_paddr[11:8] == CTX_PAGE);
  assign apb_ctx = apb_paddr[7:6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_nrx_q <= {NCTX{NRX_W'(NRX_MAX)}};
      shadow_nss_q <= {NCTX{NSS_W'(1)}};
    end else if (apb_ctx_write) begin
      if (apb_paddr[5:0] == NRX_OFFSET) shadow_nrx_q[apb_ctx] <= apb_pwdata[NRX_W-1:0];
      if (apb_paddr[5:0] == MODE_OFFSET) shadow_nss_q[apb_ctx] <= apb_pwdata[NSS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_ctx_q <= '0;
    end else if (chan_tvalid && chan_tready) begin
      chan_ctx_q <= chan_tuser[CTX_W-1:0];
    end
  end

  assign refused_nrx = shadow_nrx_q[chan_ctx_q];
  assign refused_nss = shadow_nss_q[chan_ctx_q];

  // NRX of the last tone of each context into the QR unit
  assign tone_ctx = chin_qrd_tone.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_nrx_q  <= '0;
      tone_seen_q <= '0;
    end else if (chin_qrd_valid) begin
      tone_nrx_q[tone_ctx]  <= chin_qrd_tone.nrx;
      tone_seen_q[tone_ctx] <= 1'b1;
    end
  end

  `define DMD_COVER_NRX(NRX) \
  if (NRX <= NRX_MAX) begin : g_nrx``NRX \
    cover_nrx``NRX : \
    cover property (@(posedge clk) disable iff (!rst_n) \
        chin_qrd_valid && (chin_qrd_tone.nrx == NRX_W'(NRX))); \
  end

  `DMD_COVER_NRX(1)
  `DMD_COVER_NRX(2)
  `DMD_COVER_NRX(3)
  `DMD_COVER_NRX(4)
  `DMD_COVER_NRX(5)
  `DMD_COVER_NRX(6)
  `DMD_COVER_NRX(7)
  `DMD_COVER_NRX(8)

  `undef DMD_COVER_NRX

  // Whether each context's last commit took it out of DRAIN, where the
  // write's first beat was registered before the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_commit_q <= '0;
    end else if (chin_commit_valid) begin
      drain_commit_q[chin_commit_ctx] <= chst_state[chin_commit_ctx] == CTX_DRAIN;
    end
  end

  // The tones of one write share its NRX, so a change is one at a commit
  cover_nrx_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      chin_qrd_valid && tone_seen_q[tone_ctx] && (tone_nrx_q[tone_ctx] != chin_qrd_tone.nrx));

  cover_nrx_change_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      chin_qrd_valid && tone_seen_q[tone_ctx] && (tone_nrx_q[tone_ctx] != chin_qrd_tone.nrx) &&
      drain_commit_q[tone_ctx]);

  cover_nrx_refused_zero :
  cover property (@(posedge clk) disable iff (!rst_n) chin_regs_err_mode && (refused_nrx == '0));

  cover_nrx_refused_above :
  cover property (@(posedge clk) disable iff (!rst_n)
      chin_regs_err_mode && (32'(refused_nrx) > NRX_MAX));

  if (NSS_MAX > 1) begin : g_nrx_below_nss
    cover_nrx_refused_below_nss :
    cover property (@(posedge clk) disable iff (!rst_n)
        chin_regs_err_mode && (refused_nrx != '0) && (refused_nrx < NRX_W'(refused_nss)));
  end

  // ---------------------------------------------------------------------------
  // Adaptive bins
  // ---------------------------------------------------------------------------
  localparam int BIN_LSB = STATUS_LSB + STATUS_W + 3 * STAT_W;

  logic        [   BIN_W-1:0] rec_bin;
  logic        [   BIN_W-1:0] slot_bin;
  logic        [THRESH_W-1:0] slot_metric;
  adapt_mode_t                slot_adapt;

  assign rec_bin    = rec_tuser[BIN_LSB+:BIN_W];
  assign slot_bin   = vin_rot_entry.tmode.bin;
  assign slot_adapt = regs_mode_active[vin_rot_meta.tag.ctx].adapt;

  // Smallest stored r~_pp over the active positions. The context's active
  // mode cannot change while one of its vectors is in flight, so it is the
  // mode that binned the tone.
  always_comb begin
    slot_metric = '1;
    for (int p = 0; p < NSS_MAX; p++) begin
      if ((p >= NSS_MAX - 32'(slot_nss)) && (vin_rot_entry.lat.rdiag[p] < slot_metric)) begin
        slot_metric = vin_rot_entry.lat.rdiag[p];
      end
    end
  end

  `define DMD_COVER_BIN(BIN) \
  cover_bin``BIN : \
  cover property (@(posedge clk) disable iff (!rst_n) \
      rec_beat && (rec_status == ST_OK) && (rec_bin == BIN_W'(BIN))); \
  cover_bin``BIN``_one_slot : \
  cover property (@(posedge clk) disable iff (!rst_n) \
      vector_ok && (slot_bin == BIN_W'(BIN)) && !vin_rot_meta.two_slot); \
  if (SLOTS_MAX > 1) begin : g_bin``BIN``_two_slot \
    cover_bin``BIN``_two_slot : \
    cover property (@(posedge clk) disable iff (!rst_n) \
        vector_ok && (slot_bin == BIN_W'(BIN)) && vin_rot_meta.two_slot); \
  end

  `DMD_COVER_BIN(0)
  `DMD_COVER_BIN(1)
  `DMD_COVER_BIN(2)
  `DMD_COVER_BIN(3)

  `undef DMD_COVER_BIN

  `define DMD_COVER_METRIC_AT(BIN) \
  cover_metric_at_thresh``BIN : \
  cover property (@(posedge clk) disable iff (!rst_n) \
      vector_ok && slot_adapt.on && (slot_metric == slot_adapt.thresh[BIN-1]));

  `DMD_COVER_METRIC_AT(1)
  `DMD_COVER_METRIC_AT(2)
  `DMD_COVER_METRIC_AT(3)

  `undef DMD_COVER_METRIC_AT

endmodule

bind dmd_top dmd_cover u_dmd_cover (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .vec_tvalid           (vec_tvalid),
    .vec_tready           (vec_tready),
    .vec_tuser            (vec_tuser),
    .vec_tlast            (vec_tlast),
    .prior_tvalid         (prior_tvalid),
    .prior_tready         (prior_tready),
    .prior_tlast          (prior_tlast),
    .rec_tvalid           (rec_tvalid),
    .rec_tready           (rec_tready),
    .rec_tlast            (rec_tlast),
    .rec_tuser            (rec_tuser),
    .chst_state           (chst_state),
    .chin_commit_valid    (chin_commit_valid),
    .chin_commit_ctx      (chin_commit_ctx),
    .vin_regs_accept      (u_vin.admit),
    .vin_regs_accept_ctx  (u_vin.head_ctx),
    .vin_rot_meta         (vin_rot_meta),
    .vin_rot_entry        (vin_rot_entry),
    .vin_head_held        (u_vin.head_held),
    .vin_credit           (u_vin.credit_q),
    .vin_beat_ok          (u_vin.beat_ok),
    .vin_prior_refused    (u_vin.prior_refused),
    .vin_prior_head_repeat(u_vin.prior_head_repeat),
    .vin_prior_late_valid (u_vin.prior_late_valid),
    .vin_prior_late_weak  (u_vin.prior_late_weak),
    .vin_prior_late_tag   (u_vin.prior_late_tag),
    .vin_prior_head_tag   (u_vin.prior_head_tag),
    .llr_out_valid        (llr_out_valid),
    .llr_out_rec          (llr_out_rec),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pstrb            (apb_pstrb),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .chan_tvalid          (chan_tvalid),
    .chan_tready          (chan_tready),
    .chan_tuser           (chan_tuser),
    .chin_qrd_valid       (chin_qrd_valid),
    .chin_qrd_tone        (chin_qrd_tone),
    .chin_regs_err_mode   (chin_regs_err_mode),
    .regs_mode_active     (regs_mode_active)
);
