// =============================================================================
// dmd_regs_chk.sv : assertions of the register block
// =============================================================================

module dmd_regs_chk
  import dmd_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pwrite,
    input logic      [     11:0]            apb_paddr,
    input logic      [     31:0]            apb_pwdata,
    input logic      [      3:0]            apb_pstrb,
    input logic      [     31:0]            apb_prdata,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    input ctx_mode_t [ NCTX-1:0]            regs_mode_shadow,
    input ctx_mode_t [ NCTX-1:0]            regs_mode_active,
    input logic      [ NCTX-1:0]            regs_arm,
    input logic      [ NCTX-1:0][GEN_W-1:0] regs_arm_gen,
    input logic                             regs_chin_busy,
    input logic                             chin_commit_valid,
    input logic      [CTX_W-1:0]            chin_commit_ctx,
    input logic      [GEN_W-1:0]            chin_commit_gen,
    input logic                             chin_regs_err_chan,
    input logic                             chin_regs_err_mode,
    input logic      [      6:0]            status_q,
    input logic      [      6:0]            irq_enable_q,
    input logic                             irq,

    // Bin counts and their events
    input logic                             out_regs_detected,
    input logic [CTX_W-1:0]                 out_regs_detected_ctx,
    input logic [BIN_W-1:0]                 out_regs_detected_bin,
    input logic [ NCTX-1:0][NBIN-1:0][31:0] cnt_bin_q
);

  localparam int ACCESS_WAIT = 2;
  localparam int N0_WAIT = 77;
  localparam int LLR_WAIT = 41;

  // ---------------------------------------------------------------------------
  // APB protocol
  // ---------------------------------------------------------------------------
  // The host keeps the access stable while PREADY is low
  property p_apb_hold;
    @(posedge clk) disable iff (!rst_n)
    (apb_psel && apb_penable && !apb_pready) |=>
        (apb_psel && apb_penable && $stable(
        apb_paddr
    ) && $stable(
        apb_pwrite
    ) && $stable(
        apb_pwdata
    ));
  endproperty
  a_apb_hold :
  assert property (p_apb_hold);

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // A register whose reset is already low at time zero keeps its start value
  // up to the first edge in simulation, so this check starts at the second.
  logic powered_up;

  initial begin
    powered_up = 1'b0;
    @(posedge clk);
    powered_up = 1'b1;
  end

  a_ready_access :
  assert property (@(posedge clk) (powered_up && apb_pready) |-> (apb_psel && apb_penable && rst_n));

  // Every access is answered from registers, never in its first two cycles
  a_access_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_psel && apb_penable && !$past(
      apb_psel && apb_penable
  )) |-> !apb_pready ##1 !apb_pready);

  // ---------------------------------------------------------------------------
  // Wait states
  // ---------------------------------------------------------------------------
  int wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 0;
    end else if (apb_psel && apb_penable && !apb_pready) begin
      wait_q <= wait_q + 1;
    end else begin
      wait_q <= 0;
    end
  end

  logic n0_write;
  logic llr_write;
  assign n0_write  = apb_pwrite && (apb_paddr[11:8] == 4'h1) && (apb_paddr[5:0] == 6'h04);
  assign llr_write = apb_pwrite && (apb_paddr[11:8] == 4'h1) && (apb_paddr[5:0] == 6'h08);

  a_n0_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && n0_write && !apb_pslverr) |-> (wait_q == N0_WAIT));

  a_llr_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && llr_write) |-> (wait_q == LLR_WAIT && !apb_pslverr));

  a_plain_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && !(n0_write && !apb_pslverr) && !llr_write) |-> (wait_q == ACCESS_WAIT));

  // ---------------------------------------------------------------------------
  // Prior gain of the shadow, by division
  // ---------------------------------------------------------------------------
  localparam longint GAIN_MAX = (64'd1 << GAIN_W) - 1;

  function automatic logic [GAIN_W-1:0] gain_of(logic [INV_W-1:0] inv, logic [SCALE_W-1:0] scale);
    longint factor;
    longint quotient;
    factor = longint'(inv) * longint'(scale);
    if (factor == 0) return GAIN_W'(GAIN_MAX);
    quotient = (64'd1 << 32) / factor;
    return GAIN_W'((quotient > GAIN_MAX) ? GAIN_MAX : quotient);
  endfunction

  // ---------------------------------------------------------------------------
  // Modes and interrupt
  // ---------------------------------------------------------------------------
  logic      [NCTX-1:0] copy;
  logic      [NCTX-1:0] copy_q;
  ctx_mode_t [NCTX-1:0] shadow_q;
  ctx_mode_t [NCTX-1:0] active_q;
  logic                 irq_exp_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_copy
    assign copy[c] = chin_commit_valid && (chin_commit_ctx == CTX_W'(c)) && regs_arm[c]
        && (regs_arm_gen[c] == chin_commit_gen);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q    <= '0;
      irq_exp_q <= 1'b0;
    end else begin
      copy_q    <= copy;
      irq_exp_q <= |(status_q & irq_enable_q);
    end
  end

  always_ff @(posedge clk) begin
    shadow_q <= regs_mode_shadow;
    active_q <= regs_mode_active;
  end

  // ---------------------------------------------------------------------------
  // A set ARM is one or two generations ahead of the last write
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0]            last_valid_q;
  logic [NCTX-1:0][GEN_W-1:0] last_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
      last_gen_q   <= '0;
    end else if (chin_commit_valid || chin_regs_err_chan || chin_regs_err_mode) begin
      last_valid_q[chin_commit_ctx] <= 1'b1;
      last_gen_q[chin_commit_ctx]   <= chin_commit_gen;
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_arm
    logic [GEN_W-1:0] ahead;
    assign ahead = regs_arm_gen[c] - last_gen_q[c];

    a_arm_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        (regs_arm[c] && last_valid_q[c]) |-> (ahead == GEN_W'(1) || ahead == GEN_W'(2)));
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        copy_q[c] |-> (regs_mode_active[c] == shadow_q[c]));

    a_n0_floor :
    assert property (@(posedge clk) disable iff (!rst_n) regs_mode_shadow[c].n0 >= N0_MIN);

    // N0, LLR and their derived terms land at the edge that ends the last
    // wait state, so a new value is first seen with PREADY
    a_derived_at_ready :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        {
          regs_mode_shadow[c].n0,
          regs_mode_shadow[c].n0_inv,
          regs_mode_shadow[c].llr_scale,
          regs_mode_shadow[c].clip,
          regs_mode_shadow[c].ext,
          regs_mode_shadow[c].gain
        }
    ) |-> apb_pready);

    a_gain :
    assert property (@(posedge clk) disable iff (!rst_n) regs_mode_shadow[c].gain == gain_of(
        regs_mode_shadow[c].n0_inv, regs_mode_shadow[c].llr_scale
    ));
  end

  // The channel input decides a commit on the shadow and ARM of the cycle
  // before, so they change only at the end of a flagged cycle or an event
  a_mode_change_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!regs_chin_busy && !chin_commit_valid && !chin_regs_err_chan && !chin_regs_err_mode) |=>
      ($stable(
      regs_mode_shadow
  ) && $stable(
      regs_arm
  ) && $stable(
      regs_arm_gen
  )));

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (irq == $past(
      |(status_q & irq_enable_q)
  )));

  // ---------------------------------------------------------------------------
  // Adaptive block
  // ---------------------------------------------------------------------------
  localparam logic [3:0] ADAPT_PAGE = 4'h2;
  localparam int ADAPT_SHADOW_WORDS = NBIN + 1;
  localparam int ADAPT_MAPPED_WORDS = 2 * ADAPT_SHADOW_WORDS + NBIN;
  localparam logic [11:0] CTRL_ADDR = 12'h00C;

  // Word of the block as the register map lays it out, written apart from
  // the packing in the design
  function automatic logic [31:0] adapt_word(adapt_mode_t adapt, int offset);
    logic [31:0] word;
    word = '0;
    if (offset == 0) begin
      word[0] = adapt.on;
    end else if (offset <= NBIN - 1) begin
      word[THRESH_W-1:0] = adapt.thresh[offset-1];
    end else if (offset == NBIN) begin
      word[4:0]   = adapt.k[0];
      word[8:5]   = adapt.m[0];
      word[14:10] = adapt.k[1];
      word[18:15] = adapt.m[1];
      word[24:20] = adapt.k[2];
      word[28:25] = adapt.m[2];
    end
    return word;
  endfunction

  function automatic logic adapt_bins_ok(ctx_mode_t mode);
    logic ok;
    ok = 1'b1;
    for (int b = 0; b < NBIN - 1; b++) begin
      if (mode.adapt.k[b] == '0 || int'(mode.adapt.k[b]) > K_MAX) ok = 1'b0;
      if (int'(mode.adapt.m[b]) > 2 * int'(mode.nss)) ok = 1'b0;
    end
    return ok;
  endfunction

  logic             adapt_access;
  logic [CTX_W-1:0] adapt_ctx;
  int               adapt_offset;
  logic             adapt_shadow_word;
  logic             adapt_done_write;
  logic [     31:0] adapt_expect;
  logic [     31:0] adapt_field_mask;
  logic [     31:0] adapt_shadow_now;
  logic [     31:0] adapt_strobe_mask;
  logic             clear_seen;

  assign adapt_access = (apb_paddr[11:8] == ADAPT_PAGE) && (apb_paddr[1:0] == 2'b00);
  assign adapt_ctx = apb_paddr[7:6];
  assign adapt_offset = int'(apb_paddr[5:2]);
  assign adapt_shadow_word = adapt_access && (adapt_offset < ADAPT_SHADOW_WORDS);
  assign adapt_done_write = apb_pready && apb_pwrite && !apb_pslverr;
  assign adapt_field_mask = adapt_word('1, adapt_offset);
  assign adapt_shadow_now = adapt_word(regs_mode_shadow[adapt_ctx].adapt, adapt_offset);
  assign clear_seen = adapt_done_write && (apb_paddr == CTRL_ADDR) && apb_pwdata[0] && apb_pstrb[0];

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign adapt_strobe_mask[8*b+:8] = {8{apb_pstrb[b]}};
  end

  // Value that a read of the current address returns from cycle 2
  always_comb begin
    adapt_expect = '0;
    if (adapt_offset < ADAPT_SHADOW_WORDS) begin
      adapt_expect = adapt_shadow_now;
    end else if (adapt_offset < 2 * ADAPT_SHADOW_WORDS) begin
      adapt_expect =
          adapt_word(regs_mode_active[adapt_ctx].adapt, adapt_offset - ADAPT_SHADOW_WORDS);
    end else if (adapt_offset < ADAPT_MAPPED_WORDS) begin
      adapt_expect = cnt_bin_q[adapt_ctx][adapt_offset-2*ADAPT_SHADOW_WORDS];
    end
  end

  a_adapt_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && adapt_access && adapt_offset >= ADAPT_MAPPED_WORDS) |->
      (apb_pslverr && apb_prdata == '0));

  a_adapt_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && apb_pwrite && adapt_access && adapt_offset >= ADAPT_SHADOW_WORDS) |->
      apb_pslverr);

  a_adapt_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && adapt_access && adapt_offset < ADAPT_MAPPED_WORDS &&
      !(apb_pwrite && adapt_offset >= ADAPT_SHADOW_WORDS)) |-> !apb_pslverr);

  a_adapt_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_pready && !apb_pwrite && adapt_access) |-> (apb_prdata == $past(
      adapt_expect
  )));

  // The write lands at the edge that ends cycle 2, so cycle 3 shows the
  // merge of the old word with the strobed bytes
  a_adapt_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adapt_done_write && adapt_shadow_word) |->
      (adapt_shadow_now == ((($past(
      adapt_shadow_now
  ) & ~adapt_strobe_mask) | (apb_pwdata & adapt_strobe_mask)) & adapt_field_mask)));

  for (genvar c = 0; c < NCTX; c++) begin : g_adapt
    a_adapt_shadow_by_write :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_mode_shadow[c].adapt
    ) |-> (adapt_done_write && adapt_shadow_word && adapt_ctx == CTX_W'(c)));

    a_adapt_active_at_copy :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        regs_mode_active[c].adapt
    ) |-> $past(
        copy[c]
    ));

    // Only a commit that passed the mode check sets the active fields
    a_adapt_active_checked :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_mode_active[c].adapt.on |-> adapt_bins_ok(
        regs_mode_active[c]
    ));

    a_adapt_reset :
    assert property (@(posedge clk) (powered_up && !rst_n) |->
        (regs_mode_shadow[c].adapt == '0 && regs_mode_active[c].adapt == '0 &&
        cnt_bin_q[c] == '0));
  end

  // ---------------------------------------------------------------------------
  // Bin counts
  // ---------------------------------------------------------------------------
  // An event seen in cycle t shows in the count in cycle t + 2. A CNT_CLEAR
  // completing in cycle t clears the count in cycle t + 1, over any event.
  logic [NCTX-1:0][NBIN-1:0]       bin_seen_q;
  logic [NCTX-1:0][NBIN-1:0]       bin_seen_qq;
  logic                            clear_seen_q;
  logic [NCTX-1:0][NBIN-1:0][31:0] cnt_bin_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_seen_q     <= '0;
      bin_seen_qq    <= '0;
      clear_seen_q   <= 1'b0;
      cnt_bin_prev_q <= '0;
    end else begin
      for (int c = 0; c < NCTX; c++) begin
        for (int b = 0; b < NBIN; b++) begin
          bin_seen_q[c][b] <= out_regs_detected && (out_regs_detected_ctx == CTX_W'(c)) &&
              (out_regs_detected_bin == BIN_W'(b));
        end
      end
      bin_seen_qq    <= bin_seen_q;
      clear_seen_q   <= clear_seen;
      cnt_bin_prev_q <= cnt_bin_q;
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_cnt_bin
    for (genvar b = 0; b < NBIN; b++) begin : g_bin
      a_cnt_bin :
      assert property (@(posedge clk) disable iff (!rst_n)
          cnt_bin_q[c][b] == (clear_seen_q ? 32'd0 :
          cnt_bin_prev_q[c][b] + 32'(bin_seen_qq[c][b])));
    end
  end

endmodule

bind dmd_regs dmd_regs_chk u_dmd_regs_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata           (apb_pwdata),
    .apb_pstrb            (apb_pstrb),
    .apb_prdata           (apb_prdata),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .regs_mode_shadow     (regs_mode_shadow),
    .regs_mode_active     (regs_mode_active),
    .regs_arm             (regs_arm),
    .regs_arm_gen         (regs_arm_gen),
    .regs_chin_busy       (regs_chin_busy),
    .chin_commit_valid    (chin_commit_valid),
    .chin_commit_ctx      (chin_commit_ctx),
    .chin_commit_gen      (chin_commit_gen),
    .chin_regs_err_chan   (chin_regs_err_chan),
    .chin_regs_err_mode   (chin_regs_err_mode),
    .status_q             (status_q),
    .irq_enable_q         (irq_enable_q),
    .irq                  (irq),
    .out_regs_detected    (out_regs_detected),
    .out_regs_detected_ctx(out_regs_detected_ctx),
    .out_regs_detected_bin(out_regs_detected_bin),
    .cnt_bin_q            (u_adapt.cnt_bin_q)
);
