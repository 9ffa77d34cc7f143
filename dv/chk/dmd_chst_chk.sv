// =============================================================================
// dmd_chst_chk.sv : assertions of the channel store
// =============================================================================

module dmd_chst_chk
  import dmd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               qrd_chst_wr_valid,
    input logic       [ CTX_W-1:0]            qrd_chst_wr_ctx,
    input logic       [ADDR_W-1:0]            qrd_chst_wr_addr,
    input logic                               qrd_chst_wr_last,
    input logic       [  NCTX-1:0]            chin_pending,
    input logic                               chin_commit_valid,
    input logic       [ CTX_W-1:0]            chin_commit_ctx,
    input logic       [ GEN_W-1:0]            chin_commit_gen,
    input logic                               chin_error_valid,
    input logic       [ CTX_W-1:0]            chin_error_ctx,
    input logic       [ GEN_W-1:0]            chin_error_gen,
    input logic                               vin_chst_fail_valid,
    input logic       [ CTX_W-1:0]            vin_chst_fail_ctx,
    input logic                               vin_chst_rd_en,
    input logic       [ADDR_W-1:0]            vin_chst_rd_addr,
    input ctx_state_e [  NCTX-1:0]            chst_state,
    input logic       [  NCTX-1:0][GEN_W-1:0] chst_gen,
    input logic       [  NCTX-1:0]            chst_fail_valid,
    input logic       [  NCTX-1:0][GEN_W-1:0] chst_fail_gen,
    input logic                               chst_regs_complete
);

  // ---------------------------------------------------------------------------
  // Store ports
  // ---------------------------------------------------------------------------
  a_wr_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_chst_wr_valid |-> (int'(qrd_chst_wr_addr) < TONES));

  a_rd_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      vin_chst_rd_en |-> (int'(vin_chst_rd_addr) < TONES));

  // ---------------------------------------------------------------------------
  // State process
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0] commit;
  logic [NCTX-1:0] error;
  logic [NCTX-1:0] done;
  logic [NCTX-1:0] commit_q;
  logic [NCTX-1:0] error_q;
  logic [NCTX-1:0] complete_q;
  logic [GEN_W-1:0] commit_gen_q;
  logic [GEN_W-1:0] error_gen_q;
  logic wr_last_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_event
    assign commit[c] = chin_commit_valid && (chin_commit_ctx == CTX_W'(c));
    assign error[c]  = chin_error_valid && (chin_error_ctx == CTX_W'(c));
    assign done[c]   = qrd_chst_wr_valid && qrd_chst_wr_last && (qrd_chst_wr_ctx == CTX_W'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q     <= '0;
      error_q      <= '0;
      complete_q   <= '0;
      commit_gen_q <= '0;
      error_gen_q  <= '0;
      wr_last_q    <= 1'b0;
    end else begin
      commit_q     <= commit;
      error_q      <= error & ~commit;
      commit_gen_q <= chin_commit_gen;
      error_gen_q  <= chin_error_gen;
      wr_last_q    <= qrd_chst_wr_valid && qrd_chst_wr_last;
      for (int c = 0; c < NCTX; c++) begin
        complete_q[c] <= done[c] && !commit[c] && !error[c] && (chst_state[c] == CTX_WRITE);
      end
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_q[c] |-> (chst_state[c] == CTX_WRITE && chst_gen[c] == commit_gen_q
                         && !chst_fail_valid[c]));

    a_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_q[c] |-> (chst_state[c] == CTX_EMPTY && chst_fail_valid[c]
                        && chst_fail_gen[c] == error_gen_q));

    a_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        complete_q[c] |-> (chst_state[c] == CTX_READY || chst_state[c] == CTX_DRAIN));

    a_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chst_state[c] == CTX_DRAIN) |-> chin_pending[c]);

    // A hold expiry admitted in the cycle of a commit or error of its
    // context arrives a cycle later and leaves the failed generation alone
    a_expiry_after_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        (vin_chst_fail_valid && vin_chst_fail_ctx == CTX_W'(c) && $past(
        commit[c] || error[c]
    ) && !commit[c] && !error[c]) |=> (chst_fail_valid[c] == $past(
        chst_fail_valid[c]
    ) && chst_fail_gen[c] == $past(
        chst_fail_gen[c]
    )));

    a_no_commit_at_done :
    assert property (@(posedge clk) disable iff (!rst_n) !(commit[c] && done[c]));
  end

  a_complete_event :
  assert property (@(posedge clk) disable iff (!rst_n) chst_regs_complete |-> $past(
      qrd_chst_wr_valid && qrd_chst_wr_last
  ));

endmodule

bind dmd_chst dmd_chst_chk u_dmd_chst_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .qrd_chst_wr_valid  (qrd_chst_wr_valid),
    .qrd_chst_wr_ctx    (qrd_chst_wr_ctx),
    .qrd_chst_wr_addr   (qrd_chst_wr_addr),
    .qrd_chst_wr_last   (qrd_chst_wr_last),
    .chin_pending       (chin_pending),
    .chin_commit_valid  (chin_commit_valid),
    .chin_commit_ctx    (chin_commit_ctx),
    .chin_commit_gen    (chin_commit_gen),
    .chin_error_valid   (chin_error_valid),
    .chin_error_ctx     (chin_error_ctx),
    .chin_error_gen     (chin_error_gen),
    .vin_chst_fail_valid(vin_chst_fail_valid),
    .vin_chst_fail_ctx  (vin_chst_fail_ctx),
    .vin_chst_rd_en     (vin_chst_rd_en),
    .vin_chst_rd_addr   (vin_chst_rd_addr),
    .chst_state         (chst_state),
    .chst_gen           (chst_gen),
    .chst_fail_valid    (chst_fail_valid),
    .chst_fail_gen      (chst_fail_gen),
    .chst_regs_complete (chst_regs_complete)
);
