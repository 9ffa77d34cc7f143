// =============================================================================
// chst_formal.sv : formal harness of the context states
// =============================================================================

module chst_formal
  import dmd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                tone_valid,
    input logic   [ CTX_W-1:0] tone_ctx,
    input logic                tone_last,
    input logic                qrd_chst_wr_valid,
    input logic   [ CTX_W-1:0] qrd_chst_wr_ctx,
    input logic   [ADDR_W-1:0] qrd_chst_wr_addr,
    input entry_t              qrd_chst_wr_entry,
    input logic   [  NCTX-1:0] chin_pending,
    input logic                chin_commit_valid,
    input logic   [ CTX_W-1:0] chin_commit_ctx,
    input logic   [ GEN_W-1:0] chin_commit_gen,
    input logic                chin_error_valid,
    input logic   [ CTX_W-1:0] chin_error_ctx,
    input logic   [ GEN_W-1:0] chin_error_gen,
    input logic                vin_chst_fail_valid,
    input logic   [ CTX_W-1:0] vin_chst_fail_ctx,
    input logic   [ GEN_W-1:0] vin_chst_fail_gen,
    input logic                vin_chst_rd_en,
    input logic   [ADDR_W-1:0] vin_chst_rd_addr
);

  localparam int CNT_W = 4;
  localparam int QRD_MAX = 12;

  logic                              qrd_chst_wr_last;
  entry_t                            chst_vin_rd_entry;
  ctx_state_e [ NCTX-1:0]            chst_state;
  logic       [ NCTX-1:0][GEN_W-1:0] chst_gen;
  logic       [ NCTX-1:0]            chst_fail_valid;
  logic       [ NCTX-1:0][GEN_W-1:0] chst_fail_gen;
  logic                              chst_regs_complete;

  dmd_chst u_dut (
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

  // ---------------------------------------------------------------------------
  // Start from reset, keep it released
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ---------------------------------------------------------------------------
  // Events of each context
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0] commit;
  logic [NCTX-1:0] error;
  logic [NCTX-1:0] hold_fail;
  logic [NCTX-1:0] push;
  logic [NCTX-1:0] store;

  for (genvar c = 0; c < NCTX; c++) begin : g_event
    assign commit[c]    = chin_commit_valid && (chin_commit_ctx == CTX_W'(c));
    assign error[c]     = chin_error_valid && (chin_error_ctx == CTX_W'(c));
    assign hold_fail[c] = vin_chst_fail_valid && (vin_chst_fail_ctx == CTX_W'(c));
    assign push[c]      = tone_valid && (tone_ctx == CTX_W'(c));
    assign store[c]     = qrd_chst_wr_valid && (qrd_chst_wr_ctx == CTX_W'(c));
  end

  // ---------------------------------------------------------------------------
  // Tones in the QR unit, per context, in order
  // ---------------------------------------------------------------------------
  // The channel input sends the tones of a committed write until its last tone
  // or an error. It commits only with no tone of the context in the QR unit,
  // which writes each context's tones in order and marks the write's last tone.
  logic [NCTX-1:0][CNT_W-1:0] tones_q;
  logic [NCTX-1:0]            open_q;
  logic [NCTX-1:0]            last_in_q;
  logic [NCTX-1:0]            dead_q;
  logic [NCTX-1:0]            stored_last_q;
  logic [NCTX-1:0]            last_store;
  logic [NCTX-1:0]            completion;

  for (genvar c = 0; c < NCTX; c++) begin : g_qrd
    assign last_store[c] = store[c] && (tones_q[c] == CNT_W'(1)) && last_in_q[c];
    assign completion[c] = last_store[c] && !dead_q[c] && !commit[c] && !error[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tones_q[c]       <= '0;
        open_q[c]        <= 1'b0;
        last_in_q[c]     <= 1'b0;
        dead_q[c]        <= 1'b0;
        stored_last_q[c] <= 1'b0;
      end else begin
        tones_q[c] <= tones_q[c] + CNT_W'(push[c]) - CNT_W'(store[c]);
        if (commit[c]) begin
          open_q[c]    <= 1'b1;
          last_in_q[c] <= 1'b0;
          dead_q[c]    <= 1'b0;
        end else begin
          if (error[c] || (push[c] && tone_last)) begin
            open_q[c] <= 1'b0;
          end
          if (push[c] && tone_last) begin
            last_in_q[c] <= 1'b1;
          end
          if (error[c]) begin
            dead_q[c] <= 1'b1;
          end
        end
        if (commit[c]) begin
          stored_last_q[c] <= 1'b0;
        end else if (completion[c]) begin
          stored_last_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    qrd_chst_wr_last = 1'b0;
    for (int c = 0; c < NCTX; c++) begin
      if (store[c]) begin
        qrd_chst_wr_last = last_store[c];
      end
    end
  end

  always_comb begin
    if (tone_valid) begin
      assume (open_q[tone_ctx] && !commit[tone_ctx] && !error[tone_ctx]);
    end
    for (int c = 0; c < NCTX; c++) begin
      if (commit[c]) begin
        assume (tones_q[c] == '0);
      end
      if (store[c]) begin
        assume (tones_q[c] != '0);
      end
      assume (tones_q[c] < CNT_W'(QRD_MAX));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference states from the interface document
  // ---------------------------------------------------------------------------
  ctx_state_e [NCTX-1:0]            ref_state_q;
  ctx_state_e [NCTX-1:0]            ref_view;
  logic       [NCTX-1:0]            event_prev_q;
  logic       [NCTX-1:0][GEN_W-1:0] ref_gen_q;
  logic       [NCTX-1:0]            ref_fail_q;
  logic       [NCTX-1:0][GEN_W-1:0] ref_fail_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state_q    <= {NCTX{CTX_EMPTY}};
      ref_gen_q      <= '0;
      ref_fail_q     <= '0;
      ref_fail_gen_q <= '0;
      event_prev_q   <= '0;
    end else begin
      event_prev_q <= commit | error;
      for (int c = 0; c < NCTX; c++) begin
        // Commit ahead of error ahead of completion
        if (commit[c]) begin
          ref_state_q[c] <= CTX_WRITE;
          ref_gen_q[c]   <= chin_commit_gen;
        end else if (error[c]) begin
          ref_state_q[c] <= CTX_EMPTY;
        end else if (completion[c] && (ref_state_q[c] == CTX_WRITE)) begin
          ref_state_q[c] <= CTX_READY;
        end

        // A commit clears the failed generation, a write error then a hold
        // expiry sets it
        if (commit[c]) begin
          ref_fail_q[c] <= 1'b0;
        end else if (error[c]) begin
          ref_fail_q[c]     <= 1'b1;
          ref_fail_gen_q[c] <= chin_error_gen;
        end else if (hold_fail[c] && !event_prev_q[c]) begin
          // an expiry that follows an event of its context was admitted in
          // the event's cycle, and the event takes it over
          ref_fail_q[c]     <= 1'b1;
          ref_fail_gen_q[c] <= vin_chst_fail_gen;
        end
      end
    end
  end

  // DRAIN is shown a cycle after the pending flag
  logic [NCTX-1:0] pend_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_prev_q <= '0;
    end else begin
      pend_prev_q <= chin_pending;
    end
  end

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      ref_view[c] = (ref_state_q[c] == CTX_READY && pend_prev_q[c]) ? CTX_DRAIN : ref_state_q[c];
    end
  end

  ctx_state_e [NCTX-1:0] dut_state;

  for (genvar c = 0; c < NCTX; c++) begin : g_dut_state
    assign dut_state[c] = u_dut.g_ctx[c].state_q;
  end

  // ---------------------------------------------------------------------------
  // Last-cycle events
  // ---------------------------------------------------------------------------
  logic       [ NCTX-1:0]            commit_q;
  logic       [ NCTX-1:0]            error_q;
  logic       [ NCTX-1:0]            commit_q2;
  logic       [ NCTX-1:0]            error_q2;
  logic       [ NCTX-1:0]            hold_fail_q;
  logic       [ NCTX-1:0]            completion_q;
  logic       [ NCTX-1:0]            last_store_q;
  logic       [ NCTX-1:0]            dead_store_q;
  logic       [ NCTX-1:0]            live_q;
  ctx_state_e [ NCTX-1:0]            state_q;
  logic       [ NCTX-1:0][GEN_W-1:0] gen_q;
  logic       [GEN_W-1:0]            commit_gen_q;
  logic       [GEN_W-1:0]            error_gen_q;
  logic       [GEN_W-1:0]            hold_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q     <= '0;
      error_q      <= '0;
      commit_q2    <= '0;
      error_q2     <= '0;
      hold_fail_q  <= '0;
      completion_q <= '0;
      last_store_q <= '0;
      dead_store_q <= '0;
      live_q       <= '0;
      state_q      <= {NCTX{CTX_EMPTY}};
      gen_q        <= '0;
      commit_gen_q <= '0;
      error_gen_q  <= '0;
      hold_gen_q   <= '0;
    end else begin
      commit_q     <= commit;
      error_q      <= error;
      commit_q2    <= commit_q;
      error_q2     <= error_q;
      hold_fail_q  <= hold_fail;
      last_store_q <= last_store & ~commit & ~error;
      dead_store_q <= store & dead_q;
      state_q      <= chst_state;
      gen_q        <= chst_gen;
      commit_gen_q <= chin_commit_gen;
      error_gen_q  <= chin_error_gen;
      hold_gen_q   <= vin_chst_fail_gen;
      for (int c = 0; c < NCTX; c++) begin
        live_q[c]       <= (chst_state[c] == CTX_READY) || (chst_state[c] == CTX_DRAIN);
        completion_q[c] <= completion[c] && (chst_state[c] == CTX_WRITE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        // Exactly one state per context, the one the document's rules give,
        // untouched by the events of other contexts
        assert (chst_state[c] == ref_view[c]);
        assert (chst_gen[c] == ref_gen_q[c]);
        assert (chst_fail_valid[c] == ref_fail_q[c]);
        if (ref_fail_q[c]) begin
          assert (chst_fail_gen[c] == ref_fail_gen_q[c]);
        end
        assert ((chst_state[c] == CTX_DRAIN) == ((dut_state[c] == CTX_READY) && pend_prev_q[c]));

        // Commit ahead of error ahead of completion
        if (commit_q[c]) begin
          assert (chst_state[c] == CTX_WRITE);
          assert (chst_gen[c] == commit_gen_q);
        end
        if (error_q[c] && !commit_q[c]) begin
          assert (chst_state[c] == CTX_EMPTY);
          assert (chst_fail_valid[c] && chst_fail_gen[c] == error_gen_q);
        end
        if (completion_q[c]) begin
          assert (chst_state[c] == CTX_READY || chst_state[c] == CTX_DRAIN);
        end

        // READY only after the last tone of the committed write is stored
        if (!live_q[c] && (chst_state[c] == CTX_READY || chst_state[c] == CTX_DRAIN)) begin
          assert (completion_q[c]);
        end
        if (chst_state[c] == CTX_READY || chst_state[c] == CTX_DRAIN) begin
          assert (stored_last_q[c]);
        end

        // A tone of a failed write changes no state
        if (dead_store_q[c] && !commit_q[c] && !error_q[c]) begin
          assert (chst_state[c] == state_q[c] || chst_state[c] == CTX_DRAIN
                  || state_q[c] == CTX_DRAIN);
          assert (chst_gen[c] == gen_q[c]);
        end

        // A commit clears the failed generation, even beside a hold expiry
        if (commit_q[c]) begin
          assert (!chst_fail_valid[c]);
        end
        if (hold_fail_q[c] && !commit_q[c] && !error_q[c] && !commit_q2[c] && !error_q2[c]) begin
          assert (chst_fail_valid[c] && chst_fail_gen[c] == hold_gen_q);
        end
      end

      // One completion event per completed write
      assert (chst_regs_complete == (completion_q != '0));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that close the induction
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        assert (dut_state[c] == ref_state_q[c]);
        if (open_q[c] || (tones_q[c] != '0 && !dead_q[c])) begin
          assert (ref_state_q[c] == CTX_WRITE);
        end
        if (dead_q[c] || (!open_q[c] && tones_q[c] == '0 && !stored_last_q[c])) begin
          assert (ref_state_q[c] != CTX_READY);
        end
        if (ref_state_q[c] == CTX_WRITE) begin
          assert (!dead_q[c]);
          assert (!stored_last_q[c]);
          assert (open_q[c] || (tones_q[c] != '0 && last_in_q[c]));
        end
        if (open_q[c]) begin
          assert (!last_in_q[c]);
        end
        if (ref_state_q[c] == CTX_READY) begin
          assert (stored_last_q[c]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (chst_state[0] == CTX_READY);
      cover (chst_state[1] == CTX_DRAIN);
      cover (dead_store_q[2] && chst_state[2] == CTX_EMPTY);
      cover (commit_q[3] && error_q[3]);
      cover (commit_q[0] && hold_fail_q[0]);
      cover (commit_q2[1] && hold_fail_q[1] && !commit_q[1]);
    end
  end

endmodule
