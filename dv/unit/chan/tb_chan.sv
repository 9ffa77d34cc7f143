// =============================================================================
// tb_chan.sv : unit testbench of registers, channel input and store
// =============================================================================

module tb_chan;
  import dmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map, reset values and field masks
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h444D_4401;
  localparam logic [31:0] RST_MODE = 32'h0010_0001;
  localparam logic [31:0] RST_N0 = 32'h0000_0100;
  localparam logic [31:0] RST_LLR = 32'h0000_7F10;
  localparam logic [31:0] RST_LABEL0 = 32'h7654_3210;
  localparam logic [31:0] RST_LABEL1 = 32'h0000_BA98;
  localparam logic [31:0] RST_STORE = 32'h0040_0000;
  localparam logic [31:0] MASK_MODE = 32'h1FF7_7777;
  localparam logic [31:0] MASK_LLR = 32'h0001_7FFF;
  localparam logic [31:0] MASK_LABEL1 = 32'h0FFF_FFFF;
  localparam logic [31:0] MASK_STORE = 32'h0FFF_07FF;
  localparam logic [31:0] MASK_ARM = 32'h0000_0031;
  localparam logic [31:0] MASK_NRX = 32'h0000_000F;
  localparam logic [31:0] MASK_STATUS = 32'h0000_007F;
  localparam logic [31:0] MASK_HOLD = 32'h00FF_FFFF;
  localparam logic [31:0] BUILD_VALUE = {
    4'(LLR_W), 12'(TONES), 3'd0, 5'(K_MAX), 4'(NRX_MAX), 1'b0, 3'(NSS_MAX)
  };
  localparam int ACCESS_WAIT = 2;
  localparam int N0_WAIT = 77;
  localparam int LLR_WAIT = 41;
  localparam int NCNT = 12;
  localparam int C_VECTORS = 0;
  localparam int C_RECORDS = 1;
  localparam int C_WRITES = 2;
  localparam int C_NOCHAN = 3;
  localparam int C_STALE = 4;
  localparam int C_RANGE = 5;
  localparam int C_HOLD = 6;
  localparam int C_CHAN = 7;
  localparam int C_MODE = 8;
  localparam int C_SAT = 9;
  localparam int C_CLIP = 10;
  localparam int C_PRIOR = 11;
  localparam int ST_CHAN = 4;
  localparam int ST_MODE = 5;
  localparam int ST_PRIOR_BIT = 6;

  // Register addresses
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_LATENCY = 12'h008;
  localparam logic [11:0] A_CTRL = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_HOLD_LIMIT = 12'h018;
  localparam logic [11:0] A_CNT0 = 12'h020;
  localparam logic [3:0] O_MODE = 4'h0;
  localparam logic [3:0] O_N0 = 4'h1;
  localparam logic [3:0] O_LLR = 4'h2;
  localparam logic [3:0] O_LABEL0 = 4'h3;
  localparam logic [3:0] O_LABEL1 = 4'h4;
  localparam logic [3:0] O_STORE = 4'h5;
  localparam logic [3:0] O_ARM = 4'h6;
  localparam logic [3:0] O_STATE = 4'h7;
  localparam logic [3:0] O_SIGMA = 4'h8;
  localparam logic [3:0] O_DERIVED = 4'h9;
  localparam logic [3:0] O_ACTIVE_MODE = 4'hA;
  localparam logic [3:0] O_ACTIVE_N0 = 4'hB;
  localparam logic [3:0] O_CNT_CTX = 4'hC;
  localparam logic [3:0] O_NRX = 4'hD;
  localparam logic [3:0] O_ACTIVE_NRX = 4'hE;
  localparam logic [3:0] O_PRIOR_GAIN = 4'hF;

  function automatic logic [11:0] ctx_addr(int c, logic [3:0] ofs);
    /* verilator no_inline_task */
    return 12'h100 + 12'(c * 'h40) + {6'd0, ofs, 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and device signals
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_pin_n;
  logic   rst_n;
  longint cyc;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                                       apb_psel;
  logic                                       apb_penable;
  logic                                       apb_pwrite;
  logic        [           11:0]              apb_paddr;
  logic        [           31:0]              apb_pwdata;
  logic        [            3:0]              apb_pstrb;
  logic                                       apb_pready;
  logic        [           31:0]              apb_prdata;
  logic                                       apb_pslverr;

  logic                                       chan_tvalid;
  logic                                       chan_tready;
  logic        [CHAN_DATA_W-1:0]              chan_tdata;
  logic                                       chan_tlast;
  logic        [CHAN_USER_W-1:0]              chan_tuser;

  ctx_mode_t   [       NCTX-1:0]              regs_mode_active;
  ctx_mode_t   [       NCTX-1:0]              regs_mode_shadow;
  logic        [       NCTX-1:0]              regs_arm;
  logic        [       NCTX-1:0][  GEN_W-1:0] regs_arm_gen;
  logic        [     HOLD_W-1:0]              regs_hold_limit;
  logic                                       regs_chin_busy;

  logic        [       NCTX-1:0]              chin_pending;
  logic                                       chin_commit_valid;
  logic        [      CTX_W-1:0]              chin_commit_ctx;
  logic        [      GEN_W-1:0]              chin_commit_gen;
  logic                                       chin_error_valid;
  logic        [      CTX_W-1:0]              chin_error_ctx;
  logic        [      GEN_W-1:0]              chin_error_gen;
  logic                                       chin_regs_err_chan;
  logic                                       chin_regs_err_mode;
  logic                                       chin_qrd_valid;
  qrd_tone_t                                  chin_qrd_tone;

  logic                                       qrd_chst_wr_valid;
  logic        [      CTX_W-1:0]              qrd_chst_wr_ctx;
  logic        [     ADDR_W-1:0]              qrd_chst_wr_addr;
  logic                                       qrd_chst_wr_last;
  entry_t                                     qrd_chst_wr_entry;

  ctx_state_e  [       NCTX-1:0]              chst_state;
  logic        [       NCTX-1:0][  GEN_W-1:0] chst_gen;
  logic        [       NCTX-1:0]              chst_fail_valid;
  logic        [       NCTX-1:0][  GEN_W-1:0] chst_fail_gen;
  logic                                       chst_regs_complete;
  entry_t                                     chst_vin_rd_entry;

  logic        [       NCTX-1:0]              vin_chin_idle;
  logic                                       vin_chst_rd_en;
  logic        [     ADDR_W-1:0]              vin_chst_rd_addr;
  logic                                       vin_chst_fail_valid;
  logic        [      CTX_W-1:0]              vin_chst_fail_ctx;
  logic        [      GEN_W-1:0]              vin_chst_fail_gen;
  logic                                       vin_regs_accept;
  logic        [      CTX_W-1:0]              vin_regs_accept_ctx;
  rec_status_e                                vin_regs_accept_status;
  logic        [       NCTX-1:0][D_OUT_W-1:0] vin_regs_inflight;
  logic                                       llr_regs_valid;
  logic        [            5:0]              llr_regs_sat_count;
  logic        [            5:0]              llr_regs_clip_count;
  logic                                       out_regs_sent;
  logic                                       irq;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  dmd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_pin_n),
      .rst_sync_n(rst_n)
  );

  dmd_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (3'd0),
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
      .llr_regs_valid        (llr_regs_valid),
      .llr_regs_sat_count    (llr_regs_sat_count),
      .llr_regs_clip_count   (llr_regs_clip_count),
      .out_regs_sent         (out_regs_sent),
      .out_regs_detected     (1'b0),
      .out_regs_detected_ctx ('0),
      .out_regs_detected_bin ('0),
      .irq                   (irq)
  );

  dmd_chin u_chin (
      .clk               (clk),
      .rst_n             (rst_n),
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

  tb_chan_qrd #(
      .DELAY(40)
  ) u_qrd (
      .clk              (clk),
      .rst_n            (rst_n),
      .chin_qrd_valid   (chin_qrd_valid),
      .chin_qrd_tone    (chin_qrd_tone),
      .qrd_chst_wr_valid(qrd_chst_wr_valid),
      .qrd_chst_wr_ctx  (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr (qrd_chst_wr_addr),
      .qrd_chst_wr_last (qrd_chst_wr_last),
      .qrd_chst_wr_entry(qrd_chst_wr_entry)
  );

  dmd_chst u_chst (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .qrd_chst_wr_valid     (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx       (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr      (qrd_chst_wr_addr),
      .qrd_chst_wr_last      (qrd_chst_wr_last),
      .qrd_chst_wr_entry     (qrd_chst_wr_entry),
      .chin_pending          (chin_pending),
      .chin_commit_valid     (chin_commit_valid),
      .chin_commit_ctx       (chin_commit_ctx),
      .chin_commit_gen       (chin_commit_gen),
      .chin_error_valid      (chin_error_valid),
      .chin_error_ctx        (chin_error_ctx),
      .chin_error_gen        (chin_error_gen),
      .vin_chst_fail_valid   (vin_chst_fail_valid),
      .vin_chst_fail_ctx     (vin_chst_fail_ctx),
      .vin_chst_fail_gen     (vin_chst_fail_gen),
      .vin_chst_rd_en        (vin_chst_rd_en),
      .vin_chst_rd_addr      (vin_chst_rd_addr),
      .chst_vin_rd_entry     (chst_vin_rd_entry),
      .chst_state            (chst_state),
      .chst_gen              (chst_gen),
      .chst_fail_valid       (chst_fail_valid),
      .chst_fail_gen         (chst_fail_gen),
      .chst_regs_complete    (chst_regs_complete)
  );

  // Write events and failed generations against the document's reference
  dmd_chfail_chk u_dmd_chfail_chk (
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

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  int n_pass;
  int n_fail;
  string test_name;

  function automatic void chk(bit cond, string msg);
    if (cond) begin
      n_pass++;
    end else begin
      n_fail++;
      $error("[%0d] %s: %s", cyc, test_name, msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  // Several waits below have no bound of their own, so a fault that stops the
  // channel path would hang the run. The bound is about four times the cycles
  // of a passing run and grows with the random iterations.
  localparam longint WATCHDOG_BASE = 100_000;
  localparam longint WATCHDOG_PER_ITER = 200;

  longint watchdog_limit;
  longint watchdog_count;

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == watchdog_limit) begin
      $display("%0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "[%0d] %s: watchdog expired after %0d cycles", cyc, test_name, watchdog_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Noise terms, computed independently of the device
  // ---------------------------------------------------------------------------
  function automatic longint unsigned ref_isqrt(longint unsigned x);
    /* verilator no_inline_task */
    longint unsigned lo = 0;
    longint unsigned hi = 64'd2097152;
    while (lo < hi) begin
      longint unsigned mid = (lo + hi + 1) / 2;
      if (mid * mid <= x) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  function automatic int ref_log2(longint unsigned x);
    int e = 0;
    for (int b = 0; b < 64; b++) if ((x >> b) & 1) e = b;
    return e;
  endfunction

  // Prior gain: 2^32 / (N0_INV x LLR_SCALE), limited to GAIN_W bits
  function automatic logic [GAIN_W-1:0] ref_gain(logic [INV_W-1:0] inv, logic [7:0] scale);
    /* verilator no_inline_task */
    longint unsigned factor = longint'(inv) * longint'(scale);
    longint unsigned gain_max = (64'd1 << GAIN_W) - 1;
    longint unsigned quotient;
    if (factor == 0) return GAIN_W'(gain_max);
    quotient = (64'd1 << 32) / factor;
    return GAIN_W'((quotient > gain_max) ? gain_max : quotient);
  endfunction

  typedef struct {
    logic [31:0] mode;
    logic [31:0] n0;
    logic [31:0] llr;
    logic [31:0] label0;
    logic [31:0] label1;
    logic [31:0] store;
    logic [31:0] nrx;
    logic [SIGMA_W-1:0] sigma;
    logic [SH_W-1:0] shift;
    logic [INV_W-1:0] inv;
    logic [GAIN_W-1:0] gain;
  } mwords_t;

  function automatic mwords_t with_llr(mwords_t w, logic [31:0] llr);
    /* verilator no_inline_task */
    mwords_t r = w;
    r.llr  = llr & MASK_LLR;
    r.gain = ref_gain(r.inv, r.llr[7:0]);
    return r;
  endfunction

  function automatic mwords_t with_n0(mwords_t w, logic [31:0] n0);
    /* verilator no_inline_task */
    longint unsigned v = longint'(n0);
    int e = ref_log2(v);
    mwords_t r = w;
    r.n0    = n0;
    r.sigma = SIGMA_W'(ref_isqrt(v << 8));
    r.shift = SH_W'(e - 4);
    r.inv   = INV_W'((64'd1 << (e + 16)) / v);
    r.gain  = ref_gain(r.inv, r.llr[7:0]);
    return r;
  endfunction

  function automatic mwords_t reset_words();
    /* verilator no_inline_task */
    mwords_t w;
    w.mode   = RST_MODE;
    w.llr    = RST_LLR;
    w.label0 = RST_LABEL0;
    w.label1 = RST_LABEL1;
    w.store  = RST_STORE;
    w.nrx    = 32'(NRX_MAX);
    return with_n0(w, RST_N0);
  endfunction

  function automatic ctx_mode_t words_to_mode(mwords_t w);
    /* verilator no_inline_task */
    ctx_mode_t m;
    m           = '0;
    m.nss       = w.mode[2:0];
    m.mods[0]   = w.mode[6:4];
    m.mods[1]   = w.mode[10:8];
    m.mods[2]   = w.mode[14:12];
    m.mods[3]   = w.mode[18:16];
    m.k         = w.mode[24:20];
    m.m         = w.mode[28:25];
    m.n0        = w.n0;
    m.sigma     = w.sigma;
    m.ped_shift = w.shift;
    m.n0_inv    = w.inv;
    m.llr_scale = w.llr[7:0];
    m.clip      = w.llr[14:8];
    m.ext       = w.llr[16];
    m.gain      = w.gain;
    m.label_map = {w.label1[15:0], w.label0};
    m.label_inv = w.label1[27:16];
    m.base      = w.store[10:0];
    m.length    = w.store[27:16];
    m.nrx       = w.nrx[NRX_W-1:0];
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  typedef enum int {
    M_IDLE,
    M_PEND,
    M_STREAM,
    M_DROP,
    M_FAIL
  } mstate_e;

  typedef enum int {
    A_IDLE,
    A_DECODE,
    A_N0_WAIT,
    A_LLR_WAIT,
    A_RESPOND
  } astate_e;

  mwords_t m_sh[NCTX];
  mwords_t m_act[NCTX];
  bit m_arm[NCTX];
  logic [1:0] m_arm_gen[NCTX];
  logic [6:0] m_status;
  logic [6:0] m_irq_en;
  logic [23:0] m_hold;
  logic [31:0] m_cnt[NCNT];
  logic [31:0] m_cnt_ctx[NCTX];
  bit m_irq_exp;

  // Last committed or failed write of each context, for the ARM rule
  bit m_last_valid[NCTX];
  logic [1:0] m_last_gen[NCTX];

  // Commit decision one cycle ahead of its events, the mode check one cycle
  // ahead of the decision
  bit m_check_valid;
  mwords_t m_sel_q;
  bit m_ev_decide;
  bit m_ev_commit;
  bit m_ev_err_chan;
  bit m_ev_err_mode;
  int m_ev_ctx;
  int m_ev_gen;
  bit m_pend_prev[NCTX];
  bit m_hit_prev[NCTX];

  // Counter events and clear, registered one cycle
  bit [NCNT-1:0] m_cnt_event_q;
  int m_cnt_add_q[NCNT];
  bit m_cnt_ctx_event_q[NCTX];
  bit m_cnt_clear_q;

  // APB request in progress
  astate_e m_apb;
  int m_acc_cycle;
  bit m_req_write;
  logic [11:0] m_req_addr;
  logic [31:0] m_req_wdata;
  logic [3:0] m_req_strb;
  logic [31:0] m_req_n0;
  logic [31:0] m_req_llr;
  bit m_resp_err;
  logic [31:0] m_resp_rdata;

  ctx_state_e m_cst[NCTX];
  logic [1:0] m_gen[NCTX];
  bit m_fail[NCTX];
  logic [1:0] m_fail_gen[NCTX];

  mstate_e m_st;
  int m_ctx;
  int m_wgen;
  bit m_first_last;
  int m_exp_tone;
  int m_exp_beat;
  logic [CHAN_DATA_W-1:0] m_cols[NSS_MAX];
  int m_base;
  int m_len;
  logic [NSS_W-1:0] m_nss;
  logic [3:0][MOD_W-1:0] m_mods;
  logic [SIGMA_W-1:0] m_sigma;
  logic [NRX_W-1:0] m_nrx;
  qrd_tone_t m_exp_tones[$];
  longint m_exp_cyc[$];
  int m_qcnt[NCTX];
  qrd_tone_t m_store[int];

  // Observations for directed checks
  longint last_commit_cyc;
  longint last_error_cyc;
  longint last_xfer_cyc;
  longint last_ready_cyc;
  longint last_fire_cyc;
  longint first_fire_cyc;
  int fire_count;
  int commit_count;
  int error_count;
  int min_fire_gap;

  function automatic void model_reset();
    for (int c = 0; c < NCTX; c++) begin
      m_sh[c]              = reset_words();
      m_act[c]             = reset_words();
      m_arm[c]             = 0;
      m_arm_gen[c]         = '0;
      m_cst[c]             = CTX_EMPTY;
      m_gen[c]             = '0;
      m_fail[c]            = 0;
      m_fail_gen[c]        = '0;
      m_qcnt[c]            = 0;
      m_cnt_ctx[c]         = '0;
      m_last_valid[c]      = 0;
      m_last_gen[c]        = '0;
      m_pend_prev[c]       = 0;
      m_hit_prev[c]        = 0;
      m_cnt_ctx_event_q[c] = 0;
    end
    for (int n = 0; n < NCNT; n++) begin
      m_cnt[n] = '0;
      m_cnt_add_q[n] = 0;
    end
    m_cnt_event_q = '0;
    m_cnt_clear_q = 0;
    m_apb         = A_IDLE;
    m_acc_cycle   = 0;
    m_status      = '0;
    m_irq_en      = '0;
    m_hold        = '0;
    m_irq_exp     = 0;
    m_st          = M_IDLE;
    m_ctx         = 0;
    m_wgen        = 0;
    m_check_valid = 0;
    m_ev_decide   = 0;
    m_ev_commit   = 0;
    m_ev_err_chan = 0;
    m_ev_err_mode = 0;
    m_ev_ctx      = 0;
    m_ev_gen      = 0;
    m_exp_tones.delete();
    m_exp_cyc.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Model helpers
  // ---------------------------------------------------------------------------
  function automatic bit mode_valid(mwords_t w, int c);
    int nss = int'(w.mode[2:0]);
    int k = int'(w.mode[24:20]);
    int m = int'(w.mode[28:25]);
    int base = int'(w.store[10:0]);
    int len = int'(w.store[27:16]);
    int nrx = int'(w.nrx);
    if (nss == 0 || nss > NSS_MAX) return 0;
    if (nrx == 0 || nrx > NRX_MAX || nrx < nss) return 0;
    for (int n = 0; n < nss; n++) if (w.mode[4*n+4+:3] > 5) return 0;
    if (k == 0 || k > K_MAX) return 0;
    if (m > 2 * nss) return 0;
    if (len == 0 || base + len > TONES) return 0;
    for (int o = 0; o < NCTX; o++) begin
      if (o != c && m_cst[o] != CTX_EMPTY) begin
        int ob = int'(m_act[o].store[10:0]);
        int ol = int'(m_act[o].store[27:16]);
        if (base < ob + ol && ob < base + len) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void push_tone(int t);
    qrd_tone_t tone;
    tone       = '0;
    tone.ctx   = CTX_W'(m_ctx);
    tone.addr  = ADDR_W'(m_base + t);
    tone.last  = (t == m_len - 1);
    tone.nss   = m_nss;
    tone.mods  = m_mods;
    tone.sigma = m_sigma;
    tone.nrx   = m_nrx;
    for (int j = 0; j < NSS_MAX; j++) tone.h[j] = m_cols[j];
    m_exp_tones.push_back(tone);
    m_exp_cyc.push_back(cyc);
    m_store[m_base+t] = tone;
  endfunction

  function automatic int tones_of(int c);
    int n = m_qcnt[c];
    foreach (m_exp_tones[i]) if (int'(m_exp_tones[i].ctx) == c) n++;
    return n;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_word, logic [31:0] wdata,
                                        logic [3:0] strb);
    /* verilator no_inline_task */
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return (old_word & ~mask) | (wdata & mask);
  endfunction

  function automatic bit apb_expect_err(logic [11:0] addr, bit write, logic [31:0] wdata,
                                        logic [3:0] strb);
    if (addr[1:0] != 2'b00) return 1;
    if (addr < 12'h100) begin
      int idx = int'(addr[7:2]);
      bit mapped = (idx <= 6) || (idx >= 8 && idx <= 19);
      bit ro = (idx <= 2) || (idx >= 8);
      return !mapped || (write && ro);
    end else if (addr < 12'h200) begin
      int c = int'(addr[7:6]);
      int ofs = int'(addr[5:2]);
      if (write && ofs >= 7 && ofs != 13) return 1;
      if (write && ofs == 1 && merge(m_sh[c].n0, wdata, strb) < 32'd16) return 1;
      if (write && ofs == 6 && strb[0] && wdata[0] && m_last_valid[c]) begin
        logic [1:0] ahead = wdata[5:4] - m_last_gen[c];
        if (ahead != 2'd1 && ahead != 2'd2) return 1;
      end
      return 0;
    end
    return 1;
  endfunction

  function automatic ctx_state_e model_state(int c);
    if (m_cst[c] == CTX_READY && m_pend_prev[c]) return CTX_DRAIN;
    return m_cst[c];
  endfunction

  function automatic logic [31:0] apb_expect_read(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return '0;
    if (addr < 12'h100) begin
      int idx = int'(addr[7:2]);
      case (idx)
        0: return ID_VALUE;
        1: return BUILD_VALUE;
        2: return 32'(LATENCY);
        4: return 32'(m_status);
        5: return 32'(m_irq_en);
        6: return 32'(m_hold);
        default: begin
          if (idx >= 8 && idx <= 19) return m_cnt[idx-8];
          return '0;
        end
      endcase
    end else if (addr < 12'h200) begin
      int c = int'(addr[7:6]);
      int ofs = int'(addr[5:2]);
      case (ofs)
        0: return m_sh[c].mode;
        1: return m_sh[c].n0;
        2: return m_sh[c].llr;
        3: return m_sh[c].label0;
        4: return m_sh[c].label1;
        5: return m_sh[c].store;
        6: return {26'd0, m_arm_gen[c], 3'd0, m_arm[c]};
        7:
        return {
          8'd0,
          8'(vin_regs_inflight[c]),
          6'd0,
          m_fail[c] ? m_fail_gen[c] : 2'd0,
          1'b0,
          m_fail[c],
          m_gen[c],
          2'd0,
          2'(model_state(c))
        };
        8: return 32'(m_sh[c].sigma);
        9: return {7'd0, m_sh[c].inv, 3'd0, m_sh[c].shift};
        10: return m_act[c].mode;
        11: return m_act[c].n0;
        12: return m_cnt_ctx[c];
        13: return m_sh[c].nrx;
        14: return m_act[c].nrx;
        15: return 32'(m_sh[c].gain);
        default: return '0;
      endcase
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus trace
  // ---------------------------------------------------------------------------
  // With +chan_trace every input change that the testbench makes is printed
  // with its cycle, so two runs can be compared line by line.
  bit trace_on;
  logic [NCTX-1:0] trace_idle;

  function automatic void trace_stimulus();
    if (!trace_on) return;
    if (chan_tvalid && chan_tready) begin
      $display("stim %0d beat ctx %0d gen %0d tone %0d last %0d data %h", cyc, chan_tuser[1:0],
               chan_tuser[14:13], chan_tuser[12:2], chan_tlast, chan_tdata);
    end
    if (vin_chin_idle != trace_idle) $display("stim %0d idle %b", cyc, vin_chin_idle);
    trace_idle = vin_chin_idle;
    if (vin_chst_fail_valid) begin
      $display("stim %0d expiry ctx %0d gen %0d", cyc, vin_chst_fail_ctx, vin_chst_fail_gen);
    end
    if (apb_psel && !apb_penable) begin
      $display("stim %0d apb %s 0x%03h 0x%08h %b", cyc, apb_pwrite ? "wr" : "rd", apb_paddr,
               apb_pwdata, apb_pstrb);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, evaluated on the values before each rising edge
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      model_reset();
      chk(!chan_tready, "chan_tready high in reset");
      chk(!apb_pready, "apb_pready high in reset");
      chk(!irq, "irq high in reset");
    end else begin
      bit beat;
      bit exp_commit;
      bit exp_err;
      bit busy;
      bit check_next;
      bit decide;
      mstate_e m_st_start;
      int m_ctx_start;
      bit exp_err_chan;
      bit exp_err_mode;
      int err_ctx;
      int err_gen;
      bit pend_new;
      bit commit_ctx_hit[NCTX];
      bit error_ctx_hit[NCTX];
      logic [6:0] st_event;
      bit [NCNT-1:0] cnt_event;
      int cnt_add[NCNT];
      bit irq_next;
      bit complete;
      int bctx;
      int btone;
      int bgen;
      int wc;
      bit tone_end;
      bit write_end;
      bit err;
      bit is_n0;
      bit is_llr;
      bit cnt_clear;
      logic [31:0] exp_data;
      logic [31:0] pre_rdata;
      qrd_tone_t exp_tone;

      trace_stimulus();

      // Read data as it stands before this edge
      pre_rdata = apb_expect_read(m_req_addr);

      // Device state against the model
      for (int c = 0; c < NCTX; c++) begin
        chk(chst_state[c] == model_state(c), $sformatf(
            "ctx %0d state %0d, model %0d", c, chst_state[c], model_state(c)));
        chk(chst_gen[c] == m_gen[c], $sformatf("ctx %0d generation", c));
        chk(chst_fail_valid[c] == m_fail[c], $sformatf("ctx %0d failed flag", c));
        if (m_fail[c]) chk(chst_fail_gen[c] == m_fail_gen[c], $sformatf("ctx %0d failed gen", c));
        chk(chin_pending[c] == ((m_st == M_PEND && m_ctx == c) || (m_ev_decide && m_ev_ctx == c)),
            $sformatf("ctx %0d pending flag", c));
        chk(regs_mode_shadow[c] === words_to_mode(m_sh[c]), $sformatf("ctx %0d shadow mode", c));
        chk(regs_mode_active[c] === words_to_mode(m_act[c]), $sformatf("ctx %0d active mode", c));
        chk(regs_arm[c] == m_arm[c], $sformatf("ctx %0d ARM", c));
        chk(regs_arm_gen[c] == m_arm_gen[c], $sformatf("ctx %0d ARM_GEN", c));
      end
      chk(regs_hold_limit == m_hold, "hold limit output");
      chk(irq == m_irq_exp, "irq");
      if (m_st == M_PEND || m_st == M_FAIL) begin
        chk(!chan_tready, "chan_tready high while a write is pending or failing");
      end
      if (NSS_MAX == 4 && m_st != M_PEND && m_st != M_FAIL) begin
        chk(chan_tready, "bubble on the channel stream");
      end

      // Events of this cycle
      beat         = chan_tvalid && chan_tready;
      cnt_clear    = 0;
      exp_commit   = 0;
      decide       = 0;
      m_st_start   = m_st;
      m_ctx_start  = m_ctx;
      exp_err      = 0;
      exp_err_chan = 0;
      exp_err_mode = 0;
      err_ctx      = 0;
      err_gen      = 0;
      pend_new     = 0;
      st_event     = '0;
      cnt_event    = '0;
      for (int n = 0; n < NCNT; n++) cnt_add[n] = 1;
      for (int c = 0; c < NCTX; c++) begin
        commit_ctx_hit[c] = 0;
        error_ctx_hit[c]  = 0;
      end
      irq_next = |(m_status & m_irq_en);

      // A register write taking effect at the end of this cycle
      busy = (m_apb == A_DECODE && m_req_write) ||
          (m_apb == A_N0_WAIT && m_acc_cycle + 1 == N0_WAIT) ||
          (m_apb == A_LLR_WAIT && m_acc_cycle + 1 == LLR_WAIT);
      chk(regs_chin_busy == busy, "register write flag to the channel input");
      check_next = (m_st == M_PEND) && !busy && !(m_ev_commit || m_ev_err_chan || m_ev_err_mode);

      // A first beat with the wrong tlast fails the write after its commit,
      // and a first beat not at tone 0 that cuts an open write fails a cycle
      // after that write's error
      if (m_st == M_FAIL) begin
        exp_err = 1;
        exp_err_chan = 1;
        err_ctx = m_ctx;
        err_gen = m_wgen;
        m_st = M_DROP;
      end

      // Commit decision, one cycle ahead of the commit
      if (m_st == M_PEND && m_check_valid && !busy && vin_chin_idle[m_ctx] && tones_of(
              m_ctx
          ) == 0) begin
        mwords_t sel;
        bit first_done;
        sel = (m_arm[m_ctx] && m_arm_gen[m_ctx] == 2'(m_wgen)) ? m_sh[m_ctx] : m_act[m_ctx];
        first_done = (NSS_MAX == 1) && (sel.store[27:16] == 12'd1);
        err_ctx = m_ctx;
        err_gen = m_wgen;
        decide = 1;
        m_sel_q = sel;
        if (!mode_valid(sel, m_ctx)) begin
          exp_err = 1;
          exp_err_mode = 1;
        end else begin
          exp_commit = 1;
        end
        if (exp_err) begin
          m_st = M_DROP;
        end else begin
          m_base  = int'(sel.store[10:0]);
          m_len   = int'(sel.store[27:16]);
          m_nss   = sel.mode[2:0];
          m_mods  = {sel.mode[18:16], sel.mode[14:12], sel.mode[10:8], sel.mode[6:4]};
          m_sigma = sel.sigma;
          m_nrx   = sel.nrx[NRX_W-1:0];
          if (m_first_last != first_done) begin
            // the first beat's tlast fails the write in the next cycle
            m_exp_tone = 0;
            m_exp_beat = 0;
          end else if (NSS_MAX == 1) begin
            push_tone(0);
            m_exp_tone = 1;
            m_exp_beat = 0;
          end else begin
            m_exp_tone = 0;
            m_exp_beat = 1;
          end
          if (m_first_last != first_done) m_st = M_FAIL;
          else m_st = first_done ? M_IDLE : M_STREAM;
        end
      end

      // Beat framing
      if (beat) begin
        bctx  = int'(chan_tuser[1:0]);
        btone = int'(chan_tuser[12:2]);
        bgen  = int'(chan_tuser[14:13]);
        case (m_st)
          M_IDLE: pend_new = 1;
          M_PEND: chk(0, "beat accepted while pending");
          M_STREAM: begin
            if (bctx != m_ctx || bgen != m_wgen) begin
              exp_err = 1;
              exp_err_chan = 1;
              err_ctx = m_ctx;
              err_gen = m_wgen;
              pend_new = 1;
            end else begin
              tone_end  = (m_exp_beat == NSS_MAX - 1);
              write_end = tone_end && (m_exp_tone == m_len - 1);
              if (btone != m_exp_tone || chan_tlast != write_end) begin
                exp_err = 1;
                exp_err_chan = 1;
                err_ctx = m_ctx;
                err_gen = m_wgen;
                m_st = M_DROP;
              end else begin
                m_cols[m_exp_beat] = chan_tdata;
                if (tone_end) begin
                  push_tone(m_exp_tone);
                  m_exp_tone++;
                  m_exp_beat = 0;
                end else begin
                  m_exp_beat++;
                end
                if (write_end) m_st = M_IDLE;
              end
            end
          end
          default: begin
            if (bctx != m_ctx || bgen != m_wgen) pend_new = 1;
            else if (chan_tlast) m_st = M_IDLE;
          end
        endcase
        if (pend_new && btone != 0) begin
          // a first beat not at tone 0 fails at the beat, without a commit
          if (!exp_err) begin
            exp_err = 1;
            exp_err_chan = 1;
            err_ctx = bctx;
            err_gen = bgen;
            m_st = M_DROP;
          end else begin
            m_st = M_FAIL;
          end
          m_ctx  = bctx;
          m_wgen = bgen;
        end else if (pend_new) begin
          m_st = M_PEND;
          m_ctx = bctx;
          m_wgen = bgen;
          m_first_last = chan_tlast;
          m_cols[0] = chan_tdata;
        end
      end

      // Events decided in the previous cycle are on the outputs in this one
      chk(chin_commit_valid == m_ev_commit, $sformatf(
          "commit %0d, expected %0d", chin_commit_valid, m_ev_commit));
      chk(chin_error_valid == (m_ev_err_chan || m_ev_err_mode), $sformatf(
          "error %0d, expected %0d", chin_error_valid, m_ev_err_chan || m_ev_err_mode));
      chk(chin_regs_err_chan == m_ev_err_chan, "CHAN error event");
      chk(chin_regs_err_mode == m_ev_err_mode, "MODE error event");
      if (m_ev_commit && chin_commit_valid) begin
        chk(int'(chin_commit_ctx) == m_ev_ctx && int'(chin_commit_gen) == m_ev_gen,
            "commit context or generation");
      end
      if ((m_ev_err_chan || m_ev_err_mode) && chin_error_valid) begin
        chk(int'(chin_error_ctx) == m_ev_ctx && int'(chin_error_gen) == m_ev_gen,
            "error context or generation");
      end
      if (m_ev_commit) begin
        commit_ctx_hit[m_ev_ctx] = 1;
        m_cst[m_ev_ctx] = CTX_WRITE;
        m_gen[m_ev_ctx] = 2'(m_ev_gen);
        m_fail[m_ev_ctx] = 0;
        // the mode checked a cycle ahead is the mode copied
        if (m_arm[m_ev_ctx] && m_arm_gen[m_ev_ctx] == 2'(m_ev_gen)) begin
          chk(m_sh[m_ev_ctx] == m_sel_q, "shadow changed between the check and the copy");
          m_act[m_ev_ctx] = m_sh[m_ev_ctx];
        end else begin
          chk(m_act[m_ev_ctx] == m_sel_q, "mode changed between the check and the commit");
        end
        last_commit_cyc = cyc;
        commit_count++;
      end
      if (m_ev_err_chan || m_ev_err_mode) begin
        error_ctx_hit[m_ev_ctx] = 1;
        if (!commit_ctx_hit[m_ev_ctx]) begin
          m_cst[m_ev_ctx] = CTX_EMPTY;
          m_fail[m_ev_ctx] = 1;
          m_fail_gen[m_ev_ctx] = 2'(m_ev_gen);
        end
        st_event[ST_CHAN] = m_ev_err_chan;
        st_event[ST_MODE] = m_ev_err_mode;
        cnt_event[C_CHAN] = m_ev_err_chan;
        cnt_event[C_MODE] = m_ev_err_mode;
        last_error_cyc = cyc;
        error_count++;
      end

      // An ARM that is no longer one or two generations ahead is dropped
      if (m_ev_commit || m_ev_err_chan || m_ev_err_mode) begin
        logic [1:0] ahead;
        ahead = m_arm_gen[m_ev_ctx] - 2'(m_ev_gen);
        if (m_arm[m_ev_ctx] && ahead != 2'd1 && ahead != 2'd2) begin
          m_arm[m_ev_ctx] = 0;
          m_arm_gen[m_ev_ctx] = '0;
        end
        m_last_valid[m_ev_ctx] = 1;
        m_last_gen[m_ev_ctx]   = 2'(m_ev_gen);
      end

      // Register this cycle's decisions for the next
      for (int c = 0; c < NCTX; c++) begin
        m_pend_prev[c] = (m_st_start == M_PEND && m_ctx_start == c) || (m_ev_decide && m_ev_ctx == c);
      end
      m_check_valid = check_next;
      m_ev_decide   = decide;
      m_ev_commit   = exp_commit;
      m_ev_err_chan = exp_err_chan;
      m_ev_err_mode = exp_err_mode;
      m_ev_ctx      = err_ctx;
      m_ev_gen      = err_gen;

      // Tone issue
      if (chin_qrd_valid) begin
        if (m_exp_tones.size() == 0) begin
          chk(0, "tone issued that no write completed");
        end else begin
          longint due;
          exp_tone = m_exp_tones.pop_front();
          // Two cycles after its last beat, or the commit's decision for a
          // one-stream tone 0, and four after the tone before it
          due = m_exp_cyc.pop_front() + 2;
          if (fire_count > 0 && last_fire_cyc + 4 > due) due = last_fire_cyc + 4;
          chk(cyc == due, $sformatf("tone issued in cycle %0d, expected %0d", cyc, due));
          chk(chin_qrd_tone === exp_tone, $sformatf(
              "issued tone ctx %0d addr %0d differs from the expected ctx %0d addr %0d",
              chin_qrd_tone.ctx,
              chin_qrd_tone.addr,
              exp_tone.ctx,
              exp_tone.addr
              ));
          m_qcnt[int'(chin_qrd_tone.ctx)]++;
        end
        if (fire_count > 0 && int'(cyc - last_fire_cyc) < min_fire_gap) begin
          min_fire_gap = int'(cyc - last_fire_cyc);
        end
        if (fire_count == 0) first_fire_cyc = cyc;
        chk(fire_count == 0 || cyc - last_fire_cyc >= 4, "two tones within four cycles");
        last_fire_cyc = cyc;
        fire_count++;
      end

      // Store writes and completion
      complete = 0;
      if (qrd_chst_wr_valid) begin
        wc = int'(qrd_chst_wr_ctx);
        m_qcnt[wc]--;
        if (qrd_chst_wr_last && m_cst[wc] == CTX_WRITE && !commit_ctx_hit[wc]
            && !error_ctx_hit[wc]) begin
          m_cst[wc] = CTX_READY;
          complete  = 1;
        end
      end
      cnt_event[C_WRITES] = complete;

      // Hold expiry
      if (vin_chst_fail_valid) begin
        wc = int'(vin_chst_fail_ctx);
        if (!commit_ctx_hit[wc] && !error_ctx_hit[wc] && !m_hit_prev[wc]) begin
          m_fail[wc] = 1;
          m_fail_gen[wc] = vin_chst_fail_gen;
        end
      end
      for (int c = 0; c < NCTX; c++) m_hit_prev[c] = commit_ctx_hit[c] || error_ctx_hit[c];

      // Vector path events
      if (vin_regs_accept) begin
        cnt_event[C_VECTORS] = 1;
        case (vin_regs_accept_status)
          ST_NOCHAN: begin
            cnt_event[C_NOCHAN] = 1;
            st_event[0] = 1;
          end
          ST_STALE: begin
            cnt_event[C_STALE] = 1;
            st_event[1] = 1;
          end
          ST_RANGE: begin
            cnt_event[C_RANGE] = 1;
            st_event[2] = 1;
          end
          ST_HOLD: begin
            cnt_event[C_HOLD] = 1;
            st_event[3] = 1;
          end
          ST_PRIOR: begin
            cnt_event[C_PRIOR] = 1;
            st_event[ST_PRIOR_BIT] = 1;
          end
          default: ;
        endcase
      end
      cnt_event[C_RECORDS] = out_regs_sent;
      cnt_event[C_SAT] = llr_regs_valid;
      cnt_event[C_CLIP] = llr_regs_valid;
      cnt_add[C_SAT] = int'(llr_regs_sat_count);
      cnt_add[C_CLIP] = int'(llr_regs_clip_count);

      // APB request, decode and response, against the values before this edge
      m_acc_cycle++;
      case (m_apb)
        A_IDLE: begin
          chk(!apb_pready, "PREADY outside a response");
          if (apb_psel && apb_penable) begin
            m_apb       = A_DECODE;
            m_acc_cycle = 1;
            m_req_write = apb_pwrite;
            m_req_addr  = apb_paddr;
            m_req_wdata = apb_pwdata;
            m_req_strb  = apb_pstrb;
          end
        end
        A_DECODE: begin
          chk(!apb_pready, "PREADY in the decode cycle");
          err = apb_expect_err(m_req_addr, m_req_write, m_req_wdata, m_req_strb);
          is_n0 = m_req_write && !err && m_req_addr >= 12'h100 && m_req_addr < 12'h200
              && m_req_addr[5:2] == O_N0;
          is_llr = m_req_write && !err && m_req_addr >= 12'h100 && m_req_addr < 12'h200
              && m_req_addr[5:2] == O_LLR;
          m_resp_err = err;
          m_resp_rdata = m_req_write ? '0 : pre_rdata;
          last_xfer_cyc = cyc;
          m_apb = is_n0 ? A_N0_WAIT : is_llr ? A_LLR_WAIT : A_RESPOND;

          if (is_n0) begin
            m_req_n0 = merge(m_sh[int'(m_req_addr[7:6])].n0, m_req_wdata, m_req_strb);
          end else if (is_llr) begin
            m_req_llr = merge(m_sh[int'(m_req_addr[7:6])].llr, m_req_wdata, m_req_strb);
          end else if (m_req_write && !err) begin
            if (m_req_addr < 12'h100) begin
              case (m_req_addr[7:2])
                6'h03:   cnt_clear = m_req_wdata[0] && m_req_strb[0];
                6'h04:   m_status = m_status & ~7'(merge('0, m_req_wdata, m_req_strb));
                6'h05:   m_irq_en = 7'(merge(32'(m_irq_en), m_req_wdata, m_req_strb));
                6'h06:   m_hold = 24'(merge(32'(m_hold), m_req_wdata, m_req_strb));
                default: ;
              endcase
            end else begin
              wc = int'(m_req_addr[7:6]);
              case (m_req_addr[5:2])
                O_MODE: m_sh[wc].mode = merge(m_sh[wc].mode, m_req_wdata, m_req_strb) & MASK_MODE;
                O_LABEL0: m_sh[wc].label0 = merge(m_sh[wc].label0, m_req_wdata, m_req_strb);
                O_LABEL1:
                m_sh[wc].label1 = merge(m_sh[wc].label1, m_req_wdata, m_req_strb) & MASK_LABEL1;
                O_STORE:
                m_sh[wc].store = merge(m_sh[wc].store, m_req_wdata, m_req_strb) & MASK_STORE;
                O_NRX: m_sh[wc].nrx = merge(m_sh[wc].nrx, m_req_wdata, m_req_strb) & MASK_NRX;
                O_ARM: begin
                  exp_data = merge({26'd0, m_arm_gen[wc], 3'd0, m_arm[wc]}, m_req_wdata,
                                   m_req_strb) & MASK_ARM;
                  m_arm[wc] = exp_data[0];
                  m_arm_gen[wc] = exp_data[5:4];
                end
                default: ;
              endcase
            end
          end
        end
        A_N0_WAIT: begin
          chk(!apb_pready, "PREADY during the N0 derivation");
          if (m_acc_cycle == N0_WAIT) begin
            wc = int'(m_req_addr[7:6]);
            m_sh[wc] = with_n0(m_sh[wc], m_req_n0);
            last_xfer_cyc = cyc;
            m_apb = A_RESPOND;
          end
        end
        A_LLR_WAIT: begin
          chk(!apb_pready, "PREADY during the gain derivation");
          if (m_acc_cycle == LLR_WAIT) begin
            wc = int'(m_req_addr[7:6]);
            m_sh[wc] = with_llr(m_sh[wc], m_req_llr);
            last_xfer_cyc = cyc;
            m_apb = A_RESPOND;
          end
        end
        default: begin
          chk(apb_pready, $sformatf("PREADY low in cycle %0d of the access", m_acc_cycle));
          chk(apb_pslverr == m_resp_err, $sformatf(
              "PSLVERR %0d at 0x%03h, expected %0d", apb_pslverr, m_req_addr, m_resp_err));
          if (!m_req_write) begin
            chk(apb_prdata == m_resp_rdata, $sformatf(
                "read 0x%03h gave 0x%08h, expected 0x%08h", m_req_addr, apb_prdata, m_resp_rdata));
          end
          last_ready_cyc = cyc;
          m_apb = A_IDLE;
        end
      endcase

      // Status, then counters from the events of the previous cycle
      m_status = m_status | st_event;
      if (m_cnt_clear_q) begin
        for (int n = 0; n < NCNT; n++) m_cnt[n] = '0;
        for (int c = 0; c < NCTX; c++) m_cnt_ctx[c] = '0;
      end else begin
        for (int n = 0; n < NCNT; n++) begin
          if (m_cnt_event_q[n]) m_cnt[n] = m_cnt[n] + 32'(m_cnt_add_q[n]);
        end
        for (int c = 0; c < NCTX; c++) begin
          if (m_cnt_ctx_event_q[c]) m_cnt_ctx[c] = m_cnt_ctx[c] + 1;
        end
      end
      m_cnt_event_q = cnt_event;
      m_cnt_add_q   = cnt_add;
      m_cnt_clear_q = cnt_clear;
      for (int c = 0; c < NCTX; c++) begin
        m_cnt_ctx_event_q[c] = vin_regs_accept && (int'(vin_regs_accept_ctx) == c);
      end
      m_irq_exp = irq_next;
    end
  end

  // ---------------------------------------------------------------------------
  // APB host
  // ---------------------------------------------------------------------------
  logic [31:0] apb_last_rdata;
  bit apb_last_err;
  int apb_last_wait;

  task automatic apb_setup(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? strb : 4'h0;
  endtask

  task automatic apb_access();
    @(negedge clk);
    apb_penable   = 1'b1;
    apb_last_wait = 0;
    forever begin
      @(posedge clk);
      if (apb_pready) break;
      apb_last_wait++;
    end
    apb_last_rdata = apb_prdata;
    apb_last_err   = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb = 4'hF);
    apb_setup(1'b1, addr, wdata, strb);
    apb_access();
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    apb_setup(1'b0, addr, '0, 4'h0);
    apb_access();
    rdata = apb_last_rdata;
  endtask

  task automatic apb_read_expect(logic [11:0] addr, logic [31:0] exp_data, string what);
    logic [31:0] data;
    apb_read(addr, data);
    chk(data == exp_data, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, exp_data));
  endtask

  // ---------------------------------------------------------------------------
  // Case-seeded random streams
  // ---------------------------------------------------------------------------
  // Every random choice is drawn here (splitmix64) from +chan_seed alone, so
  // a case seed repeats its run under any simulator seed. Each stream is drawn
  // by one process only, so the order in which processes wake at an edge
  // cannot move a number from one stream to another. The channel source and
  // the vector-path activity act a quarter period after the falling edge, so
  // the number of draws does not depend on that order either (below).
  localparam int RNG_CASE = 0;
  localparam int RNG_PAYLOAD = 1;
  localparam int RNG_VECTOR = 2;
  localparam int RNG_SOURCE = 3;
  localparam int RNG_STREAMS = 4;

  longint unsigned rng_state[RNG_STREAMS];

  function automatic void rng_seed(int seed);
    for (int s = 0; s < RNG_STREAMS; s++) rng_state[s] = {32'(seed), 32'(s)};
  endfunction

  function automatic longint unsigned rng_next(int s);
    longint unsigned z;
    rng_state[s] = rng_state[s] + 64'h9E37_79B9_7F4A_7C15;
    z = rng_state[s];
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Inclusive range, either bound first
  function automatic int rng_range(int s, int bound_a, int bound_b);
    longint lo = longint'(bound_a);
    longint hi = longint'(bound_b);
    longint unsigned span;
    if (hi < lo) begin
      lo = longint'(bound_b);
      hi = longint'(bound_a);
    end
    span = 64'(hi - lo + 1);
    return int'(lo + longint'(rng_next(s) % span));
  endfunction

  // ---------------------------------------------------------------------------
  // Channel source
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [CHAN_DATA_W-1:0] data;
    int ctx;
    int tone;
    int gen;
    bit last;
  } beat_t;

  beat_t beat_q[$];
  bit beat_taken;
  bit src_hold;
  bit rnd_active;
  int idle_hold[NCTX];

  // The sequence pushes beats and sets rnd_active and src_hold at the falling
  // edge. The two processes below wait a quarter period after that edge
  // before they read them, because a simulator may otherwise wake them before
  // or after the sequence, and the beats offered and the draws taken would
  // then differ between simulators for one case seed.
  localparam realtime SOURCE_DELAY = 0.5;

  // Random vector-path activity: idle gaps and hold expiries
  always @(negedge clk) begin
    #SOURCE_DELAY;
    if (rnd_active) begin
      for (int c = 0; c < NCTX; c++) begin
        if (idle_hold[c] > 0) begin
          idle_hold[c]--;
          vin_chin_idle[c] = 1'b0;
        end else begin
          vin_chin_idle[c] = 1'b1;
          if (rng_range(RNG_VECTOR, 0, 47) == 0) idle_hold[c] = rng_range(RNG_VECTOR, 1, 24);
        end
      end
      vin_chst_fail_valid = (rng_range(RNG_VECTOR, 0, 149) == 0);
      vin_chst_fail_ctx   = 2'(rng_range(RNG_VECTOR, 0, 3));
      vin_chst_fail_gen   = 2'(rng_range(RNG_VECTOR, 0, 3));
    end
  end

  // Every lane carries random data, whatever the NRX of the write, so a lane
  // that the channel input dropped or masked would show in the tone
  function automatic logic [CHAN_DATA_W-1:0] beat_data(int seed, int tone, int col);
    logic [CHAN_DATA_W-1:0] d;
    for (int r = 0; r < NRX_MAX; r++) begin
      d[32*r+:16]    = 16'(seed * 977 + tone * 31 + col * 7 + r * 3) ^ 16'(rng_next(RNG_PAYLOAD));
      d[32*r+16+:16] = 16'(rng_next(RNG_PAYLOAD));
    end
    return d;
  endfunction

  function automatic void push_beat(int c, int g, int tone, int col, bit last, int seed);
    beat_t b;
    b.ctx  = c;
    b.gen  = g;
    b.tone = tone;
    b.last = last;
    b.data = beat_data(seed, tone, col);
    beat_q.push_back(b);
  endfunction

  function automatic void push_write(int c, int g, int ntones, int seed);
    for (int t = 0; t < ntones; t++) begin
      for (int j = 0; j < NSS_MAX; j++) begin
        push_beat(c, g, t, j, (t == ntones - 1) && (j == NSS_MAX - 1), seed);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (chan_tvalid && chan_tready) beat_taken = 1;
  end

  always @(negedge clk) begin
    beat_t b;
    #SOURCE_DELAY;
    if (!chan_tvalid || beat_taken) begin
      if (beat_q.size() > 0 && !src_hold && !(rnd_active && rng_range(RNG_SOURCE, 0, 7) == 0)) begin
        b = beat_q.pop_front();
        chan_tvalid = 1'b1;
        chan_tdata = b.data;
        chan_tlast = b.last;
        chan_tuser = {2'(b.gen), 11'(b.tone), 2'(b.ctx)};
      end else begin
        chan_tvalid = 1'b0;
      end
    end
    beat_taken = 0;
  end

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------
  task automatic wait_quiet(int limit = 40000);
    int n = 0;
    while ((beat_q.size() > 0 || chan_tvalid || m_st == M_PEND || m_st == M_FAIL || m_exp_tones.size() > 0
            || m_qcnt[0] != 0 || m_qcnt[1] != 0 || m_qcnt[2] != 0 || m_qcnt[3] != 0)
           && n < limit) begin
      @(negedge clk);
      n++;
    end
    chk(n < limit, "channel path did not settle");
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_pending(int limit = 2000);
    int n = 0;
    while (m_st != M_PEND && n < limit) begin
      @(negedge clk);
      n++;
    end
    chk(n < limit, "no write became pending");
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Store readback
  // ---------------------------------------------------------------------------
  task automatic check_store(int base, int len, string what);
    for (int a = base; a < base + len; a++) begin
      @(negedge clk);
      vin_chst_rd_en   = 1'b1;
      vin_chst_rd_addr = ADDR_W'(a);
      @(negedge clk);
      vin_chst_rd_en = 1'b0;
      repeat (RAM_RD_LAT - 1) @(negedge clk);
      if (m_store.exists(a)) begin
        chk(chst_vin_rd_entry === entry_t'(ENTRY_W'(m_store[a])), $sformatf(
            "%s: store entry %0d", what, a));
      end else begin
        chk(0, $sformatf("%s: no expectation for store entry %0d", what, a));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Programming helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] mode_word(int nss, int mod, int k, int m);
    /* verilator no_inline_task */
    logic [31:0] w = '0;
    w[2:0] = 3'(nss);
    for (int n = 0; n < 4; n++) w[4*n+4+:3] = 3'(mod);
    w[24:20] = 5'(k);
    w[28:25] = 4'(m);
    return w;
  endfunction

  function automatic logic [31:0] store_word(int base, int len);
    /* verilator no_inline_task */
    return {4'd0, 12'(len), 5'd0, 11'(base)};
  endfunction

  task automatic prog_ctx(int c, logic [31:0] mode, int base, int len, int gen);
    apb_write(ctx_addr(c, O_MODE), mode);
    apb_write(ctx_addr(c, O_STORE), store_word(base, len));
    apb_write(ctx_addr(c, O_ARM), {26'd0, 2'(gen), 4'b0001});
  endtask

  task automatic expect_state(int c, ctx_state_e st, int gen, bit failed, int fail_gen,
                              string what);
    logic [31:0] data;
    apb_read(ctx_addr(c, O_STATE), data);
    chk(data[1:0] == 2'(st), $sformatf("%s: ctx %0d state %0d, expected %0d", what, c, data[1:0], st
        ));
    chk(data[5:4] == 2'(gen), $sformatf("%s: ctx %0d generation", what, c));
    chk(data[6] == failed, $sformatf("%s: ctx %0d failed flag", what, c));
    if (failed) chk(data[9:8] == 2'(fail_gen), $sformatf("%s: ctx %0d failed gen", what, c));
  endtask

  // Default per-context ranges keep the contexts apart
  function automatic int ctx_base(int c);
    return c * (TONES / 4);
  endfunction

  localparam int WLEN = (TONES / 4 < 16) ? TONES / 4 : 16;

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic t_reset_values();
    logic [31:0] data;
    test_name = "reset values";
    apb_read_expect(A_ID, ID_VALUE, "ID");
    apb_read_expect(A_BUILD, BUILD_VALUE, "BUILD");
    apb_read_expect(A_LATENCY, 32'(LATENCY), "LATENCY");
    apb_read_expect(A_STATUS, '0, "STATUS");
    apb_read_expect(A_IRQ_ENABLE, '0, "IRQ_ENABLE");
    apb_read_expect(A_HOLD_LIMIT, '0, "HOLD_LIMIT");
    for (int n = 0; n < NCNT; n++) apb_read_expect(A_CNT0 + 12'(4 * n), '0, "counter");
    for (int c = 0; c < NCTX; c++) begin
      apb_read_expect(ctx_addr(c, O_MODE), RST_MODE, "MODE");
      apb_read_expect(ctx_addr(c, O_N0), RST_N0, "N0");
      apb_read_expect(ctx_addr(c, O_LLR), RST_LLR, "LLR");
      apb_read_expect(ctx_addr(c, O_LABEL0), RST_LABEL0, "LABEL0");
      apb_read_expect(ctx_addr(c, O_LABEL1), RST_LABEL1, "LABEL1");
      apb_read_expect(ctx_addr(c, O_STORE), RST_STORE, "STORE");
      apb_read_expect(ctx_addr(c, O_ARM), '0, "ARM");
      apb_read_expect(ctx_addr(c, O_STATE), '0, "STATE");
      apb_read_expect(ctx_addr(c, O_SIGMA), 32'd256, "SIGMA");
      apb_read_expect(ctx_addr(c, O_DERIVED), {7'd0, 17'd65536, 3'd0, 5'd4}, "N0_DERIVED");
      apb_read_expect(ctx_addr(c, O_ACTIVE_MODE), RST_MODE, "ACTIVE_MODE");
      apb_read_expect(ctx_addr(c, O_ACTIVE_N0), RST_N0, "ACTIVE_N0");
      apb_read_expect(ctx_addr(c, O_CNT_CTX), '0, "CNT_CTX");
      apb_read_expect(ctx_addr(c, O_NRX), 32'(NRX_MAX), "NRX");
      apb_read_expect(ctx_addr(c, O_ACTIVE_NRX), 32'(NRX_MAX), "ACTIVE_NRX");
      apb_read_expect(ctx_addr(c, O_PRIOR_GAIN), 32'h0000_1000, "PRIOR_GAIN");
    end
    chk(irq == 1'b0, "irq after reset");
    apb_read(A_ID, data);
  endtask

  task automatic t_access_rules();
    logic [31:0] data;
    test_name = "access rules";
    // Unmapped reads return 0 with PSLVERR
    begin
      logic [11:0] unmapped[8] = '{
          12'h01C,
          12'h050,
          12'h0FC,
          12'h17D,
          12'h1FE,
          12'h238,
          12'hFFC,
          12'h002
      };
      foreach (unmapped[i]) begin
        apb_read(unmapped[i], data);
        chk(apb_last_err && data == 0, $sformatf("unmapped read 0x%03h", unmapped[i]));
        apb_write(unmapped[i], 32'hFFFF_FFFF);
        chk(apb_last_err, $sformatf("unmapped write 0x%03h", unmapped[i]));
      end
    end
    // Writes to read-only registers
    begin
      logic [11:0] ro[10] = '{
          A_ID,
          A_BUILD,
          A_LATENCY,
          A_CNT0,
          12'h048,
          12'h04C,
          ctx_addr(1, O_STATE),
          ctx_addr(2, O_SIGMA),
          ctx_addr(3, O_CNT_CTX),
          ctx_addr(0, O_PRIOR_GAIN)
      };
      foreach (ro[i]) begin
        apb_write(ro[i], 32'h1234_5678);
        chk(apb_last_err, $sformatf("read-only write 0x%03h", ro[i]));
      end
      apb_write(ctx_addr(0, O_ACTIVE_MODE), 32'h0000_0002);
      chk(apb_last_err, "ACTIVE_MODE write");
      apb_write(ctx_addr(0, O_ACTIVE_N0), 32'h0000_1000);
      chk(apb_last_err, "ACTIVE_N0 write");
      apb_write(ctx_addr(0, O_DERIVED), 32'h0000_1000);
      chk(apb_last_err, "N0_DERIVED write");
      apb_read_expect(ctx_addr(0, O_ACTIVE_MODE), RST_MODE, "ACTIVE_MODE unchanged");
      apb_write(ctx_addr(1, O_ACTIVE_NRX), 32'h0000_0001);
      chk(apb_last_err, "ACTIVE_NRX write");
      apb_read_expect(ctx_addr(1, O_ACTIVE_NRX), 32'(NRX_MAX), "ACTIVE_NRX unchanged");
    end
    // CTRL reads as 0 and completes without error
    apb_read(A_CTRL, data);
    chk(!apb_last_err && data == 0, "CTRL read");
    // Byte strobes
    apb_write(ctx_addr(2, O_LABEL0), 32'hA1B2_C3D4, 4'b0101);
    apb_read_expect(ctx_addr(2, O_LABEL0), 32'h76B2_32D4, "LABEL0 strobes 0101");
    apb_write(ctx_addr(2, O_LABEL0), 32'hFFFF_FFFF, 4'b0000);
    apb_read_expect(ctx_addr(2, O_LABEL0), 32'h76B2_32D4, "LABEL0 no strobes");
    apb_write(ctx_addr(2, O_LLR), 32'hFFFF_FFFF, 4'b0010);
    apb_read_expect(ctx_addr(2, O_LLR), 32'h0000_7F10, "LLR strobe 0010");
    apb_write(ctx_addr(2, O_LLR), 32'hFFFF_FF23, 4'b0001);
    apb_read_expect(ctx_addr(2, O_LLR), 32'h0000_7F23, "LLR strobe 0001");
    apb_write(ctx_addr(2, O_MODE), 32'hFFFF_FFFF, 4'b1000);
    apb_read_expect(ctx_addr(2, O_MODE), 32'h1F10_0001, "MODE strobe 1000");
    apb_write(ctx_addr(2, O_MODE), RST_MODE);
    apb_write(ctx_addr(2, O_LABEL0), RST_LABEL0);
    apb_write(ctx_addr(2, O_LLR), RST_LLR);
    apb_write(ctx_addr(2, O_LABEL1), 32'hFFFF_FFFF);
    apb_read_expect(ctx_addr(2, O_LABEL1), 32'h0FFF_FFFF, "LABEL1 fields");
    apb_write(ctx_addr(2, O_LABEL1), RST_LABEL1);
    apb_write(A_HOLD_LIMIT, 32'hFFFF_FFFF);
    apb_read_expect(A_HOLD_LIMIT, 32'h00FF_FFFF, "HOLD_LIMIT field");
    apb_write(A_HOLD_LIMIT, 32'h0000_0000, 4'b0100);
    apb_read_expect(A_HOLD_LIMIT, 32'h0000_FFFF, "HOLD_LIMIT strobe");
    apb_write(A_HOLD_LIMIT, 32'h0);
    apb_write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_read_expect(A_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE field");
    apb_write(A_IRQ_ENABLE, 32'h0);
    apb_write(ctx_addr(3, O_ARM), 32'hFFFF_FFFF);
    apb_read_expect(ctx_addr(3, O_ARM), 32'h31, "ARM fields");
    apb_write(ctx_addr(3, O_ARM), 32'h0);
    apb_write(ctx_addr(3, O_STORE), 32'hFFFF_FFFF);
    apb_read_expect(ctx_addr(3, O_STORE), 32'h0FFF_07FF, "STORE fields");
    apb_write(ctx_addr(3, O_STORE), RST_STORE);
    // NRX takes four bits, whatever their value, and keeps them without strobe 0
    apb_write(ctx_addr(1, O_NRX), 32'hFFFF_FFFF);
    chk(!apb_last_err, "NRX write refused");
    apb_read_expect(ctx_addr(1, O_NRX), 32'h0000_000F, "NRX field");
    apb_write(ctx_addr(1, O_NRX), 32'h0000_0000, 4'b1110);
    apb_read_expect(ctx_addr(1, O_NRX), 32'h0000_000F, "NRX without strobe 0");
    apb_write(ctx_addr(1, O_NRX), 32'h0000_0000, 4'b0001);
    apb_read_expect(ctx_addr(1, O_NRX), 32'h0000_0000, "NRX strobe 0");
    apb_read_expect(ctx_addr(1, O_ACTIVE_NRX), 32'(NRX_MAX), "ACTIVE_NRX before a commit");
    apb_write(ctx_addr(1, O_NRX), 32'(NRX_MAX));
  endtask

  task automatic t_n0();
    logic [31:0] values[] = '{
        32'd16,
        32'd17,
        32'd31,
        32'd32,
        32'd255,
        32'd256,
        32'd1000,
        32'd65535,
        32'd65536,
        32'd123457,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'h8000_0001,
        32'hC000_0000,
        32'hFFFF_FFFE,
        32'hFFFF_FFFF
    };
    test_name = "N0 derivation";
    foreach (values[i]) begin
      mwords_t w;
      int c = i % NCTX;
      w = with_n0(reset_words(), values[i]);
      apb_write(ctx_addr(c, O_N0), values[i]);
      chk(!apb_last_err, $sformatf("N0 %0d refused", values[i]));
      chk(apb_last_wait == N0_WAIT, $sformatf(
          "N0 %0d held PREADY for %0d cycles", values[i], apb_last_wait));
      apb_read_expect(ctx_addr(c, O_N0), values[i], "N0");
      apb_read_expect(ctx_addr(c, O_SIGMA), 32'(w.sigma), $sformatf("SIGMA of %0d", values[i]));
      apb_read_expect(ctx_addr(c, O_DERIVED), {7'd0, w.inv, 3'd0, w.shift}, $sformatf(
                      "N0_DERIVED of %0d", values[i]));
    end
    // Spot values worked by hand
    apb_write(ctx_addr(0, O_N0), 32'd16);
    apb_read_expect(ctx_addr(0, O_SIGMA), 32'd64, "SIGMA of 16");
    apb_read_expect(ctx_addr(0, O_DERIVED), {7'd0, 17'd65536, 3'd0, 5'd0}, "N0_DERIVED of 16");
    apb_write(ctx_addr(0, O_N0), 32'd17);
    apb_read_expect(ctx_addr(0, O_SIGMA), 32'd65, "SIGMA of 17");
    apb_read_expect(ctx_addr(0, O_DERIVED), {7'd0, 17'd61680, 3'd0, 5'd0}, "N0_DERIVED of 17");
    apb_write(ctx_addr(0, O_N0), 32'h8000_0000);
    apb_read_expect(ctx_addr(0, O_SIGMA), 32'd741455, "SIGMA of 2^31");
    apb_read_expect(ctx_addr(0, O_DERIVED), {7'd0, 17'd65536, 3'd0, 5'd27}, "N0_DERIVED of 2^31");
    apb_write(ctx_addr(0, O_N0), 32'hFFFF_FFFF);
    apb_read_expect(ctx_addr(0, O_SIGMA), 32'd1048575, "SIGMA of 2^32-1");
    apb_read_expect(ctx_addr(0, O_DERIVED), {7'd0, 17'd32768, 3'd0, 5'd27}, "N0_DERIVED of 2^32-1");
    // Values below the floor
    apb_write(ctx_addr(1, O_N0), 32'd15);
    chk(apb_last_err && apb_last_wait == ACCESS_WAIT, "N0 15 not refused at once");
    apb_write(ctx_addr(1, O_N0), 32'd0);
    chk(apb_last_err && apb_last_wait == ACCESS_WAIT, "N0 0 not refused at once");
    // Strobes build the value from the shadow, here 0x0000_0100 with byte 0 set to 5
    apb_write(ctx_addr(1, O_N0), 32'd999);
    apb_write(ctx_addr(1, O_N0), 32'hFFFF_FF05, 4'b0001);
    chk(!apb_last_err, "N0 strobe write refused");
    apb_read_expect(ctx_addr(1, O_N0), 32'h0000_0305, "N0 strobe merge");
    apb_write(ctx_addr(1, O_N0), 32'h0000_0000, 4'b0010);
    chk(apb_last_err, "N0 strobe write below 16 not refused");
    apb_read_expect(ctx_addr(1, O_N0), 32'h0000_0305, "N0 unchanged after refusal");
    for (int c = 0; c < NCTX; c++) apb_write(ctx_addr(c, O_N0), RST_N0);
  endtask

  // The gain follows every N0 and LLR write, whatever the strobes of an LLR
  // write, and saturates for a zero scale
  task automatic t_gain();
    logic [31:0] n0_values [] = '{32'd16, 32'd256, 32'd1000, 32'd123457, 32'hFFFF_FFFF};
    logic [31:0] llr_values[] = '{32'h0000_7F10, 32'h0000_0001, 32'h0001_40FF, 32'h0000_0000};
    test_name = "prior gain";
    foreach (n0_values[i]) begin
      int c = i % NCTX;
      apb_write(ctx_addr(c, O_N0), n0_values[i]);
      chk(!apb_last_err && apb_last_wait == N0_WAIT, $sformatf(
          "N0 %0d: error %0d, %0d waits", n0_values[i], apb_last_err, apb_last_wait));
      apb_read_expect(ctx_addr(c, O_PRIOR_GAIN), 32'(m_sh[c].gain), "PRIOR_GAIN after N0");
      foreach (llr_values[j]) begin
        apb_write(ctx_addr(c, O_LLR), llr_values[j]);
        chk(!apb_last_err && apb_last_wait == LLR_WAIT, $sformatf(
            "LLR 0x%08h: error %0d, %0d waits", llr_values[j], apb_last_err, apb_last_wait));
        apb_read_expect(ctx_addr(c, O_LLR), llr_values[j] & MASK_LLR, "LLR with EXT");
        apb_read_expect(ctx_addr(c, O_PRIOR_GAIN), 32'(ref_gain(m_sh[c].inv, llr_values[j][7:0])),
                        "PRIOR_GAIN after LLR");
      end
    end
    apb_write(ctx_addr(1, O_LLR), 32'hFFFF_FF30, 4'b0001);
    chk(apb_last_wait == LLR_WAIT, "LLR with one strobe");
    apb_write(ctx_addr(1, O_LLR), 32'hFFFF_FFFF, 4'b0000);
    chk(apb_last_wait == LLR_WAIT, "LLR without strobes");
    apb_read_expect(ctx_addr(1, O_LLR), 32'h0000_0030, "LLR strobe merge");
    apb_write(ctx_addr(1, O_PRIOR_GAIN), 32'h0);
    chk(apb_last_err && apb_last_wait == ACCESS_WAIT, "PRIOR_GAIN write not refused");
    for (int c = 0; c < NCTX; c++) begin
      apb_write(ctx_addr(c, O_N0), RST_N0);
      apb_write(ctx_addr(c, O_LLR), RST_LLR);
      apb_read_expect(ctx_addr(c, O_PRIOR_GAIN), 32'h0000_1000, "PRIOR_GAIN restored");
    end
  endtask

  task automatic t_basic();
    test_name = "basic write";
    apb_write(ctx_addr(0, O_N0), 32'd5000);
    prog_ctx(0, mode_word(NSS_MAX, 2, K_MAX, 0), ctx_base(0), WLEN, 1);
    push_write(0, 1, WLEN, 11);
    wait_quiet();
    expect_state(0, CTX_READY, 1, 0, 0, "after write");
    apb_read_expect(ctx_addr(0, O_ACTIVE_MODE), mode_word(NSS_MAX, 2, K_MAX, 0), "ACTIVE_MODE");
    apb_read_expect(ctx_addr(0, O_ACTIVE_N0), 32'd5000, "ACTIVE_N0");
    apb_read_expect(ctx_addr(0, O_ARM), 32'h0, "ARM cleared at commit");
    apb_read_expect(A_CNT0 + 12'h8, 32'd1, "CNT_WRITES");
    check_store(ctx_base(0), WLEN, "basic");

    // Context 1 alongside, one-tone-shorter write
    prog_ctx(1, mode_word(1, 0, 1, 1), ctx_base(1), WLEN, 2);
    push_write(1, 2, WLEN, 12);
    wait_quiet();
    expect_state(1, CTX_READY, 2, 0, 0, "ctx 1 after write");
    check_store(ctx_base(1), WLEN, "ctx 1");
  endtask

  task automatic t_arm_gen();
    test_name = "ARM generation";
    // ARM_GEN 3, write of generation 2 leaves ARM and the active mode
    apb_write(ctx_addr(0, O_MODE), mode_word(1, 1, 2, 0));
    apb_write(ctx_addr(0, O_ARM), 32'h31);
    push_write(0, 2, WLEN, 21);
    wait_quiet();
    expect_state(0, CTX_READY, 2, 0, 0, "unarmed generation");
    apb_read_expect(ctx_addr(0, O_ARM), 32'h31, "ARM kept");
    apb_read_expect(ctx_addr(0, O_ACTIVE_MODE), mode_word(NSS_MAX, 2, K_MAX, 0), "active kept");
    // Generation 3 takes the mode
    push_write(0, 3, WLEN, 22);
    wait_quiet();
    apb_read_expect(ctx_addr(0, O_ARM), 32'h0, "ARM cleared");
    apb_read_expect(ctx_addr(0, O_ACTIVE_MODE), mode_word(1, 1, 2, 0), "active taken");
    check_store(ctx_base(0), WLEN, "armed");
  endtask

  task automatic t_arm_rule();
    test_name = "ARM generation rule";
    // The generation just committed and the one before it are late
    apb_write(ctx_addr(0, O_ARM), 32'h31);
    chk(apb_last_err, "ARM for the committed generation accepted");
    apb_write(ctx_addr(0, O_ARM), 32'h21);
    chk(apb_last_err, "ARM for the generation before accepted");
    apb_read_expect(ctx_addr(0, O_ARM), 32'h0, "ARM after refusals");

    // Two ahead is taken, a clear always, and nothing without strobe 0
    apb_write(ctx_addr(0, O_ARM), 32'h11);
    chk(!apb_last_err, "ARM two generations ahead refused");
    apb_write(ctx_addr(0, O_ARM), 32'h30);
    chk(!apb_last_err, "ARM clear refused");
    apb_read_expect(ctx_addr(0, O_ARM), 32'h30, "ARM clear as written");
    apb_write(ctx_addr(0, O_ARM), 32'h31, 4'b1110);
    chk(!apb_last_err, "ARM write without its strobe refused");
    apb_read_expect(ctx_addr(0, O_ARM), 32'h30, "ARM write without its strobe");

    // ARM for the pending write is taken by its commit
    apb_write(ctx_addr(0, O_MODE), mode_word(1, 2, 2, 1));
    @(negedge clk);
    vin_chin_idle[0] = 1'b0;
    push_write(0, 0, WLEN, 23);
    wait_pending();
    apb_write(ctx_addr(0, O_ARM), 32'h01);
    chk(!apb_last_err, "ARM for the pending write refused");
    vin_chin_idle[0] = 1'b1;
    wait_quiet();
    apb_read_expect(ctx_addr(0, O_ARM), 32'h0, "ARM taken by the pending write");
    apb_read_expect(ctx_addr(0, O_ACTIVE_MODE), mode_word(1, 2, 2, 1), "mode of the pending write");

    // ARM racing the commit of its own generation is refused
    apb_write(ctx_addr(0, O_MODE), mode_word(NSS_MAX, 2, K_MAX, 0));
    @(negedge clk);
    vin_chin_idle[0] = 1'b0;
    push_write(0, 1, WLEN, 24);
    wait_pending();
    // Idle from the ARM's first access cycle, so the commit decided there
    // falls in its second
    fork
      apb_write(ctx_addr(0, O_ARM), 32'h11);
      begin
        repeat (2) @(negedge clk);
        vin_chin_idle[0] = 1'b1;
      end
    join
    chk(last_commit_cyc == last_xfer_cyc, "commit and ARM write not in one cycle");
    chk(apb_last_err, "ARM racing the commit of its generation accepted");
    apb_read_expect(ctx_addr(0, O_ARM), 32'h0, "ARM after the race");
    apb_read_expect(ctx_addr(0, O_ACTIVE_MODE), mode_word(1, 2, 2, 1), "mode after the race");
    wait_quiet();
    check_store(ctx_base(0), WLEN, "ARM rule");
  endtask

  task automatic t_apb_in_commit();
    test_name = "APB write in the commit cycle";
    apb_write(ctx_addr(2, O_MODE), mode_word(1, 3, 4, 1));
    prog_ctx(2, mode_word(NSS_MAX, 1, K_MAX, 1), ctx_base(2), WLEN, 0);
    @(negedge clk);
    vin_chin_idle[2] = 1'b0;
    push_write(2, 0, WLEN, 31);
    wait_pending();
    cycles(5);
    fork
      apb_write(ctx_addr(2, O_MODE), mode_word(1, 4, 3, 2));
      begin
        repeat (2) @(negedge clk);
        vin_chin_idle[2] = 1'b1;
      end
    join
    chk(last_commit_cyc == last_xfer_cyc, "commit and APB write not in one cycle");
    apb_read_expect(ctx_addr(2, O_ACTIVE_MODE), mode_word(NSS_MAX, 1, K_MAX, 1),
                    "active took the old shadow");
    apb_read_expect(ctx_addr(2, O_MODE), mode_word(1, 4, 3, 2), "shadow took the write");
    apb_read_expect(ctx_addr(2, O_ARM), 32'h0, "ARM cleared");
    wait_quiet();

    // ARM written in the commit cycle stays as written
    prog_ctx(2, mode_word(NSS_MAX, 0, 2, 0), ctx_base(2), WLEN, 1);
    @(negedge clk);
    vin_chin_idle[2] = 1'b0;
    push_write(2, 1, WLEN, 32);
    wait_pending();
    cycles(3);
    fork
      apb_write(ctx_addr(2, O_ARM), 32'h21);
      begin
        repeat (2) @(negedge clk);
        vin_chin_idle[2] = 1'b1;
      end
    join
    chk(last_commit_cyc == last_xfer_cyc, "commit and ARM write not in one cycle");
    apb_read_expect(ctx_addr(2, O_ARM), 32'h21, "ARM as written");
    apb_read_expect(ctx_addr(2, O_ACTIVE_MODE), mode_word(NSS_MAX, 0, 2, 0), "active copied");
    wait_quiet();
    apb_write(ctx_addr(2, O_ARM), 32'h0);
    check_store(ctx_base(2), WLEN, "commit cycle");

    // A write taking effect in the would-be decision cycle defers the commit
    // past the next mode check, and the commit then copies the new shadow
    test_name = "APB write in the decision cycle";
    prog_ctx(2, mode_word(NSS_MAX, 1, 1, 0), ctx_base(2), WLEN, 2);
    @(negedge clk);
    vin_chin_idle[2] = 1'b0;
    push_write(2, 2, WLEN, 33);
    wait_pending();
    cycles(3);
    fork
      apb_write(ctx_addr(2, O_MODE), mode_word(NSS_MAX, 2, 2, 1));
      begin
        repeat (3) @(negedge clk);
        vin_chin_idle[2] = 1'b1;
      end
    join
    cycles(3);
    chk(last_commit_cyc == last_xfer_cyc + 3, $sformatf(
        "commit in %0d, expected three cycles after the write in %0d",
        last_commit_cyc,
        last_xfer_cyc
        ));
    apb_read_expect(ctx_addr(2, O_ACTIVE_MODE), mode_word(NSS_MAX, 2, 2, 1),
                    "active took the write");
    wait_quiet();
    check_store(ctx_base(2), WLEN, "decision cycle");
  endtask

  task automatic t_commit_after_n0();
    test_name = "commit around an N0 write";
    // Commit in the cycle after the N0 write completes takes the new terms
    prog_ctx(3, mode_word(NSS_MAX, 0, 1, 0), ctx_base(3), WLEN, 1);
    @(negedge clk);
    vin_chin_idle[3] = 1'b0;
    push_write(3, 1, WLEN, 41);
    wait_pending();
    fork
      apb_write(ctx_addr(3, O_N0), 32'd77777);
      begin
        do @(negedge clk); while (!(apb_psel && apb_penable && apb_pready));
        @(negedge clk);
        vin_chin_idle[3] = 1'b1;
      end
    join
    repeat (2) @(negedge clk);
    chk(last_commit_cyc == last_ready_cyc + 2, $sformatf(
        "commit in %0d, not right after the N0 write in %0d", last_commit_cyc, last_ready_cyc));
    apb_read_expect(ctx_addr(3, O_ACTIVE_N0), 32'd77777, "active N0 new");
    wait_quiet();
    check_store(ctx_base(3), WLEN, "after N0");

    // Commit during the wait takes the old terms
    apb_write(ctx_addr(3, O_ARM), 32'h21);
    @(negedge clk);
    vin_chin_idle[3] = 1'b0;
    push_write(3, 2, WLEN, 42);
    wait_pending();
    fork
      apb_write(ctx_addr(3, O_N0), 32'd4242);
      begin
        cycles(6);
        vin_chin_idle[3] = 1'b1;
      end
    join
    chk(last_commit_cyc < last_xfer_cyc, "commit not during the N0 wait");
    apb_read_expect(ctx_addr(3, O_ACTIVE_N0), 32'd77777, "active N0 old");
    apb_read_expect(ctx_addr(3, O_N0), 32'd4242, "shadow N0 new");
    wait_quiet();
    check_store(ctx_base(3), WLEN, "during N0");
  endtask

  // One malformed write on context 1 followed by a good write of the next generation
  task automatic malformed(string what, int kind, int gen);
    int seed = 50 + kind;
    int next_gen = (gen + 1) % 4;
    int errors = error_count;
    test_name = what;
    case (kind)
      0: begin  // first beat not tone 0
        for (int t = 1; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++)
        push_beat(1, gen, t, j, t == WLEN - 1 && j == NSS_MAX - 1, seed);
      end
      1: begin  // tone skipped
        for (int t = 0; t < WLEN; t++) begin
          if (t == 2) continue;
          for (int j = 0; j < NSS_MAX; j++)
          push_beat(1, gen, t, j, t == WLEN - 1 && j == NSS_MAX - 1, seed);
        end
      end
      2: begin  // tone changes inside a tone (beat index)
        for (int t = 0; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++) begin
          if (t == 1 && j == NSS_MAX - 1) push_beat(1, gen, 2, j, 0, seed);
          else push_beat(1, gen, t, j, t == WLEN - 1 && j == NSS_MAX - 1, seed);
        end
      end
      3: begin  // early tlast at the end of tone 2
        for (int t = 0; t < 3; t++)
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, t, j, t == 2 && j == NSS_MAX - 1, seed);
      end
      4: begin  // tlast on the first beat of tone 1
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, 0, j, 0, seed);
        push_beat(1, gen, 1, 0, 1, seed);
      end
      5: begin  // missing tlast, the next generation follows
        for (int t = 0; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, t, j, 0, seed);
      end
      6: begin  // missing tlast, more beats of the same write up to a late tlast
        for (int t = 0; t < WLEN + 2; t++)
        for (int j = 0; j < NSS_MAX; j++)
        push_beat(1, gen, t, j, t == WLEN + 1 && j == NSS_MAX - 1, seed);
      end
      7: begin  // another context starts in the middle
        for (int t = 0; t < 3; t++)
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, t, j, 0, seed);
        push_write(3, 3, WLEN, seed + 100);
      end
      8: begin  // the next generation starts in the middle
        for (int t = 0; t < 3; t++)
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, t, j, 0, seed);
      end
      10: begin  // a write not at tone 0 cuts the open write
        for (int t = 0; t < 3; t++)
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, t, j, 0, seed);
        for (int t = 1; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++)
        push_beat(1, (gen + 2) % 4, t, j, t == WLEN - 1 && j == NSS_MAX - 1, seed);
      end
      11: begin  // a write not at tone 0 behind a failed write still in the QR unit
        for (int t = 0; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++) push_beat(1, gen, t, j, 0, seed);
        for (int t = 1; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++)
        push_beat(1, (gen + 2) % 4, t, j, t == WLEN - 1 && j == NSS_MAX - 1, seed);
      end
      default: begin  // tlast on the first beat of the write
        push_beat(1, gen, 0, 0, 1, seed);
        for (int t = 1; t < WLEN; t++)
        for (int j = 0; j < NSS_MAX; j++)
        push_beat(1, gen, t, j, t == WLEN - 1 && j == NSS_MAX - 1, seed);
      end
    endcase
    push_write(1, next_gen, WLEN, seed + 200);
    wait_quiet();
    chk(error_count >= errors + 1, "no error for the malformed write");
    expect_state(1, CTX_READY, next_gen, 0, 0, "following write");
    check_store(ctx_base(1), WLEN, what);
  endtask

  task automatic t_malformed();
    logic [31:0] cnt_before;
    logic [31:0] cnt_after;
    apb_read(A_CNT0 + 12'h1C, cnt_before);
    malformed("first beat not tone 0", 0, 3);
    malformed("tone skipped", 1, 0);
    if (NSS_MAX > 1) malformed("beat index", 2, 1);
    malformed("early tlast", 3, 2);
    if (NSS_MAX > 1) malformed("tlast inside a tone", 4, 3);
    malformed("missing tlast", 5, 0);
    malformed("missing tlast with trailing beats", 6, 1);
    malformed("context change", 7, 2);
    malformed("generation change", 8, 3);
    malformed("cut by a write not at tone 0", 10, 0);
    malformed("not at tone 0 behind a failed write", 11, 1);
    if (NSS_MAX > 1 || WLEN > 1) malformed("tlast on the first beat", 9, 0);
    test_name = "malformed counters";
    apb_read(A_CNT0 + 12'h1C, cnt_after);
    chk(cnt_after - cnt_before == 32'(12 + ((NSS_MAX > 1) ? 2 : 0)), $sformatf(
        "CNT_CHAN grew by %0d", cnt_after - cnt_before));
    apb_read(A_STATUS, cnt_after);
    chk(cnt_after[ST_CHAN], "STATUS.CHAN");
    apb_write(A_STATUS, 32'h10);
    apb_read_expect(A_STATUS, 32'h0, "STATUS.CHAN cleared");

    // A failed write leaves the context EMPTY with its generation failed
    test_name = "failed write state";
    push_beat(1, 1, 1, 0, 1, 77);
    wait_quiet();
    expect_state(1, CTX_EMPTY, 1, 1, 1, "after a failed first beat");
  endtask

  task automatic t_rewrite();
    int g0;
    int moved;
    test_name = "back-to-back rewrite";
    // Context 0 rewritten four times beside the live context 2. The second
    // write moves the range by half a write while the first is still in the
    // QR unit, and the fourth moves it back.
    push_write(2, 2, WLEN, 61);
    wait_quiet();
    g0 = (int'(m_gen[0]) + 1) % 4;
    moved = ctx_base(0) + WLEN / 2;
    prog_ctx(0, mode_word(NSS_MAX, 1, K_MAX, 0), moved, WLEN, (g0 + 1) % 4);
    for (int g = 0; g < 3; g++) push_write(0, (g0 + g) % 4, WLEN, 62 + g);
    while (int'(m_gen[0]) != (g0 + 1) % 4 || m_cst[0] != CTX_WRITE) @(negedge clk);
    prog_ctx(0, mode_word(NSS_MAX, 2, K_MAX, 0), ctx_base(0), WLEN, (g0 + 3) % 4);
    push_write(0, (g0 + 3) % 4, WLEN, 65);
    wait_quiet();
    expect_state(0, CTX_READY, (g0 + 3) % 4, 0, 0, "rewritten context");
    expect_state(2, CTX_READY, 2, 0, 0, "live context");
    check_store(ctx_base(2), WLEN, "live context");
    check_store(ctx_base(0), WLEN + WLEN / 2, "rewritten context");
  endtask

  // A negative nrx leaves the NRX register as it is
  task automatic invalid(string what, int c, logic [31:0] mode, int base, int len, bit armed,
                         int nrx = -1);
    logic [31:0] act_before;
    logic [31:0] act_nrx_before;
    logic [31:0] cnt_before;
    int gen;
    test_name = what;
    // A resend after a failed write carries the next generation
    gen = (int'(m_last_valid[c] ? m_last_gen[c] : m_gen[c]) + 1) % 4;
    apb_read(ctx_addr(c, O_ACTIVE_MODE), act_before);
    apb_read(ctx_addr(c, O_ACTIVE_NRX), act_nrx_before);
    apb_read(A_CNT0 + 12'h20, cnt_before);
    if (nrx >= 0) apb_write(ctx_addr(c, O_NRX), 32'(nrx));
    if (armed) prog_ctx(c, mode, base, len, gen);
    push_write(c, gen, WLEN, 90);
    wait_quiet();
    expect_state(c, CTX_EMPTY, int'(m_gen[c]), 1, gen, what);
    apb_read_expect(ctx_addr(c, O_ACTIVE_MODE), act_before, "active unchanged");
    apb_read_expect(ctx_addr(c, O_ACTIVE_NRX), act_nrx_before, "active NRX unchanged");
    apb_read_expect(A_CNT0 + 12'h20, cnt_before + 1, "CNT_MODE");
    if (armed) apb_read_expect(ctx_addr(c, O_ARM), 32'h0, "ARM dropped with its failed write");
    apb_write(ctx_addr(c, O_ARM), 32'h0);
    if (nrx >= 0) apb_write(ctx_addr(c, O_NRX), 32'(NRX_MAX));
  endtask

  task automatic t_invalid_modes();
    logic [31:0] data;
    int b = ctx_base(3);
    invalid("NSS 0", 3, mode_word(0, 0, 1, 0), b, WLEN, 1);
    invalid("NSS above NSS_MAX", 3, mode_word(NSS_MAX + 1, 0, 1, 0), b, WLEN, 1);
    begin
      logic [31:0] w = mode_word(NSS_MAX, 0, 1, 0);
      w[4*(NSS_MAX-1)+4+:3] = 3'd6;
      invalid("MOD above 5", 3, w, b, WLEN, 1);
    end
    invalid("K 0", 3, mode_word(1, 0, 0, 0), b, WLEN, 1);
    invalid("K above K_MAX", 3, mode_word(1, 0, K_MAX + 1, 0), b, WLEN, 1);
    invalid("M above 2 NSS", 3, mode_word(1, 0, 1, 3), b, WLEN, 1);
    invalid("LENGTH 0", 3, mode_word(1, 0, 1, 0), b, 0, 1);
    invalid("range beyond TONES", 3, mode_word(1, 0, 1, 0), TONES - WLEN + 1, WLEN, 1);
    invalid("overlap with a live context", 3, mode_word(1, 0, 1, 0), ctx_base(2) + WLEN - 1, WLEN,
            1);
    invalid("NRX 0", 3, mode_word(1, 0, 1, 0), b, WLEN, 1, 0);
    if (NRX_MAX < 15)
      invalid("NRX above NRX_MAX", 3, mode_word(1, 0, 1, 0), b, WLEN, 1, NRX_MAX + 1);
    invalid("NRX 15", 3, mode_word(1, 0, 1, 0), b, WLEN, 1, 15);
    // Four NRX cases in every build keep the generations of the cases below
    if (NSS_MAX > 1) begin
      invalid("NRX below NSS", 3, mode_word(NSS_MAX, 0, 1, 0), b, WLEN, 1, NSS_MAX - 1);
    end else begin
      invalid("NRX 0 at K_MAX", 3, mode_word(1, 0, K_MAX, 0), b, WLEN, 1, 0);
    end
    // Context 2 takes the active range of the failed context 3, which then
    // cannot commit its unchanged active mode
    test_name = "unarmed overlap";
    prog_ctx(2, mode_word(1, 0, 1, 0), ctx_base(3), WLEN, (int'(m_gen[2]) + 1) % 4);
    push_write(2, (int'(m_gen[2]) + 1) % 4, WLEN, 94);
    wait_quiet();
    expect_state(2, CTX_READY, int'(m_gen[2]), 0, 0, "context 2 over failed context 3");
    invalid("unarmed overlap", 3, '0, 0, 0, 0);
    prog_ctx(2, mode_word(1, 0, 1, 0), ctx_base(2), WLEN, (int'(m_gen[2]) + 1) % 4);
    push_write(2, (int'(m_gen[2]) + 1) % 4, WLEN, 95);
    wait_quiet();
    check_store(ctx_base(2), WLEN, "context 2 back");

    test_name = "valid corner modes";
    begin
      logic [31:0] w = mode_word(1, 0, K_MAX, 2);
      w[18:16] = 3'd7;
      prog_ctx(3, w, ctx_base(3), WLEN, 1);
      push_write(3, 1, WLEN, 91);
      wait_quiet();
      expect_state(3, CTX_READY, 1, 0, 0, "MOD above 5 beyond NSS is allowed");
    end
    // Overlap with an EMPTY context is allowed: context 1 failed above
    prog_ctx(3, mode_word(1, 0, 1, 0), ctx_base(1), WLEN, 2);
    push_write(3, 2, WLEN, 92);
    wait_quiet();
    expect_state(3, CTX_READY, 2, 0, 0, "overlap with an EMPTY context");
    check_store(ctx_base(1), WLEN, "overlap with EMPTY");
    prog_ctx(3, mode_word(1, 0, 1, 0), ctx_base(3), WLEN, 3);
    push_write(3, 3, WLEN, 93);
    wait_quiet();
    apb_read(A_STATUS, data);
    chk(data[ST_MODE], "STATUS.MODE");
  endtask

  // NRX changes at drain rewrites of context 0, each tone carrying the NRX
  // committed with its write
  task automatic t_nrx();
    int values[5];
    values = '{NRX_MAX, (NRX_MAX + 1) / 2, 1, NRX_MAX, NSS_MAX};
    foreach (values[i]) begin
      int gen = (int'(m_last_valid[0] ? m_last_gen[0] : m_gen[0]) + 1) % 4;
      int nss = (i == 4) ? NSS_MAX : 1;
      test_name = $sformatf("NRX %0d at a drain rewrite", values[i]);
      apb_write(ctx_addr(0, O_NRX), 32'(values[i]));
      prog_ctx(0, mode_word(nss, 1, 1, 0), ctx_base(0), WLEN, gen);
      @(negedge clk);
      vin_chin_idle[0] = 1'b0;
      push_write(0, gen, WLEN, 140 + i);
      wait_pending();
      cycles(3);
      vin_chin_idle[0] = 1'b1;
      wait_quiet();
      expect_state(0, CTX_READY, gen, 0, 0, test_name);
      apb_read_expect(ctx_addr(0, O_ACTIVE_NRX), 32'(values[i]), "ACTIVE_NRX");
      check_store(ctx_base(0), WLEN, test_name);
    end
    apb_write(ctx_addr(0, O_NRX), 32'(NRX_MAX));
  endtask

  task automatic t_commit_waits();
    longint pend_cyc;
    test_name = "commit waits for idle";
    @(negedge clk);
    vin_chin_idle[0] = 1'b0;
    push_write(0, 3, WLEN, 101);
    wait_pending();
    pend_cyc = cyc;
    apb_read_expect(ctx_addr(0, O_STATE), {26'd0, 2'(m_gen[0]), 2'd0, 2'(CTX_DRAIN)}, "DRAIN");
    cycles(25);
    chk(last_commit_cyc < pend_cyc, "commit while a vector was in flight");
    vin_chin_idle[0] = 1'b1;
    repeat (2) @(negedge clk);
    chk(last_commit_cyc == cyc, "commit not in the cycle after the first idle cycle");
    // Idle toggling for one cycle is enough
    wait_quiet();

    test_name = "commit waits for the QR unit";
    push_write(0, 0, WLEN, 102);
    push_write(0, 1, WLEN, 103);
    wait_quiet();
    expect_state(0, CTX_READY, 1, 0, 0, "after the QR wait");
    check_store(ctx_base(0), WLEN, "QR wait");
  endtask

  task automatic t_hold_fail();
    test_name = "hold expiry";
    // Hold expiry alone sets the failed generation
    @(negedge clk);
    vin_chst_fail_valid = 1'b1;
    vin_chst_fail_ctx   = 2'd0;
    vin_chst_fail_gen   = 2'd2;
    @(negedge clk);
    vin_chst_fail_valid = 1'b0;
    expect_state(0, CTX_READY, 1, 1, 2, "after hold expiry");

    // A hold expiry admitted in the commit cycle reaches the store a cycle
    // later and leaves no failed generation
    vin_chin_idle[0] = 1'b0;
    push_write(0, 2, WLEN, 111);
    wait_pending();
    cycles(4);
    vin_chin_idle[0] = 1'b1;
    repeat (2) @(negedge clk);
    vin_chst_fail_valid = 1'b1;
    vin_chst_fail_ctx   = 2'd0;
    vin_chst_fail_gen   = 2'd3;
    @(negedge clk);
    vin_chst_fail_valid = 1'b0;
    chk(last_commit_cyc == cyc - 1, "commit not in the expiry's admission cycle");
    wait_quiet();
    expect_state(0, CTX_READY, 2, 0, 0, "commit with hold expiry");
  endtask

  task automatic t_counters();
    logic [31:0] data;
    test_name = "counters and interrupt";
    apb_write(A_CTRL, 32'h1);
    for (int n = 0; n < NCNT; n++) apb_read_expect(A_CNT0 + 12'(4 * n), '0, "cleared counter");
    apb_write(A_STATUS, 32'h7F);
    apb_write(A_IRQ_ENABLE, 32'h04);
    // One accepted vector of each status on context 2, then records and LLR counts
    for (int s = 0; s < 6; s++) begin
      @(negedge clk);
      vin_regs_accept        = 1'b1;
      vin_regs_accept_ctx    = 2'd2;
      vin_regs_accept_status = rec_status_e'(s);
      @(negedge clk);
      vin_regs_accept = 1'b0;
    end
    @(negedge clk);
    out_regs_sent       = 1'b1;
    llr_regs_valid      = 1'b1;
    llr_regs_sat_count  = 6'd63;
    llr_regs_clip_count = 6'd5;
    @(negedge clk);
    out_regs_sent      = 1'b0;
    llr_regs_sat_count = 6'd1;
    @(negedge clk);
    llr_regs_valid = 1'b0;
    cycles(2);
    apb_read_expect(A_CNT0, 32'd6, "CNT_VECTORS");
    apb_read_expect(A_CNT0 + 12'h04, 32'd1, "CNT_RECORDS");
    apb_read_expect(A_CNT0 + 12'h0C, 32'd1, "CNT_NOCHAN");
    apb_read_expect(A_CNT0 + 12'h10, 32'd1, "CNT_STALE");
    apb_read_expect(A_CNT0 + 12'h14, 32'd1, "CNT_RANGE");
    apb_read_expect(A_CNT0 + 12'h18, 32'd1, "CNT_HOLD");
    apb_read_expect(A_CNT0 + 12'h24, 32'd64, "CNT_SATURATED");
    apb_read_expect(A_CNT0 + 12'h28, 32'd10, "CNT_CLIPPED");
    apb_read_expect(A_CNT0 + 12'h2C, 32'd1, "CNT_PRIOR");
    apb_read_expect(ctx_addr(2, O_CNT_CTX), 32'd6, "CNT_CTX");
    apb_read_expect(A_STATUS, 32'h4F, "STATUS");
    chk(irq, "irq for an enabled STATUS bit");
    apb_write(A_STATUS, 32'h04);
    cycles(2);
    chk(!irq, "irq after W1C");

    // Event beats a W1C in the same cycle
    fork
      apb_write(A_STATUS, 32'h01);
      begin
        repeat (3) @(negedge clk);
        vin_regs_accept        = 1'b1;
        vin_regs_accept_status = ST_NOCHAN;
        @(negedge clk);
        vin_regs_accept = 1'b0;
      end
    join
    apb_read(A_STATUS, data);
    chk(data[0], "event lost to a W1C");

    // CNT_CLEAR beats an event in the same cycle
    fork
      apb_write(A_CTRL, 32'h1);
      begin
        repeat (3) @(negedge clk);
        vin_regs_accept        = 1'b1;
        vin_regs_accept_status = ST_STALE;
        @(negedge clk);
        vin_regs_accept = 1'b0;
      end
    join
    apb_read_expect(A_CNT0, 32'd0, "counter cleared with an event");
    apb_read_expect(A_CNT0 + 12'h10, 32'd0, "STALE cleared with an event");

    // Vectors in flight in STATE
    vin_regs_inflight[1] = D_OUT_W'(D_OUT - 3);
    apb_read(ctx_addr(1, O_STATE), data);
    chk(data[23:16] == 8'(D_OUT - 3), "vectors in flight");
    vin_regs_inflight[1] = '0;
    apb_write(A_IRQ_ENABLE, 32'h0);
    apb_write(A_STATUS, 32'h3F);
  endtask

  task automatic t_random(int iters);
    int gen_next[NCTX];
    int rlen = (TONES / 4 < 8) ? TONES / 4 : 8;
    logic [31:0] data;
    test_name = "random traffic";
    for (int c = 0; c < NCTX; c++) gen_next[c] = (int'(m_gen[c]) + 1) % 4;
    rnd_active = 1;
    for (int it = 0; it < iters; it++) begin
      int c = rng_range(RNG_CASE, 0, NCTX - 1);
      int g = gen_next[c];
      int len;
      int kind;
      int seed = 1000 + it;
      gen_next[c] = (g + 1) % 4;

      // Programming, mostly valid, after the channel path has settled
      if (rng_range(RNG_CASE, 0, 2) == 0) begin
        int nss;
        int mod;
        int k;
        int m;
        logic [31:0] mode;
        int plen;
        int pbase;
        int nrx;
        logic [1:0] arm_gen;
        nss   = rng_range(RNG_CASE, 1, NSS_MAX);
        mod   = rng_range(RNG_CASE, 0, 5);
        k     = rng_range(RNG_CASE, 1, K_MAX);
        m     = rng_range(RNG_CASE, 0, 2 * nss);
        mode  = mode_word(nss, mod, k, m);
        plen  = rng_range(RNG_CASE, 1, rlen);
        pbase = ctx_base(c) + rng_range(RNG_CASE, 0, TONES / 4 - plen);
        nrx   = rng_range(RNG_CASE, nss, NRX_MAX);
        if (rng_range(RNG_CASE, 0, 9) == 0) mode[24:20] = 5'(K_MAX + 1);
        if (rng_range(RNG_CASE, 0, 11) == 0) begin
          if (rng_range(RNG_CASE, 0, 1) != 0) nrx = 0;
          else nrx = rng_range(RNG_CASE, nss - 1, 15);
        end
        wait_quiet();
        if (rng_range(RNG_CASE, 0, 1) == 0) apb_write(ctx_addr(c, O_NRX), 32'(nrx));
        apb_write(ctx_addr(c, O_MODE), mode);
        apb_write(ctx_addr(c, O_STORE), store_word(pbase, plen));
        if (rng_range(RNG_CASE, 0, 1) == 0) begin
          apb_write(ctx_addr(c, O_N0), 32'(rng_range(RNG_CASE, 16, 1 << 30)));
        end
        arm_gen = 2'((rng_range(RNG_CASE, 0, 3) == 0) ? g + 1 : g);
        apb_write(ctx_addr(c, O_ARM), {26'd0, arm_gen, 4'b0001});
      end

      // The write, sized for the mode it should take, sometimes malformed
      len = int'((m_arm[c] && int'(m_arm_gen[c]) == g) ? m_sh[c].store[27:16] :
                 m_act[c].store[27:16]);
      if (len == 0 || len > rlen) len = rlen;
      kind = rng_range(RNG_CASE, 0, 12);
      if (kind == 12) begin
        push_beat(c, g, 0, 0, 1, seed);
        len = 0;
      end
      for (int t = 0; t < len + ((kind == 9) ? 1 : 0); t++) begin
        for (int j = 0; j < NSS_MAX; j++) begin
          bit last = (t == len - 1) && (j == NSS_MAX - 1);
          if (kind == 8 && t == len / 2 && j == 0) continue;
          if (kind == 9) last = (t == len) && (j == NSS_MAX - 1);
          if (kind == 10 && t == len - 1 && j == NSS_MAX - 1) last = 0;
          if (kind == 11 && t == 0 && j == 0) begin
            push_beat(c, g, 1, j, last, seed);
            continue;
          end
          push_beat(c, g, t, j, last, seed);
        end
      end

      if (rng_range(RNG_CASE, 0, 3) == 0) begin
        logic [11:0] addr;
        if (rng_range(RNG_CASE, 0, 1) == 0) begin
          addr = 12'(4 * rng_range(RNG_CASE, 0, 20));
        end else begin
          int read_ctx;
          read_ctx = rng_range(RNG_CASE, 0, 3);
          addr = ctx_addr(read_ctx, 4'(rng_range(RNG_CASE, 0, 12)));
        end
        apb_read(addr, data);
      end
      if (rng_range(RNG_CASE, 0, 7) == 0) wait_quiet();
    end
    wait_quiet();
    rnd_active = 0;
    vin_chin_idle = '1;
    vin_chst_fail_valid = 1'b0;
    for (int c = 0; c < NCTX; c++) apb_write(ctx_addr(c, O_NRX), 32'(NRX_MAX));
    foreach (m_store[a]) check_store(a, 1, "random traffic");
  endtask

  task automatic t_rate();
    longint start;
    int gen = (int'(m_last_valid[0] ? m_last_gen[0] : m_gen[0]) + 1) % 4;
    test_name = "QR issue rate";
    prog_ctx(0, mode_word(NSS_MAX, 0, 1, 0), 0, TONES, gen);
    // Other contexts are taken out of the way by failing them first
    for (int c = 1; c < NCTX; c++) begin
      push_beat(c, (int'(m_gen[c]) + 1) % 4, 1, 0, 1, 0);
    end
    wait_quiet();
    fire_count = 0;
    min_fire_gap = 1000;
    start = cyc;
    push_write(0, gen, TONES, 120);
    wait_quiet();
    expect_state(0, CTX_READY, gen, 0, 0, "full-store write");
    chk(fire_count == TONES, $sformatf("%0d tones issued", fire_count));
    chk(min_fire_gap == 4, $sformatf("closest tones %0d cycles apart", min_fire_gap));
    chk(last_fire_cyc - first_fire_cyc == 4 * (TONES - 1), $sformatf(
        "%0d tones issued over %0d cycles", TONES, last_fire_cyc - first_fire_cyc + 4));
    if (NSS_MAX == 4) begin
      chk(first_fire_cyc - start <= 12, "first tone late");
    end
    check_store(0, TONES, "full store");
  endtask

  task automatic t_reset();
    logic [31:0] data;
    int gen;
    test_name = "reset in traffic";
    gen = (int'(m_last_valid[1] ? m_last_gen[1] : m_gen[1]) + 1) % 4;
    prog_ctx(1, mode_word(NSS_MAX, 0, 1, 0), ctx_base(1), WLEN, gen);
    apb_write(A_HOLD_LIMIT, 32'h55);
    apb_write(A_IRQ_ENABLE, 32'h3F);
    push_write(1, gen, WLEN, 130);
    cycles(WLEN * NSS_MAX / 2 + 3);
    // Reset with an APB access and the channel stream both waiting
    apb_psel    = 1'b1;
    apb_penable = 1'b1;
    apb_pwrite  = 1'b0;
    apb_paddr   = A_ID;
    rst_pin_n   = 1'b0;
    beat_q.delete();
    src_hold = 1;
    cycles(1);
    chk(!apb_pready && !chan_tready, "ready while reset is asserted");
    cycles(5);
    chk(!apb_pready && !chan_tready && !irq, "ready or irq while reset is asserted");
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    m_store.delete();
    // Release, then transfers on the third rising edge
    rst_pin_n = 1'b1;
    src_hold  = 0;
    push_write(1, 1, WLEN, 131);
    @(negedge clk);
    chk(!apb_pready && !chan_tready, "ready one edge after release");
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = A_HOLD_LIMIT;
    apb_pwdata  = 32'h77;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    chk(chan_tready, "chan_tready low after reset");
    apb_penable = 1'b1;
    repeat (ACCESS_WAIT) begin
      @(posedge clk);
      chk(!apb_pready, "first APB access after reset answered early");
    end
    @(posedge clk);
    chk(apb_pready && !apb_pslverr, "first APB access after reset");
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_read_expect(A_HOLD_LIMIT, 32'h77, "HOLD_LIMIT after reset");
    apb_read_expect(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    apb_read_expect(ctx_addr(1, O_MODE), RST_MODE, "MODE after reset");
    // The write after reset uses the reset mode of context 1: base 0, length 64
    wait_quiet();
    test_name = "write after reset";
    data = 0;
    apb_read(ctx_addr(1, O_STATE), data);
    chk(data[1:0] == 2'(CTX_EMPTY) && data[6], "write of the wrong length after reset");
    apb_write(A_HOLD_LIMIT, 32'h0);
    push_write(1, 2, 64, 132);
    wait_quiet();
    expect_state(1, CTX_READY, 2, 0, 0, "after reset");
    check_store(0, 64, "after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int random_iters;
  int random_seed;

  initial begin
    if (!$value$plusargs("chan_iters=%d", random_iters)) random_iters = 300;
    if (!$value$plusargs("chan_seed=%d", random_seed)) random_seed = 1;
    trace_on   = $test$plusargs("chan_trace");
    trace_idle = '1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = WATCHDOG_BASE + WATCHDOG_PER_ITER * random_iters;
    end
    watchdog_count = 0;
    rng_seed(random_seed);
    $display("unit-chan: case seed %0d, %0d random iterations", random_seed, random_iters);
    rnd_active = 0;
    for (int c = 0; c < NCTX; c++) idle_hold[c] = 0;
    cyc                    = 0;
    n_pass                 = 0;
    n_fail                 = 0;
    test_name              = "reset";
    apb_psel               = 1'b0;
    apb_penable            = 1'b0;
    apb_pwrite             = 1'b0;
    apb_paddr              = '0;
    apb_pwdata             = '0;
    apb_pstrb              = '0;
    chan_tvalid            = 1'b0;
    chan_tdata             = '0;
    chan_tlast             = 1'b0;
    chan_tuser             = '0;
    beat_taken             = 0;
    src_hold               = 0;
    vin_chin_idle          = '1;
    vin_chst_rd_en         = 1'b0;
    vin_chst_rd_addr       = '0;
    vin_chst_fail_valid    = 1'b0;
    vin_chst_fail_ctx      = '0;
    vin_chst_fail_gen      = '0;
    vin_regs_accept        = 1'b0;
    vin_regs_accept_ctx    = '0;
    vin_regs_accept_status = ST_OK;
    vin_regs_inflight      = '0;
    llr_regs_valid         = 1'b0;
    llr_regs_sat_count     = '0;
    llr_regs_clip_count    = '0;
    out_regs_sent          = 1'b0;
    last_commit_cyc        = -1;
    last_error_cyc         = -1;
    last_xfer_cyc          = -1;
    last_ready_cyc         = -1;
    last_fire_cyc          = -1;
    first_fire_cyc         = -1;
    fire_count             = 0;
    commit_count           = 0;
    error_count            = 0;
    min_fire_gap           = 1000;
    model_reset();
    rst_pin_n = 1'b0;
    cycles(4);
    rst_pin_n = 1'b1;
    cycles(3);

    t_reset_values();
    t_access_rules();
    t_n0();
    t_gain();
    t_basic();
    t_arm_gen();
    t_arm_rule();
    t_apb_in_commit();
    t_commit_after_n0();
    t_malformed();
    t_rewrite();
    t_invalid_modes();
    t_nrx();
    t_commit_waits();
    t_hold_fail();
    t_counters();
    t_random(random_iters);
    t_rate();
    t_reset();

    cycles(10);
    $display("unit-chan: %0d commits, %0d write errors, %0d tones in %0d cycles", commit_count,
             error_count, fire_count, cyc);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $error("unit-chan failed");
    $finish;
  end

endmodule
