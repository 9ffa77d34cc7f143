// =============================================================================
// dmd_regs_adapt.sv : adaptive block bin counters and read data
// =============================================================================

module dmd_regs_adapt
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Records with status OK, a cycle after they leave
    input logic             out_regs_detected,
    input logic [CTX_W-1:0] out_regs_detected_ctx,
    input logic [BIN_W-1:0] out_regs_detected_bin,
    input logic             adapt_cnt_clear,

    // Readback words of every context and the decoded read
    input  logic [ NCTX-1:0][NBIN:0][31:0] adapt_rd_shadow,
    input  logic [ NCTX-1:0][NBIN:0][31:0] adapt_rd_active,
    input  logic [CTX_W-1:0]               adapt_rd_ctx,
    input  logic [      3:0]               adapt_rd_offset,
    output logic [     31:0]               adapt_rd_word
);

  // ---------------------------------------------------------------------------
  // Word offsets
  // ---------------------------------------------------------------------------
  localparam logic [3:0] OFS_ACTIVE_FIRST = 4'(NBIN + 1);
  localparam logic [3:0] OFS_CNT_FIRST = 4'(2 * (NBIN + 1));
  localparam logic [3:0] OFS_CNT_LAST = 4'(2 * (NBIN + 1) + NBIN - 1);
  localparam int WORD_W = $clog2(NBIN + 1);

  // ---------------------------------------------------------------------------
  // Bin counters
  // ---------------------------------------------------------------------------
  // Events and the clear are registered once, as for the other counters
  logic [NCTX-1:0][NBIN-1:0]       bin_event_q;
  logic                            clear_q;
  logic [NCTX-1:0][NBIN-1:0][31:0] cnt_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_event_q <= '0;
      clear_q     <= 1'b0;
    end else begin
      for (int c = 0; c < NCTX; c++) begin
        for (int b = 0; b < NBIN; b++) begin
          bin_event_q[c][b] <= out_regs_detected && (out_regs_detected_ctx == CTX_W'(c))
              && (out_regs_detected_bin == BIN_W'(b));
        end
      end
      clear_q <= adapt_cnt_clear;
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    for (genvar b = 0; b < NBIN; b++) begin : g_bin
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_bin_q[c][b] <= '0;
        end else if (clear_q) begin
          cnt_bin_q[c][b] <= '0;
        end else if (bin_event_q[c][b]) begin
          cnt_bin_q[c][b] <= cnt_bin_q[c][b] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    adapt_rd_word = '0;
    if (adapt_rd_offset < OFS_ACTIVE_FIRST) begin
      adapt_rd_word = adapt_rd_shadow[adapt_rd_ctx][WORD_W'(adapt_rd_offset)];
    end else if (adapt_rd_offset < OFS_CNT_FIRST) begin
      adapt_rd_word = adapt_rd_active[adapt_rd_ctx][WORD_W'(adapt_rd_offset-OFS_ACTIVE_FIRST)];
    end else if (adapt_rd_offset <= OFS_CNT_LAST) begin
      adapt_rd_word = cnt_bin_q[adapt_rd_ctx][BIN_W'(adapt_rd_offset-OFS_CNT_FIRST)];
    end
  end

endmodule
