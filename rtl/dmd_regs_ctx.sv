// =============================================================================
// dmd_regs_ctx.sv : shadow and active mode registers of one context
// =============================================================================

module dmd_regs_ctx
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB write, already decoded to this context
    input  logic                 ctx_wr_en,
    input  logic                 ctx_adapt_wr_en,
    input  logic [REG_OFS_W-1:0] ctx_wr_offset,
    input  logic [    REG_W-1:0] ctx_wr_data,
    input  logic [    REG_W-1:0] ctx_wr_mask,
    output logic                 ctx_arm_refused,

    // N0, LLR and derived terms, at the end of their derivation
    input logic               ctx_n0_en,
    input logic [   N0_W-1:0] ctx_n0_value,
    input logic [SIGMA_W-1:0] ctx_n0_sigma,
    input logic [   SH_W-1:0] ctx_n0_ped_shift,
    input logic [  INV_W-1:0] ctx_n0_inv,
    input logic               ctx_llr_en,
    input logic [ GAIN_W-1:0] ctx_gain,

    // Commit or write error of this context
    input logic             ctx_event,
    input logic             ctx_event_commit,
    input logic [GEN_W-1:0] ctx_event_gen,

    // Modes
    output ctx_mode_t             ctx_mode_shadow,
    output ctx_mode_t             ctx_mode_active,
    output logic                  ctx_arm,
    output logic      [GEN_W-1:0] ctx_arm_gen,

    // Readback words
    output logic [REG_W-1:0] ctx_rd_mode,
    output logic [REG_W-1:0] ctx_rd_llr,
    output logic [REG_W-1:0] ctx_rd_label0,
    output logic [REG_W-1:0] ctx_rd_label1,
    output logic [REG_W-1:0] ctx_rd_store,
    output logic [REG_W-1:0] ctx_rd_arm,
    output logic [REG_W-1:0] ctx_rd_sigma,
    output logic [REG_W-1:0] ctx_rd_derived,
    output logic [REG_W-1:0] ctx_rd_active_mode,
    output logic [REG_W-1:0] ctx_rd_nrx,
    output logic [REG_W-1:0] ctx_rd_active_nrx,
    output logic [REG_W-1:0] ctx_rd_prior_gain,

    // Adaptive block readback: ADAPT, THRESH1 to THRESH3, BINS
    output logic [NBIN:0][REG_W-1:0] ctx_rd_adapt,
    output logic [NBIN:0][REG_W-1:0] ctx_rd_active_adapt
);

  // ---------------------------------------------------------------------------
  // Word offsets
  // ---------------------------------------------------------------------------
  localparam logic [REG_OFS_W-1:0] OFS_MODE = 4'h0;
  localparam logic [REG_OFS_W-1:0] OFS_LABEL0 = 4'h3;
  localparam logic [REG_OFS_W-1:0] OFS_LABEL1 = 4'h4;
  localparam logic [REG_OFS_W-1:0] OFS_STORE = 4'h5;
  localparam logic [REG_OFS_W-1:0] OFS_ARM = 4'h6;
  localparam logic [REG_OFS_W-1:0] OFS_NRX = 4'hD;

  // Adaptive block, shadow words
  localparam logic [REG_OFS_W-1:0] OFS_ADAPT = 4'h0;
  localparam logic [REG_OFS_W-1:0] OFS_THRESH1 = 4'h1;
  localparam logic [REG_OFS_W-1:0] OFS_BINS = 4'h4;
  localparam int WORD_ADAPT = 0;
  localparam int WORD_THRESH1 = 1;
  localparam int WORD_BINS = NBIN;

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int MODE_NSS_LSB = 0;
  localparam int MODE_MOD_LSB = 4;
  localparam int MODE_MOD_STEP = 4;
  localparam int MODE_K_LSB = 20;
  localparam int MODE_M_LSB = 25;
  localparam int LLR_SCALE_LSB = 0;
  localparam int LLR_CLIP_LSB = 8;
  localparam int LLR_EXT_BIT = 16;
  localparam int LABEL0_MAPS = REG_W / MAP_W;
  localparam int LABEL1_MAPS = LABEL_BITS - LABEL0_MAPS;
  localparam int LABEL1_INV_LSB = 16;
  localparam int STORE_BASE_LSB = 0;
  localparam int STORE_LENGTH_LSB = 16;

  // BINS holds one K and M pair per bin, ten bits apart
  localparam int BIN_FIELD_W = 10;
  localparam int BIN_M_LSB = 5;

  // ---------------------------------------------------------------------------
  // Reset mode
  // ---------------------------------------------------------------------------
  // The derived terms of N0 = 256 are SIGMA = 256, E = 8 and N0_INV = 2^16,
  // and with LLR_SCALE 16 the prior gain is 2^32 / 2^20.
  localparam ctx_mode_t MODE_RESET = '{
      adapt: '0,
      nss: NSS_W'(1),
      nrx: NRX_W'(NRX_MAX),
      mods: '0,
      k: K_W'(1),
      m: '0,
      n0: N0_W'(256),
      sigma: SIGMA_W'(256),
      ped_shift: SH_W'(4),
      n0_inv: INV_W'(65536),
      llr_scale: SCALE_W'(16),
      clip: CLIP_W'(127),
      ext: 1'b0,
      gain: GAIN_W'(4096),
      label_map: {
        MAP_W'(11),
        MAP_W'(10),
        MAP_W'(9),
        MAP_W'(8),
        MAP_W'(7),
        MAP_W'(6),
        MAP_W'(5),
        MAP_W'(4),
        MAP_W'(3),
        MAP_W'(2),
        MAP_W'(1),
        MAP_W'(0)
      },
      label_inv: '0,
      base: '0,
      length: LEN_W'(64)
  };

  ctx_mode_t             shadow_q;
  ctx_mode_t             active_q;
  logic                  arm_q;
  logic      [GEN_W-1:0] arm_gen_q;
  logic                  copy;

  // ---------------------------------------------------------------------------
  // Field packing
  // ---------------------------------------------------------------------------
  // The packer reads only the MODE fields of the struct
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [REG_W-1:0] pack_mode(ctx_mode_t mode);
    logic [REG_W-1:0] word;
    word = '0;
    word[MODE_NSS_LSB+:NSS_W] = mode.nss;
    for (int p = 0; p < $size(mode.mods); p++) begin
      word[MODE_MOD_LSB+MODE_MOD_STEP*p+:MOD_W] = mode.mods[p];
    end
    word[MODE_K_LSB+:K_W] = mode.k;
    word[MODE_M_LSB+:M_W] = mode.m;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NBIN:0][REG_W-1:0] pack_adapt(adapt_mode_t adapt);
    logic [NBIN:0][REG_W-1:0] words;
    words                = '0;
    words[WORD_ADAPT][0] = adapt.on;
    for (int b = 0; b < NBIN - 1; b++) begin
      words[WORD_THRESH1+b][THRESH_W-1:0]            = adapt.thresh[b];
      words[WORD_BINS][BIN_FIELD_W*b+:K_W]           = adapt.k[b];
      words[WORD_BINS][BIN_FIELD_W*b+BIN_M_LSB+:M_W] = adapt.m[b];
    end
    return words;
  endfunction

  assign ctx_rd_mode         = pack_mode(shadow_q);
  assign ctx_rd_active_mode  = pack_mode(active_q);
  assign ctx_rd_llr          = {15'd0, shadow_q.ext, 1'b0, shadow_q.clip, shadow_q.llr_scale};
  assign ctx_rd_label0       = shadow_q.label_map[7:0];
  assign ctx_rd_label1       = {4'd0, shadow_q.label_inv, shadow_q.label_map[11:8]};
  assign ctx_rd_store        = {4'd0, shadow_q.length, 5'd0, shadow_q.base};
  assign ctx_rd_arm          = {26'd0, arm_gen_q, 3'd0, arm_q};
  assign ctx_rd_sigma        = {12'd0, shadow_q.sigma};
  assign ctx_rd_derived      = {7'd0, shadow_q.n0_inv, 3'd0, shadow_q.ped_shift};
  assign ctx_rd_nrx          = {28'd0, shadow_q.nrx};
  assign ctx_rd_active_nrx   = {28'd0, active_q.nrx};
  assign ctx_rd_prior_gain   = {14'd0, shadow_q.gain};
  assign ctx_rd_adapt        = pack_adapt(shadow_q.adapt);
  assign ctx_rd_active_adapt = pack_adapt(active_q.adapt);

  // ---------------------------------------------------------------------------
  // Byte-merged write words
  // ---------------------------------------------------------------------------
  function automatic logic [REG_W-1:0] merge(logic [REG_W-1:0] old_word, logic [REG_W-1:0] new_word,
                                             logic [REG_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // Bits outside the listed fields of a merged word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REG_W-1:0] wr_mode;
  logic [REG_W-1:0] wr_llr;
  logic [REG_W-1:0] wr_label0;
  logic [REG_W-1:0] wr_label1;
  logic [REG_W-1:0] wr_store;
  logic [REG_W-1:0] wr_nrx;
  logic [NBIN:0][REG_W-1:0] wr_adapt;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_mode   = merge(ctx_rd_mode, ctx_wr_data, ctx_wr_mask);
  assign wr_llr    = merge(ctx_rd_llr, ctx_wr_data, ctx_wr_mask);
  assign wr_label0 = merge(ctx_rd_label0, ctx_wr_data, ctx_wr_mask);
  assign wr_label1 = merge(ctx_rd_label1, ctx_wr_data, ctx_wr_mask);
  assign wr_store  = merge(ctx_rd_store, ctx_wr_data, ctx_wr_mask);
  assign wr_nrx    = merge(ctx_rd_nrx, ctx_wr_data, ctx_wr_mask);

  for (genvar w = 0; w <= NBIN; w++) begin : g_wr_adapt
    assign wr_adapt[w] = merge(ctx_rd_adapt[w], ctx_wr_data, ctx_wr_mask);
  end

  // ---------------------------------------------------------------------------
  // Shadow
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= MODE_RESET;
    end else begin
      if (ctx_wr_en && ctx_wr_offset == OFS_MODE) begin
        shadow_q.nss <= wr_mode[MODE_NSS_LSB+:NSS_W];
        for (int p = 0; p < $size(shadow_q.mods); p++) begin
          shadow_q.mods[p] <= wr_mode[MODE_MOD_LSB+MODE_MOD_STEP*p+:MOD_W];
        end
        shadow_q.k <= wr_mode[MODE_K_LSB+:K_W];
        shadow_q.m <= wr_mode[MODE_M_LSB+:M_W];
      end
      if (ctx_wr_en && ctx_wr_offset == OFS_LABEL0) begin
        shadow_q.label_map[LABEL0_MAPS-1:0] <= wr_label0;
      end
      if (ctx_wr_en && ctx_wr_offset == OFS_LABEL1) begin
        shadow_q.label_map[LABEL_BITS-1:LABEL0_MAPS] <= wr_label1[LABEL1_MAPS*MAP_W-1:0];
        shadow_q.label_inv <= wr_label1[LABEL1_INV_LSB+:LABEL_BITS];
      end
      if (ctx_wr_en && ctx_wr_offset == OFS_STORE) begin
        shadow_q.base   <= wr_store[STORE_BASE_LSB+:ADDR_W];
        shadow_q.length <= wr_store[STORE_LENGTH_LSB+:LEN_W];
      end
      if (ctx_wr_en && ctx_wr_offset == OFS_NRX) begin
        shadow_q.nrx <= wr_nrx[NRX_W-1:0];
      end
      if (ctx_adapt_wr_en && ctx_wr_offset == OFS_ADAPT) begin
        shadow_q.adapt.on <= wr_adapt[WORD_ADAPT][0];
      end
      for (int b = 0; b < NBIN - 1; b++) begin
        if (ctx_adapt_wr_en && ctx_wr_offset == OFS_THRESH1 + REG_OFS_W'(b)) begin
          shadow_q.adapt.thresh[b] <= wr_adapt[WORD_THRESH1+b][THRESH_W-1:0];
        end
        if (ctx_adapt_wr_en && ctx_wr_offset == OFS_BINS) begin
          shadow_q.adapt.k[b] <= wr_adapt[WORD_BINS][BIN_FIELD_W*b+:K_W];
          shadow_q.adapt.m[b] <= wr_adapt[WORD_BINS][BIN_FIELD_W*b+BIN_M_LSB+:M_W];
        end
      end
      if (ctx_n0_en) begin
        shadow_q.n0        <= ctx_n0_value;
        shadow_q.sigma     <= ctx_n0_sigma;
        shadow_q.ped_shift <= ctx_n0_ped_shift;
        shadow_q.n0_inv    <= ctx_n0_inv;
        shadow_q.gain      <= ctx_gain;
      end

      // The request stays registered for the whole access, so the merge
      // of its last cycle is the merge of its decode cycle
      if (ctx_llr_en) begin
        shadow_q.llr_scale <= wr_llr[LLR_SCALE_LSB+:SCALE_W];
        shadow_q.clip      <= wr_llr[LLR_CLIP_LSB+:CLIP_W];
        shadow_q.ext       <= wr_llr[LLR_EXT_BIT];
        shadow_q.gain      <= ctx_gain;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arm and active copy
  // ---------------------------------------------------------------------------
  localparam logic [GEN_W-1:0] GEN_AHEAD_MIN = GEN_W'(1);
  localparam logic [GEN_W-1:0] GEN_AHEAD_MAX = GEN_W'(2);

  logic             last_valid_q;
  logic [GEN_W-1:0] last_gen_q;
  logic             last_valid;
  logic [GEN_W-1:0] last_gen;
  logic [GEN_W-1:0] wr_gen_ahead;
  logic [GEN_W-1:0] arm_gen_ahead;
  logic             arm_wr;
  logic             arm_keep;
  logic             arm_drop;

  // A commit or write error in the cycle of an ARM write is taken first, so
  // an ARM racing the commit of its own generation is refused as late.
  assign last_valid = last_valid_q || ctx_event;
  assign last_gen = ctx_event ? ctx_event_gen : last_gen_q;

  assign wr_gen_ahead = ctx_wr_data[5:4] - last_gen;
  assign ctx_arm_refused = ctx_wr_mask[0] && ctx_wr_data[0] && last_valid &&
      !(wr_gen_ahead >= GEN_AHEAD_MIN && wr_gen_ahead <= GEN_AHEAD_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_gen_q   <= '0;
    end else if (ctx_event) begin
      last_valid_q <= 1'b1;
      last_gen_q   <= ctx_event_gen;
    end
  end

  // The copy takes the shadow as it was before this cycle's APB write. An
  // armed generation that is no longer one or two ahead of the last write
  // is dropped, so it can never match a write four generations later.
  assign arm_gen_ahead = arm_gen_q - ctx_event_gen;
  assign arm_keep      = (arm_gen_ahead >= GEN_AHEAD_MIN) && (arm_gen_ahead <= GEN_AHEAD_MAX);
  assign copy          = ctx_event && ctx_event_commit && arm_q && (arm_gen_q == ctx_event_gen);
  assign arm_drop      = ctx_event && arm_q && !arm_keep;
  assign arm_wr        = ctx_wr_en && (ctx_wr_offset == OFS_ARM) && ctx_wr_mask[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q     <= 1'b0;
      arm_gen_q <= '0;
    end else begin
      if (arm_wr) begin
        arm_q     <= ctx_wr_data[0];
        arm_gen_q <= ctx_wr_data[5:4];
      end else if (arm_drop) begin
        arm_q     <= 1'b0;
        arm_gen_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= MODE_RESET;
    end else if (copy) begin
      active_q <= shadow_q;
    end
  end

  assign ctx_mode_shadow = shadow_q;
  assign ctx_mode_active = active_q;
  assign ctx_arm         = arm_q;
  assign ctx_arm_gen     = arm_gen_q;

endmodule
