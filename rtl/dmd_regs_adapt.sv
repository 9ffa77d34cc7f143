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
    input logic             regs_adapt_cnt_clear,

    // Readback words of every context and the decoded read
    input logic [NCTX-1:0][NBIN:0][REG_W-1:0] regs_adapt_rd_shadow,
    input logic [NCTX-1:0][NBIN:0][REG_W-1:0] regs_adapt_rd_active,
    input logic [CTX_W-1:0] regs_adapt_rd_ctx,
    input logic [REG_OFS_W-1:0] regs_adapt_rd_offset,
    output logic [REG_W-1:0] adapt_regs_rd_word
);

  // ---------------------------------------------------------------------------
  // Word offsets
  // ---------------------------------------------------------------------------
  localparam int BLOCK_WORDS = 2 ** REG_OFS_W;
  localparam int OFS_ACTIVE_FIRST = NBIN + 1;
  localparam int OFS_CNT_FIRST = 2 * (NBIN + 1);

  // ---------------------------------------------------------------------------
  // Bin counters
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0][NBIN-1:0]            bin_event_q;
  logic                                 clear_q;
  logic [NCTX-1:0][NBIN-1:0][REG_W-1:0] cnt_bin_q;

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
      clear_q <= regs_adapt_cnt_clear;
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
  // Unmapped words of a block read zero
  logic [NCTX-1:0][BLOCK_WORDS-1:0][REG_W-1:0] block_words;

  always_comb begin
    block_words = '0;
    for (int c = 0; c < NCTX; c++) begin
      for (int w = 0; w <= NBIN; w++) begin
        block_words[c][w]                  = regs_adapt_rd_shadow[c][w];
        block_words[c][OFS_ACTIVE_FIRST+w] = regs_adapt_rd_active[c][w];
      end
      for (int b = 0; b < NBIN; b++) begin
        block_words[c][OFS_CNT_FIRST+b] = cnt_bin_q[c][b];
      end
    end
  end

  assign adapt_regs_rd_word = block_words[regs_adapt_rd_ctx][regs_adapt_rd_offset];

endmodule
