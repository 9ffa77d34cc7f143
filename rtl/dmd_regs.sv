// =============================================================================
// dmd_regs.sv : APB4 register block, counters and interrupt
// =============================================================================

module dmd_regs
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [     REG_W-1:0] apb_pwdata,
    input  logic [APB_STRB_W-1:0] apb_pstrb,
    input  logic [APB_PROT_W-1:0] apb_pprot,
    output logic                  apb_pready,
    output logic [     REG_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // Modes
    output ctx_mode_t [  NCTX-1:0]            regs_mode_active,
    output ctx_mode_t [  NCTX-1:0]            regs_mode_shadow,
    output logic      [  NCTX-1:0]            regs_arm,
    output logic      [  NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    output logic      [HOLD_W-1:0]            regs_hold_limit,
    output logic                              regs_chin_busy,

    // Channel path events
    input logic                              chin_commit_valid,
    input logic       [CTX_W-1:0]            chin_commit_ctx,
    input logic       [GEN_W-1:0]            chin_commit_gen,
    input logic                              chin_regs_err_chan,
    input logic                              chin_regs_err_mode,
    input logic                              chst_regs_complete,
    input ctx_state_e [ NCTX-1:0]            chst_state,
    input logic       [ NCTX-1:0][GEN_W-1:0] chst_gen,
    input logic       [ NCTX-1:0]            chst_fail_valid,
    input logic       [ NCTX-1:0][GEN_W-1:0] chst_fail_gen,

    // Vector path events
    input logic                                   vin_regs_accept,
    input logic        [  CTX_W-1:0]              vin_regs_accept_ctx,
    input rec_status_e                            vin_regs_accept_status,
    input logic        [   NCTX-1:0][D_OUT_W-1:0] vin_regs_inflight,
    input logic                                   llr_regs_valid,
    input logic        [COUNT_W-1:0]              llr_regs_sat_count,
    input logic        [COUNT_W-1:0]              llr_regs_clip_count,
    input logic                                   out_regs_sent,
    input logic                                   out_regs_detected,
    input logic        [  CTX_W-1:0]              out_regs_detected_ctx,
    input logic        [  BIN_W-1:0]              out_regs_detected_bin,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int BYTE_W = 2;
  localparam int REG_INDEX_W = 6;
  localparam int BLOCK_LSB = BYTE_W + REG_INDEX_W;
  localparam int BLOCK_W = APB_ADDR_W - BLOCK_LSB;
  localparam logic [BLOCK_W-1:0] BLOCK_GLOBAL = 4'h0;
  localparam logic [BLOCK_W-1:0] BLOCK_CTX = 4'h1;
  localparam logic [BLOCK_W-1:0] BLOCK_ADAPT = 4'h2;

  localparam logic [REG_W-1:0] ID_VALUE = 32'h444D_4401;
  localparam logic [REG_INDEX_W-1:0] REG_ID = 6'h00;
  localparam logic [REG_INDEX_W-1:0] REG_BUILD = 6'h01;
  localparam logic [REG_INDEX_W-1:0] REG_LATENCY = 6'h02;
  localparam logic [REG_INDEX_W-1:0] REG_CTRL = 6'h03;
  localparam logic [REG_INDEX_W-1:0] REG_STATUS = 6'h04;
  localparam logic [REG_INDEX_W-1:0] REG_IRQ_ENABLE = 6'h05;
  localparam logic [REG_INDEX_W-1:0] REG_HOLD_LIMIT = 6'h06;
  localparam logic [REG_INDEX_W-1:0] REG_CNT_FIRST = 6'h08;
  localparam int NCNT = 12;
  localparam int CNT_INDEX_W = $clog2(NCNT);
  localparam int CNT_SPARE = 2 ** CNT_INDEX_W - NCNT;

  localparam logic [REG_OFS_W-1:0] CTX_MODE = 4'h0;
  localparam logic [REG_OFS_W-1:0] CTX_N0 = 4'h1;
  localparam logic [REG_OFS_W-1:0] CTX_LLR = 4'h2;
  localparam logic [REG_OFS_W-1:0] CTX_LABEL0 = 4'h3;
  localparam logic [REG_OFS_W-1:0] CTX_LABEL1 = 4'h4;
  localparam logic [REG_OFS_W-1:0] CTX_STORE = 4'h5;
  localparam logic [REG_OFS_W-1:0] CTX_ARM = 4'h6;
  localparam logic [REG_OFS_W-1:0] CTX_STATE = 4'h7;
  localparam logic [REG_OFS_W-1:0] CTX_SIGMA = 4'h8;
  localparam logic [REG_OFS_W-1:0] CTX_DERIVED = 4'h9;
  localparam logic [REG_OFS_W-1:0] CTX_ACTIVE_MODE = 4'hA;
  localparam logic [REG_OFS_W-1:0] CTX_ACTIVE_N0 = 4'hB;
  localparam logic [REG_OFS_W-1:0] CTX_CNT = 4'hC;
  localparam logic [REG_OFS_W-1:0] CTX_NRX = 4'hD;
  localparam logic [REG_OFS_W-1:0] CTX_ACTIVE_NRX = 4'hE;
  localparam logic [REG_OFS_W-1:0] CTX_PRIOR_GAIN = 4'hF;

  // Adaptive block: shadow words, then active copies and bin counts
  localparam logic [REG_OFS_W-1:0] ADAPT_ACTIVE_FIRST = REG_OFS_W'(NBIN + 1);
  localparam logic [REG_OFS_W-1:0] ADAPT_LAST = REG_OFS_W'(2 * (NBIN + 1) + NBIN - 1);

  // Counter order, as in the map
  localparam int CNT_VECTORS = 0;
  localparam int CNT_RECORDS = 1;
  localparam int CNT_WRITES = 2;
  localparam int CNT_NOCHAN = 3;
  localparam int CNT_STALE = 4;
  localparam int CNT_RANGE = 5;
  localparam int CNT_HOLD = 6;
  localparam int CNT_CHAN = 7;
  localparam int CNT_MODE = 8;
  localparam int CNT_SATURATED = 9;
  localparam int CNT_CLIPPED = 10;
  localparam int CNT_PRIOR = 11;

  // STATUS bits
  localparam int ST_BITS = 7;
  localparam int ST_BIT_NOCHAN = 0;
  localparam int ST_BIT_STALE = 1;
  localparam int ST_BIT_RANGE = 2;
  localparam int ST_BIT_HOLD = 3;
  localparam int ST_BIT_CHAN = 4;
  localparam int ST_BIT_MODE = 5;
  localparam int ST_BIT_PRIOR = 6;

  localparam logic [REG_W-1:0] BUILD_VALUE = {
    4'(LLR_W), 12'(TONES), 3'd0, 5'(K_MAX), 4'(NRX_MAX), 1'b0, 3'(NSS_MAX)
  };
  localparam logic [REG_W-1:0] LATENCY_VALUE = 32'(LATENCY[7:0]);

  // Protection carries nothing for this block
  logic unused_inputs;
  assign unused_inputs = ^apb_pprot;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  // Every access is registered in its first cycle and answered from registers
  // two cycles later, so no port-to-port path runs through the decode.
  typedef enum logic [2:0] {
    APB_IDLE      = 3'd0,
    APB_DECODE    = 3'd1,
    APB_N0_WAIT   = 3'd2,
    APB_N0_GAIN   = 3'd3,
    APB_LLR_START = 3'd4,
    APB_LLR_GAIN  = 3'd5,
    APB_RESPOND   = 3'd6
  } apb_state_e;

  apb_state_e                  apb_state_q;
  logic                        access;
  logic                        req_write_q;
  logic       [APB_ADDR_W-1:0] req_addr_q;
  logic       [     REG_W-1:0] req_wdata_q;
  logic       [APB_STRB_W-1:0] req_strb_q;
  logic                        decode;

  assign access = apb_psel && apb_penable;
  assign decode = (apb_state_q == APB_DECODE);

  always_ff @(posedge clk) begin
    if (apb_state_q == APB_IDLE && access) begin
      req_write_q <= apb_pwrite;
      req_addr_q  <= apb_paddr;
      req_wdata_q <= apb_pwdata;
      req_strb_q  <= apb_pstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                   addr_word;
  logic                   addr_global;
  logic                   addr_ctx;
  logic                   addr_adapt;
  logic [REG_INDEX_W-1:0] global_index;
  logic [      CTX_W-1:0] ctx_index;
  logic [  REG_OFS_W-1:0] ctx_offset;
  logic                   mapped;
  logic                   read_only;
  logic                   write_only;
  logic [      REG_W-1:0] strobe_mask;

  assign addr_word    = (req_addr_q[BYTE_W-1:0] == '0);
  assign addr_global  = addr_word && (req_addr_q[APB_ADDR_W-1:BLOCK_LSB] == BLOCK_GLOBAL);
  assign addr_ctx     = addr_word && (req_addr_q[APB_ADDR_W-1:BLOCK_LSB] == BLOCK_CTX);
  assign addr_adapt   = addr_word && (req_addr_q[APB_ADDR_W-1:BLOCK_LSB] == BLOCK_ADAPT);
  assign global_index = req_addr_q[BLOCK_LSB-1:BYTE_W];
  assign ctx_index    = req_addr_q[BLOCK_LSB-1:BLOCK_LSB-CTX_W];
  assign ctx_offset   = req_addr_q[BYTE_W+REG_OFS_W-1:BYTE_W];

  for (genvar b = 0; b < APB_STRB_W; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{req_strb_q[b]}};
  end

  always_comb begin
    mapped     = 1'b0;
    read_only  = 1'b0;
    write_only = 1'b0;
    if (addr_global) begin
      if (global_index <= REG_HOLD_LIMIT) begin
        mapped     = 1'b1;
        read_only  = (global_index <= REG_LATENCY);
        write_only = (global_index == REG_CTRL);
      end else if (global_index >= REG_CNT_FIRST && global_index < REG_CNT_FIRST + REG_INDEX_W'(NCNT)) begin
        mapped    = 1'b1;
        read_only = 1'b1;
      end
    end else if (addr_ctx) begin
      mapped    = 1'b1;
      read_only = (ctx_offset >= CTX_STATE) && (ctx_offset != CTX_NRX);
    end else if (addr_adapt) begin
      mapped    = (ctx_offset <= ADAPT_LAST);
      read_only = (ctx_offset >= ADAPT_ACTIVE_FIRST);
    end
  end

  // ---------------------------------------------------------------------------
  // N0 and LLR write handshakes
  // ---------------------------------------------------------------------------
  // An N0 write derives its noise terms and then the gain, an LLR write only
  // the gain. The request registers hold the context and the write data for
  // the whole access, and the shadow takes every field of the write at once
  // in the gain's done cycle.
  ctx_mode_t [   NCTX-1:0]            shadow;
  logic      [   NCTX-1:0][REG_W-1:0] rd_llr;
  logic                               n0_access;
  logic      [   N0_W-1:0]            n0_merged;
  logic                               n0_low;
  logic                               n0_start;
  logic                               n0_done;
  logic      [   N0_W-1:0]            n0_done_value;
  logic      [SIGMA_W-1:0]            n0_done_sigma;
  logic      [   SH_W-1:0]            n0_done_ped_shift;
  logic      [  INV_W-1:0]            n0_done_inv;
  logic                               llr_start;
  logic      [SCALE_W-1:0]            llr_scale_merged;
  logic                               gain_start;
  logic      [  INV_W-1:0]            gain_start_inv;
  logic      [SCALE_W-1:0]            gain_start_scale;
  logic                               gain_done;
  logic                               gain_done_next;
  logic      [ GAIN_W-1:0]            gain_done_value;
  logic                               n0_write_en;
  logic                               llr_write_en;

  assign n0_access = decode && req_write_q && addr_ctx && (ctx_offset == CTX_N0);
  assign n0_merged = (shadow[ctx_index].n0 & ~strobe_mask) | (req_wdata_q & strobe_mask);
  assign n0_low    = (n0_merged < N0_MIN);
  assign n0_start  = n0_access && !n0_low;

  dmd_regs_n0 u_n0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .n0_start         (n0_start),
      .n0_start_value   (n0_merged),
      .n0_done          (n0_done),
      .n0_done_value    (n0_done_value),
      .n0_done_sigma    (n0_done_sigma),
      .n0_done_ped_shift(n0_done_ped_shift),
      .n0_done_inv      (n0_done_inv)
  );

  assign llr_start = decode && req_write_q && addr_ctx && (ctx_offset == CTX_LLR);
  assign llr_scale_merged = SCALE_W'((rd_llr[ctx_index] & ~strobe_mask) | (req_wdata_q & strobe_mask));

  // The gain of an N0 write starts in the N0 done cycle from the new
  // N0_INV. That of an LLR write starts from the merged scale in the cycle
  // after the decode, which puts its done cycle in cycle 41 of the access.
  always_comb begin
    gain_start       = 1'b0;
    gain_start_inv   = shadow[ctx_index].n0_inv;
    gain_start_scale = llr_scale_merged;
    if (apb_state_q == APB_N0_WAIT) begin
      gain_start       = n0_done;
      gain_start_inv   = n0_done_inv;
      gain_start_scale = shadow[ctx_index].llr_scale;
    end else if (apb_state_q == APB_LLR_START) begin
      gain_start = 1'b1;
    end
  end

  dmd_regs_gain u_gain (
      .clk             (clk),
      .rst_n           (rst_n),
      .gain_start      (gain_start),
      .gain_start_inv  (gain_start_inv),
      .gain_start_scale(gain_start_scale),
      .gain_done       (gain_done),
      .gain_done_next  (gain_done_next),
      .gain_done_value (gain_done_value)
  );

  assign n0_write_en  = (apb_state_q == APB_N0_GAIN) && gain_done;
  assign llr_write_en = (apb_state_q == APB_LLR_GAIN) && gain_done;

  // ---------------------------------------------------------------------------
  // Transfer response
  // ---------------------------------------------------------------------------
  logic [ NCTX-1:0] arm_refused;
  logic             refused;
  logic             error;
  logic             wr_ok;
  logic [REG_W-1:0] rd_word;
  logic             resp_ready_q;
  logic             resp_error_q;
  logic [REG_W-1:0] resp_rdata_q;

  assign refused = (n0_access && n0_low) ||
      (addr_ctx && req_write_q && (ctx_offset == CTX_ARM) && arm_refused[ctx_index]);
  assign error = !mapped || (req_write_q && read_only) || refused;
  assign wr_ok = decode && req_write_q && !error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q  <= APB_IDLE;
      resp_ready_q <= 1'b0;
      resp_error_q <= 1'b0;
      resp_rdata_q <= '0;
    end else begin
      resp_ready_q <= 1'b0;
      unique case (apb_state_q)
        APB_IDLE: begin
          if (access) begin
            apb_state_q <= APB_DECODE;
          end
        end
        APB_DECODE: begin
          resp_error_q <= error;
          resp_rdata_q <= (!req_write_q && mapped && !write_only) ? rd_word : '0;
          if (n0_start) begin
            apb_state_q <= APB_N0_WAIT;
          end else if (llr_start) begin
            apb_state_q <= APB_LLR_START;
          end else begin
            apb_state_q  <= APB_RESPOND;
            resp_ready_q <= 1'b1;
          end
        end
        APB_N0_WAIT: begin
          if (n0_done) begin
            apb_state_q <= APB_N0_GAIN;
          end
        end
        APB_LLR_START: begin
          apb_state_q <= APB_LLR_GAIN;
        end
        APB_N0_GAIN, APB_LLR_GAIN: begin
          if (gain_done) begin
            apb_state_q  <= APB_RESPOND;
            resp_ready_q <= 1'b1;
          end
        end
        APB_RESPOND: begin
          apb_state_q  <= APB_IDLE;
          resp_error_q <= 1'b0;
          resp_rdata_q <= '0;
        end
      endcase
    end
  end

  // A write takes effect at the end of its decode cycle, an N0 or LLR write
  // at the end of its gain's done cycle. The flag is set for every decode
  // cycle of a write and for every done cycle, so the channel input never
  // decides a commit on a mode about to change.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_chin_busy <= 1'b0;
    end else begin
      regs_chin_busy <= (apb_state_q == APB_IDLE && access && apb_pwrite) || gain_done_next;
    end
  end

  assign apb_pready  = resp_ready_q;
  assign apb_pslverr = resp_error_q;
  assign apb_prdata  = resp_rdata_q;

  // ---------------------------------------------------------------------------
  // Per-context registers
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0][REG_W-1:0] rd_mode;
  logic [NCTX-1:0][REG_W-1:0] rd_label0;
  logic [NCTX-1:0][REG_W-1:0] rd_label1;
  logic [NCTX-1:0][REG_W-1:0] rd_store;
  logic [NCTX-1:0][REG_W-1:0] rd_arm;
  logic [NCTX-1:0][REG_W-1:0] rd_sigma;
  logic [NCTX-1:0][REG_W-1:0] rd_derived;
  logic [NCTX-1:0][REG_W-1:0] rd_active_mode;
  logic [NCTX-1:0][REG_W-1:0] rd_nrx;
  logic [NCTX-1:0][REG_W-1:0] rd_active_nrx;
  logic [NCTX-1:0][REG_W-1:0] rd_prior_gain;
  logic [NCTX-1:0][NBIN:0][REG_W-1:0] rd_adapt;
  logic [NCTX-1:0][NBIN:0][REG_W-1:0] rd_active_adapt;

  logic write_event;

  assign write_event = chin_commit_valid || chin_regs_err_chan || chin_regs_err_mode;

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    logic ctx_wr_en;
    logic ctx_adapt_wr_en;
    logic ctx_n0_en;
    logic ctx_llr_en;
    logic ctx_event;

    assign ctx_wr_en = wr_ok && addr_ctx && (ctx_index == CTX_W'(c))
        && (ctx_offset != CTX_N0) && (ctx_offset != CTX_LLR);
    assign ctx_adapt_wr_en = wr_ok && addr_adapt && (ctx_index == CTX_W'(c));
    assign ctx_n0_en = n0_write_en && (ctx_index == CTX_W'(c));
    assign ctx_llr_en = llr_write_en && (ctx_index == CTX_W'(c));
    assign ctx_event = write_event && (chin_commit_ctx == CTX_W'(c));

    dmd_regs_ctx u_ctx (
        .clk                (clk),
        .rst_n              (rst_n),
        .ctx_wr_en          (ctx_wr_en),
        .ctx_adapt_wr_en    (ctx_adapt_wr_en),
        .ctx_wr_offset      (ctx_offset),
        .ctx_wr_data        (req_wdata_q),
        .ctx_wr_mask        (strobe_mask),
        .ctx_arm_refused    (arm_refused[c]),
        .ctx_n0_en          (ctx_n0_en),
        .ctx_n0_value       (n0_done_value),
        .ctx_n0_sigma       (n0_done_sigma),
        .ctx_n0_ped_shift   (n0_done_ped_shift),
        .ctx_n0_inv         (n0_done_inv),
        .ctx_llr_en         (ctx_llr_en),
        .ctx_gain           (gain_done_value),
        .ctx_event          (ctx_event),
        .ctx_event_commit   (chin_commit_valid),
        .ctx_event_gen      (chin_commit_gen),
        .ctx_mode_shadow    (shadow[c]),
        .ctx_mode_active    (regs_mode_active[c]),
        .ctx_arm            (regs_arm[c]),
        .ctx_arm_gen        (regs_arm_gen[c]),
        .ctx_rd_mode        (rd_mode[c]),
        .ctx_rd_llr         (rd_llr[c]),
        .ctx_rd_label0      (rd_label0[c]),
        .ctx_rd_label1      (rd_label1[c]),
        .ctx_rd_store       (rd_store[c]),
        .ctx_rd_arm         (rd_arm[c]),
        .ctx_rd_sigma       (rd_sigma[c]),
        .ctx_rd_derived     (rd_derived[c]),
        .ctx_rd_active_mode (rd_active_mode[c]),
        .ctx_rd_nrx         (rd_nrx[c]),
        .ctx_rd_active_nrx  (rd_active_nrx[c]),
        .ctx_rd_prior_gain  (rd_prior_gain[c]),
        .ctx_rd_adapt       (rd_adapt[c]),
        .ctx_rd_active_adapt(rd_active_adapt[c])
    );
  end

  assign regs_mode_shadow = shadow;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [ST_BITS-1:0]              status_event;
  logic [   NCNT-1:0]              cnt_event;
  logic [   NCNT-1:0][COUNT_W-1:0] cnt_step;
  logic                            accept_nochan;
  logic                            accept_stale;
  logic                            accept_range;
  logic                            accept_hold;
  logic                            accept_prior;

  assign accept_nochan = vin_regs_accept && (vin_regs_accept_status == ST_NOCHAN);
  assign accept_stale  = vin_regs_accept && (vin_regs_accept_status == ST_STALE);
  assign accept_range  = vin_regs_accept && (vin_regs_accept_status == ST_RANGE);
  assign accept_hold   = vin_regs_accept && (vin_regs_accept_status == ST_HOLD);
  assign accept_prior  = vin_regs_accept && (vin_regs_accept_status == ST_PRIOR);

  always_comb begin
    status_event                = '0;
    status_event[ST_BIT_NOCHAN] = accept_nochan;
    status_event[ST_BIT_STALE]  = accept_stale;
    status_event[ST_BIT_RANGE]  = accept_range;
    status_event[ST_BIT_HOLD]   = accept_hold;
    status_event[ST_BIT_CHAN]   = chin_regs_err_chan;
    status_event[ST_BIT_MODE]   = chin_regs_err_mode;
    status_event[ST_BIT_PRIOR]  = accept_prior;
  end

  always_comb begin
    cnt_step                 = '{default: COUNT_W'(1)};
    cnt_event                = '0;
    cnt_event[CNT_VECTORS]   = vin_regs_accept;
    cnt_event[CNT_RECORDS]   = out_regs_sent;
    cnt_event[CNT_WRITES]    = chst_regs_complete;
    cnt_event[CNT_NOCHAN]    = accept_nochan;
    cnt_event[CNT_STALE]     = accept_stale;
    cnt_event[CNT_RANGE]     = accept_range;
    cnt_event[CNT_HOLD]      = accept_hold;
    cnt_event[CNT_CHAN]      = chin_regs_err_chan;
    cnt_event[CNT_MODE]      = chin_regs_err_mode;
    cnt_event[CNT_SATURATED] = llr_regs_valid;
    cnt_event[CNT_CLIPPED]   = llr_regs_valid;
    cnt_event[CNT_PRIOR]     = accept_prior;
    cnt_step[CNT_SATURATED]  = llr_regs_sat_count;
    cnt_step[CNT_CLIPPED]    = llr_regs_clip_count;
  end

  // ---------------------------------------------------------------------------
  // Global writable registers
  // ---------------------------------------------------------------------------
  logic [ST_BITS-1:0] status_q;
  logic [ST_BITS-1:0] irq_enable_q;
  logic [ HOLD_W-1:0] hold_limit_q;
  logic               irq_q;
  logic               global_wr;
  logic               cnt_clear;
  logic [ST_BITS-1:0] status_clear;
  // Bits outside the listed fields of a merged word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  REG_W-1:0] irq_enable_word;
  logic [  REG_W-1:0] hold_limit_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign global_wr = wr_ok && addr_global;
  assign cnt_clear = global_wr && (global_index == REG_CTRL) && req_wdata_q[0] && req_strb_q[0];
  assign status_clear    = (global_wr && (global_index == REG_STATUS)) ?
      ST_BITS'(req_wdata_q & strobe_mask) : '0;
  assign irq_enable_word = (32'(irq_enable_q) & ~strobe_mask) | (req_wdata_q & strobe_mask);
  assign hold_limit_word = (32'(hold_limit_q) & ~strobe_mask) | (req_wdata_q & strobe_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q     <= '0;
      irq_enable_q <= '0;
      hold_limit_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_event;
      if (global_wr && global_index == REG_IRQ_ENABLE) begin
        irq_enable_q <= irq_enable_word[ST_BITS-1:0];
      end
      if (global_wr && global_index == REG_HOLD_LIMIT) begin
        hold_limit_q <= hold_limit_word[HOLD_W-1:0];
      end
      irq_q <= |(status_q & irq_enable_q);
    end
  end

  assign regs_hold_limit = hold_limit_q;
  assign irq             = irq_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Events and the clear are registered once, so every counter sees a flop
  // on both sides of its adder. Clear and event stay aligned.
  logic [NCNT-1:0]              cnt_event_q;
  logic [NCNT-1:0][COUNT_W-1:0] cnt_step_q;
  logic [NCTX-1:0]              cnt_ctx_event_q;
  logic                         cnt_clear_q;
  logic [NCNT-1:0][  REG_W-1:0] cnt_q;
  logic [NCTX-1:0][  REG_W-1:0] cnt_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event_q     <= '0;
      cnt_ctx_event_q <= '0;
      cnt_clear_q     <= 1'b0;
    end else begin
      cnt_event_q <= cnt_event;
      for (int c = 0; c < NCTX; c++) begin
        cnt_ctx_event_q[c] <= vin_regs_accept && (vin_regs_accept_ctx == CTX_W'(c));
      end
      cnt_clear_q <= cnt_clear;
    end
  end

  always_ff @(posedge clk) begin
    cnt_step_q <= cnt_step;
  end

  for (genvar n = 0; n < NCNT; n++) begin : g_cnt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[n] <= '0;
      end else if (cnt_clear_q) begin
        cnt_q[n] <= '0;
      end else if (cnt_event_q[n]) begin
        cnt_q[n] <= cnt_q[n] + 32'(cnt_step_q[n]);
      end
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_cnt_ctx
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_ctx_q[c] <= '0;
      end else if (cnt_clear_q) begin
        cnt_ctx_q[c] <= '0;
      end else if (cnt_ctx_event_q[c]) begin
        cnt_ctx_q[c] <= cnt_ctx_q[c] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adaptive block counters and read data
  // ---------------------------------------------------------------------------
  logic [REG_W-1:0] rd_adapt_word;

  dmd_regs_adapt u_adapt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .out_regs_detected    (out_regs_detected),
      .out_regs_detected_ctx(out_regs_detected_ctx),
      .out_regs_detected_bin(out_regs_detected_bin),
      .regs_adapt_cnt_clear (cnt_clear),
      .regs_adapt_rd_shadow (rd_adapt),
      .regs_adapt_rd_active (rd_active_adapt),
      .regs_adapt_rd_ctx    (ctx_index),
      .regs_adapt_rd_offset (ctx_offset),
      .adapt_regs_rd_word   (rd_adapt_word)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [           REG_W-1:0]            rd_global;
  logic [           REG_W-1:0]            rd_ctx;
  logic [           REG_W-1:0]            rd_state;
  logic [(2**CNT_INDEX_W)-1:0][REG_W-1:0] cnt_words;

  // Counter words padded to the index range. The spare words repeat the
  // last ones, so the select needs no gate for them.
  always_comb begin
    cnt_words[NCNT-1:0] = cnt_q;
    for (int n = NCNT; n < 2 ** CNT_INDEX_W; n++) begin
      cnt_words[n] = cnt_q[n-CNT_SPARE];
    end
  end

  always_comb begin
    rd_state        = '0;
    rd_state[1:0]   = chst_state[ctx_index];
    rd_state[5:4]   = chst_gen[ctx_index];
    rd_state[6]     = chst_fail_valid[ctx_index];
    rd_state[9:8]   = chst_fail_valid[ctx_index] ? chst_fail_gen[ctx_index] : '0;
    rd_state[23:16] = 8'(vin_regs_inflight[ctx_index]);
  end

  always_comb begin
    rd_global = '0;
    unique case (global_index)
      REG_ID:         rd_global = ID_VALUE;
      REG_BUILD:      rd_global = BUILD_VALUE;
      REG_LATENCY:    rd_global = LATENCY_VALUE;
      REG_STATUS:     rd_global = 32'(status_q);
      REG_IRQ_ENABLE: rd_global = 32'(irq_enable_q);
      REG_HOLD_LIMIT: rd_global = 32'(hold_limit_q);
      default: begin
        if (global_index >= REG_CNT_FIRST && global_index < REG_CNT_FIRST + REG_INDEX_W'(NCNT)) begin
          rd_global = cnt_words[CNT_INDEX_W'(global_index-REG_CNT_FIRST)];
        end
      end
    endcase
  end

  always_comb begin
    rd_ctx = '0;
    unique case (ctx_offset)
      CTX_MODE:        rd_ctx = rd_mode[ctx_index];
      CTX_N0:          rd_ctx = shadow[ctx_index].n0;
      CTX_LLR:         rd_ctx = rd_llr[ctx_index];
      CTX_LABEL0:      rd_ctx = rd_label0[ctx_index];
      CTX_LABEL1:      rd_ctx = rd_label1[ctx_index];
      CTX_STORE:       rd_ctx = rd_store[ctx_index];
      CTX_ARM:         rd_ctx = rd_arm[ctx_index];
      CTX_STATE:       rd_ctx = rd_state;
      CTX_SIGMA:       rd_ctx = rd_sigma[ctx_index];
      CTX_DERIVED:     rd_ctx = rd_derived[ctx_index];
      CTX_ACTIVE_MODE: rd_ctx = rd_active_mode[ctx_index];
      CTX_ACTIVE_N0:   rd_ctx = regs_mode_active[ctx_index].n0;
      CTX_CNT:         rd_ctx = cnt_ctx_q[ctx_index];
      CTX_NRX:         rd_ctx = rd_nrx[ctx_index];
      CTX_ACTIVE_NRX:  rd_ctx = rd_active_nrx[ctx_index];
      CTX_PRIOR_GAIN:  rd_ctx = rd_prior_gain[ctx_index];
      default:         rd_ctx = '0;
    endcase
  end

  always_comb begin
    rd_word = rd_global;
    if (addr_ctx) begin
      rd_word = rd_ctx;
    end else if (addr_adapt) begin
      rd_word = rd_adapt_word;
    end
  end

endmodule
