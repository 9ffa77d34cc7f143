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
    input logic                             irq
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

endmodule

bind dmd_regs dmd_regs_chk u_dmd_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .regs_mode_shadow  (regs_mode_shadow),
    .regs_mode_active  (regs_mode_active),
    .regs_arm          (regs_arm),
    .regs_arm_gen      (regs_arm_gen),
    .regs_chin_busy    (regs_chin_busy),
    .chin_commit_valid (chin_commit_valid),
    .chin_commit_ctx   (chin_commit_ctx),
    .chin_commit_gen   (chin_commit_gen),
    .chin_regs_err_chan(chin_regs_err_chan),
    .chin_regs_err_mode(chin_regs_err_mode),
    .status_q          (status_q),
    .irq_enable_q      (irq_enable_q),
    .irq               (irq)
);
