// =============================================================================
// dmd_chst_formal_chk.sv : formal context state properties for simulation
// =============================================================================

module dmd_chst_formal_chk
  import dmd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              qrd_chst_wr_valid,
    input logic       [CTX_W-1:0]            qrd_chst_wr_ctx,
    input logic                              qrd_chst_wr_last,
    input logic       [ NCTX-1:0]            chin_pending,
    input logic                              chin_commit_valid,
    input logic       [CTX_W-1:0]            chin_commit_ctx,
    input logic                              chin_error_valid,
    input logic       [CTX_W-1:0]            chin_error_ctx,
    input logic                              vin_chst_fail_valid,
    input logic       [CTX_W-1:0]            vin_chst_fail_ctx,
    input logic       [GEN_W-1:0]            vin_chst_fail_gen,
    input ctx_state_e [ NCTX-1:0]            chst_state,
    input logic       [ NCTX-1:0][GEN_W-1:0] chst_gen,
    input logic       [ NCTX-1:0]            chst_fail_valid,
    input logic       [ NCTX-1:0][GEN_W-1:0] chst_fail_gen,
    input logic                              chst_regs_complete
);

  logic [NCTX-1:0] commit;
  logic [NCTX-1:0] error;
  logic [NCTX-1:0] hold_fail;
  logic [NCTX-1:0] last_store;
  logic [NCTX-1:0] live;
  logic [NCTX-1:0] completion;
  logic [NCTX-1:0] stored_last_q;
  logic [NCTX-1:0] completion_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    assign commit[c] = chin_commit_valid && (chin_commit_ctx == CTX_W'(c));
    assign error[c] = chin_error_valid && (chin_error_ctx == CTX_W'(c));
    assign hold_fail[c] = vin_chst_fail_valid && (vin_chst_fail_ctx == CTX_W'(c));
    assign last_store[c] = qrd_chst_wr_valid && qrd_chst_wr_last && (qrd_chst_wr_ctx == CTX_W'(c));
    assign live[c] = (chst_state[c] == CTX_READY) || (chst_state[c] == CTX_DRAIN);
    assign completion[c] = last_store[c] && (chst_state[c] == CTX_WRITE) && !commit[c] && !error[c];

    // Last tone of the committed write stored since the commit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_last_q[c] <= 1'b0;
      end else if (commit[c]) begin
        stored_last_q[c] <= 1'b0;
      end else if (completion[c]) begin
        stored_last_q[c] <= 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // One state, entered by the rules
    // -------------------------------------------------------------------------
    a_one_state :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        chst_state[c]
    ) && $onehot(
        {(chst_state[c] == CTX_EMPTY),
        (chst_state[c] == CTX_READY), (chst_state[c] == CTX_DRAIN), (chst_state[c] == CTX_WRITE)}
    ));

    a_ready_after_completion :
    assert property (@(posedge clk) disable iff (!rst_n) (!live[c] ##1 live[c]) |-> $past(
        completion[c]
    ));

    a_ready_stored_last :
    assert property (@(posedge clk) disable iff (!rst_n) live[c] |-> stored_last_q[c]);

    a_failed_tone_no_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        (last_store[c] && (chst_state[c] == CTX_EMPTY) && !commit[c] && !error[c]) |=>
        (chst_state[c] == CTX_EMPTY));

    a_gen_at_commit :
    assert property (@(posedge clk) disable iff (!rst_n) !commit[c] |=> $stable(chst_gen[c]));

    a_write_only_by_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!commit[c] && (chst_state[c] != CTX_WRITE)) |=> (chst_state[c] != CTX_WRITE));

    a_hold_fail :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hold_fail[c] && !commit[c] && !error[c] && !$past(
        commit[c] || error[c]
    )) |=> (chst_fail_valid[c] && (chst_fail_gen[c] == $past(
        vin_chst_fail_gen
    ))));

    a_fail_set_by_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!chst_fail_valid[c] && !error[c] && !hold_fail[c]) |=> !chst_fail_valid[c]);

    a_drain_is_ready_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chst_state[c] == CTX_DRAIN) |-> chin_pending[c]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_q <= '0;
    end else begin
      completion_q <= completion;
    end
  end

  // ---------------------------------------------------------------------------
  // One completion event per completed write
  // ---------------------------------------------------------------------------
  a_complete_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (completion != '0) |=> chst_regs_complete);

  a_complete_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (completion == '0) |=> !chst_regs_complete);

endmodule

bind dmd_chst dmd_chst_formal_chk u_dmd_chst_formal_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .qrd_chst_wr_valid     (qrd_chst_wr_valid),
    .qrd_chst_wr_ctx       (qrd_chst_wr_ctx),
    .qrd_chst_wr_last      (qrd_chst_wr_last),
    .chin_pending          (chin_pending),
    .chin_commit_valid     (chin_commit_valid),
    .chin_commit_ctx       (chin_commit_ctx),
    .chin_error_valid      (chin_error_valid),
    .chin_error_ctx        (chin_error_ctx),
    .vin_chst_fail_valid   (vin_chst_fail_valid),
    .vin_chst_fail_ctx     (vin_chst_fail_ctx),
    .vin_chst_fail_gen     (vin_chst_fail_gen),
    .chst_state            (chst_state),
    .chst_gen              (chst_gen),
    .chst_fail_valid       (chst_fail_valid),
    .chst_fail_gen         (chst_fail_gen),
    .chst_regs_complete    (chst_regs_complete)
);
