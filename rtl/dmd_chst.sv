// =============================================================================
// dmd_chst.sv : channel store and per-context states
// =============================================================================

module dmd_chst
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Store writes from the QR unit
    input logic                qrd_chst_wr_valid,
    input logic   [ CTX_W-1:0] qrd_chst_wr_ctx,
    input logic   [ADDR_W-1:0] qrd_chst_wr_addr,
    input logic                qrd_chst_wr_last,
    input entry_t              qrd_chst_wr_entry,

    // Channel write events
    input logic [ NCTX-1:0] chin_pending,
    input logic             chin_commit_valid,
    input logic [CTX_W-1:0] chin_commit_ctx,
    input logic [GEN_W-1:0] chin_commit_gen,
    input logic             chin_error_valid,
    input logic [CTX_W-1:0] chin_error_ctx,
    input logic [GEN_W-1:0] chin_error_gen,

    // Hold expiry
    input logic             vin_chst_fail_valid,
    input logic [CTX_W-1:0] vin_chst_fail_ctx,
    input logic [GEN_W-1:0] vin_chst_fail_gen,

    // Store read
    input  logic                vin_chst_rd_en,
    input  logic   [ADDR_W-1:0] vin_chst_rd_addr,
    output entry_t              chst_vin_rd_entry,

    // Context states
    output ctx_state_e [NCTX-1:0]            chst_state,
    output logic       [NCTX-1:0][GEN_W-1:0] chst_gen,
    output logic       [NCTX-1:0]            chst_fail_valid,
    output logic       [NCTX-1:0][GEN_W-1:0] chst_fail_gen,
    output logic                             chst_regs_complete
);

  localparam int STORE_AW = $clog2(TONES);

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  // Addresses are below TONES by the commit check, so the upper address bits
  // of a reduced build carry nothing.
  logic unused_addr;
  assign unused_addr = ^{qrd_chst_wr_addr, vin_chst_rd_addr};

  dmd_ram_1r1w #(
      .DEPTH(TONES),
      .WIDTH(ENTRY_W)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .ram_wr_en  (qrd_chst_wr_valid),
      .ram_wr_addr(qrd_chst_wr_addr[STORE_AW-1:0]),
      .ram_wr_data(qrd_chst_wr_entry),
      .ram_rd_en  (vin_chst_rd_en),
      .ram_rd_addr(vin_chst_rd_addr[STORE_AW-1:0]),
      .ram_rd_data(chst_vin_rd_entry)
  );

  // ---------------------------------------------------------------------------
  // Per-context state process
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0] complete;

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    ctx_state_e             state_q;
    ctx_state_e             state_next;
    ctx_state_e             state_out_q;
    logic       [GEN_W-1:0] gen_q;
    logic                   fail_q;
    logic       [GEN_W-1:0] fail_gen_q;
    logic                   event_q;
    logic                   commit;
    logic                   error;
    logic                   hold_fail;

    // A hold expiry arrives a cycle after its admission. One that follows a
    // commit or error of its context was admitted in that event's cycle, and
    // the event takes it over.
    assign commit = chin_commit_valid && (chin_commit_ctx == CTX_W'(c));
    assign error = chin_error_valid && (chin_error_ctx == CTX_W'(c));
    assign hold_fail = vin_chst_fail_valid && (vin_chst_fail_ctx == CTX_W'(c)) && !event_q;
    assign complete[c] = qrd_chst_wr_valid && qrd_chst_wr_last
        && (qrd_chst_wr_ctx == CTX_W'(c)) && (state_q == CTX_WRITE) && !commit && !error;

    always_comb begin
      state_next = state_q;
      if (commit) begin
        state_next = CTX_WRITE;
      end else if (error) begin
        state_next = CTX_EMPTY;
      end else if (complete[c]) begin
        state_next = CTX_READY;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q     <= CTX_EMPTY;
        state_out_q <= CTX_EMPTY;
        gen_q       <= '0;
        fail_q      <= 1'b0;
        fail_gen_q  <= '0;
        event_q     <= 1'b0;
      end else begin
        state_q <= state_next;
        event_q <= commit || error;
        if (commit) begin
          gen_q <= chin_commit_gen;
        end

        // DRAIN is READY with a write pending, shown a cycle after the flag
        state_out_q <= (state_next == CTX_READY && chin_pending[c]) ? CTX_DRAIN : state_next;

        if (commit) begin
          fail_q <= 1'b0;
        end else if (error) begin
          fail_q     <= 1'b1;
          fail_gen_q <= chin_error_gen;
        end else if (hold_fail) begin
          fail_q     <= 1'b1;
          fail_gen_q <= vin_chst_fail_gen;
        end
      end
    end

    assign chst_state[c] = state_out_q;
    assign chst_gen[c] = gen_q;
    assign chst_fail_valid[c] = fail_q;
    assign chst_fail_gen[c] = fail_gen_q;
  end

  // ---------------------------------------------------------------------------
  // Completion event
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chst_regs_complete <= 1'b0;
    end else begin
      chst_regs_complete <= |complete;
    end
  end

endmodule
