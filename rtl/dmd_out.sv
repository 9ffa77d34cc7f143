// =============================================================================
// dmd_out.sv : output buffer, credits and record stream
// =============================================================================

module dmd_out
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     llr_out_valid,
    // Clip counts go to the registers only
    /* verilator lint_off UNUSEDSIGNAL */
    input llr_rec_t llr_out_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Record stream
    output logic                  rec_tvalid,
    input  logic                  rec_tready,
    output logic [REC_DATA_W-1:0] rec_tdata,
    output logic                  rec_tlast,
    output logic [REC_USER_W-1:0] rec_tuser,

    // Returns to admission and registers
    output logic             out_vin_credit,
    output logic             out_vin_done,
    output logic [CTX_W-1:0] out_vin_done_ctx,
    output logic             out_regs_sent
);

  localparam int BUF_AW = $clog2(D_OUT);
  localparam int DATA_W = $bits(rec_data_t);
  localparam int BUF_W = DATA_W + REC_USER_W + 1;
  localparam int SAT_IN_W = $bits(llr_out_rec.sat_count);
  localparam logic [BUF_AW-1:0] PTR_LAST = BUF_AW'(D_OUT - 1);

  typedef struct packed {
    logic [STAT_W-1:0] saturated;
    logic [STAT_W-1:0] errors;
    logic [STAT_W-1:0] vectors;
  } stats_t;

  typedef struct packed {
    stats_t              stats;
    logic [STATUS_W-1:0] status;
    logic [GEN_W-1:0]    gen;
    logic [TONE_W-1:0]   tone;
    logic [CTX_W-1:0]    ctx;
  } rec_user_t;

  typedef struct packed {
    logic      last;
    rec_user_t user;
    rec_data_t data;
  } buf_entry_t;

  function automatic logic [STAT_W-1:0] add_saturate(logic [STAT_W-1:0] count,
                                                     logic [SAT_IN_W-1:0] increment);
    logic [STAT_W:0] sum;
    sum = {1'b0, count} + (STAT_W + 1)'(increment);
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Packet statistics, in record order
  // ---------------------------------------------------------------------------
  stats_t     [ NCTX-1:0] stats_q;
  stats_t     [ NCTX-1:0] stats_sum;
  stats_t                 stats_next;
  logic       [CTX_W-1:0] wr_ctx;
  buf_entry_t             wr_entry;

  assign wr_ctx = llr_out_rec.tag.ctx;

  // Every context's sum is formed and the context selects after it, so the
  // context bits drive only the final select
  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      stats_sum[c].vectors = add_saturate(stats_q[c].vectors, SAT_IN_W'(1));
      stats_sum[c].errors =
          add_saturate(stats_q[c].errors, SAT_IN_W'(llr_out_rec.tag.status != ST_OK));
      stats_sum[c].saturated = add_saturate(stats_q[c].saturated, llr_out_rec.sat_count);
    end
    stats_next = stats_sum[wr_ctx];
  end

  // Each context loads its own sum, so the context bits only enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_q <= '0;
    end else begin
      for (int c = 0; c < NCTX; c++) begin
        if (llr_out_valid && (wr_ctx == CTX_W'(c))) begin
          stats_q[c] <= llr_out_rec.tag.last ? '0 : stats_sum[c];
        end
      end
    end
  end

  always_comb begin
    wr_entry.last        = llr_out_rec.tag.last;
    wr_entry.user.stats  = llr_out_rec.tag.last ? stats_next : '0;
    wr_entry.user.status = llr_out_rec.tag.status;
    wr_entry.user.gen    = llr_out_rec.tag.gen;
    wr_entry.user.tone   = llr_out_rec.tag.tone;
    wr_entry.user.ctx    = llr_out_rec.tag.ctx;
    wr_entry.data        = llr_out_rec.data;
  end

  // ---------------------------------------------------------------------------
  // Buffer pointers
  // ---------------------------------------------------------------------------
  logic       [ BUF_AW-1:0] wr_ptr_q;
  logic       [ BUF_AW-1:0] rd_ptr_q;
  logic       [D_OUT_W-1:0] unread_q;
  logic                     head_valid_q;
  logic                     rd_en;
  logic                     sent;
  buf_entry_t               rd_entry;

  assign sent  = head_valid_q && rec_tready;
  assign rd_en = (unread_q != '0) && (!head_valid_q || rec_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      unread_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (llr_out_valid) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + BUF_AW'(1);
      end
      if (rd_en) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + BUF_AW'(1);
      end
      unread_q <= unread_q + D_OUT_W'(llr_out_valid) - D_OUT_W'(rd_en);
      if (rd_en) begin
        head_valid_q <= 1'b1;
      end else if (rec_tready) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // The read data stays on the port until the next read, which only happens
  // once the current record has been taken.
  dmd_ram_1r1w #(
      .DEPTH(D_OUT),
      .WIDTH(BUF_W)
  ) u_buffer (
      .clk        (clk),
      .ram_wr_en  (llr_out_valid),
      .ram_wr_addr(wr_ptr_q),
      .ram_wr_data(wr_entry),
      .ram_rd_en  (rd_en),
      .ram_rd_addr(rd_ptr_q),
      .ram_rd_data(rd_entry)
  );

  // ---------------------------------------------------------------------------
  // Record stream
  // ---------------------------------------------------------------------------
  assign rec_tvalid = head_valid_q;
  assign rec_tdata  = REC_DATA_W'(rd_entry.data);
  assign rec_tuser  = rd_entry.user;
  assign rec_tlast  = rd_entry.last;

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------
  // Only records of vectors admitted OK were in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vin_credit   <= 1'b0;
      out_regs_sent    <= 1'b0;
      out_vin_done     <= 1'b0;
      out_vin_done_ctx <= '0;
    end else begin
      out_vin_credit <= sent;
      out_regs_sent  <= sent;
      out_vin_done   <= llr_out_valid && (llr_out_rec.tag.status == ST_OK);
      if (llr_out_valid) begin
        out_vin_done_ctx <= llr_out_rec.tag.ctx;
      end
    end
  end

endmodule
