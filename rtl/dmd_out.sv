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
    output logic             out_regs_sent,
    output logic             out_regs_detected,
    output logic [CTX_W-1:0] out_regs_detected_ctx,
    output logic [BIN_W-1:0] out_regs_detected_bin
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
    logic [BIN_W-1:0]    bin;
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
    wr_entry.user.status = record_status(llr_out_rec.tag.status);
    wr_entry.user.gen    = llr_out_rec.tag.gen;
    wr_entry.user.tone   = llr_out_rec.tag.tone;
    wr_entry.user.ctx    = llr_out_rec.tag.ctx;
    wr_entry.user.bin    = llr_out_rec.tag.bin;
    wr_entry.data        = llr_out_rec.data;
  end

  // ---------------------------------------------------------------------------
  // Output buffer and prefetch queue
  // ---------------------------------------------------------------------------
  // A record goes straight into the queue while the RAM holds none and the
  // queue has a free slot, and into the RAM otherwise. A RAM read takes a
  // queue slot when it is issued and fills it RAM_RD_LAT cycles later. It is
  // issued only with PREFETCH - 1 slots taken ahead of it, so the slot is
  // filled before it reaches the head and the stream never waits on the RAM.
  localparam int PREFETCH = RAM_RD_LAT + 2;

  typedef struct packed {
    logic [D_OUT_W-1:0]    stored;
    logic [RAM_RD_LAT-1:0] land;
    logic [PREFETCH-1:0]   used;
    logic [PREFETCH-1:0]   full;
  } queue_t;

  typedef struct packed {
    logic                direct;
    logic                rd_en;
    logic                sent;
    logic [PREFETCH-1:0] land;
    logic [PREFETCH-1:0] fill;
    queue_t              next;
  } queue_step_t;

  // Slots are taken in order, so the first free slot is the next one and
  // the first taken slot not yet filled is where a read lands
  function automatic queue_step_t queue_step(queue_t queue, logic write, logic ready);
    queue_step_t                step;
    logic                       landing;
    logic        [PREFETCH-1:0] take;
    logic        [PREFETCH-1:0] used;
    logic        [PREFETCH-1:0] full;

    step.direct = write && (queue.stored == '0) && !queue.used[PREFETCH-1];
    step.rd_en  = (queue.stored != '0) && !queue.used[PREFETCH-1];
    step.sent   = queue.full[0] && ready;
    landing     = queue.land[RAM_RD_LAT-1];

    for (int i = 0; i < PREFETCH; i++) begin
      take[i] = (step.direct || step.rd_en) && !queue.used[i] && ((i == 0) || queue.used[i-1]);
      step.land[i] = landing && queue.used[i] && !queue.full[i];
      for (int j = 0; j < i; j++) begin
        if (queue.used[j] && !queue.full[j]) begin
          step.land[i] = 1'b0;
        end
      end
      step.fill[i] = step.land[i] || (take[i] && step.direct);
      used[i]      = queue.used[i] || take[i];
      full[i]      = queue.full[i] || step.fill[i];
    end

    step.next.stored = queue.stored + D_OUT_W'(write && !step.direct) - D_OUT_W'(step.rd_en);
    step.next.land   = {queue.land[RAM_RD_LAT-2:0], step.rd_en};
    step.next.used   = step.sent ? {1'b0, used[PREFETCH-1:1]} : used;
    step.next.full   = step.sent ? {1'b0, full[PREFETCH-1:1]} : full;
    return step;
  endfunction

  logic        [    BUF_AW-1:0] wr_ptr_q;
  logic        [    BUF_AW-1:0] rd_ptr_q;
  logic        [   D_OUT_W-1:0] stored_q;
  logic        [RAM_RD_LAT-1:0] land_q;
  logic        [  PREFETCH-1:0] slot_used_q;
  logic        [  PREFETCH-1:0] slot_full_q;
  buf_entry_t  [  PREFETCH-1:0] slot_entry_q;
  queue_t                       queue_state;
  // The slot loads decode the copies below
  /* verilator lint_off UNUSEDSIGNAL */
  queue_step_t                  queue_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         direct;
  logic                         ram_wr_en;
  logic                         rd_en;
  logic                         sent;
  buf_entry_t                   rd_entry;

  assign queue_state  = {stored_q, land_q, slot_used_q, slot_full_q};
  assign queue_decode = queue_step(queue_state, llr_out_valid, rec_tready);
  assign direct       = queue_decode.direct;
  assign ram_wr_en    = llr_out_valid && !direct;
  assign rd_en        = queue_decode.rd_en;
  assign sent         = queue_decode.sent;

  // Buffer ports, pointers and stream valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      land_q      <= '0;
      slot_used_q <= '0;
      slot_full_q <= '0;
    end else begin
      if (ram_wr_en) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + BUF_AW'(1);
      end
      if (rd_en) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + BUF_AW'(1);
      end
      stored_q    <= queue_decode.next.stored;
      land_q      <= queue_decode.next.land;
      slot_used_q <= queue_decode.next.used;
      slot_full_q <= queue_decode.next.full;
    end
  end

  // Queue state copies
  // Each slot loads its entry, about 500 flops at the default build, on
  // enables decoded from a copy of the queue state of its own, so no flop
  // enables more than one slot. A copy loaded with the next queue state would
  // be merged back into the queue state registers by synthesis, so every copy
  // runs on its own state.
  (* keep *)
  queue_t      [PREFETCH-1:0] queue_copy_q;
  queue_step_t [PREFETCH-1:0] copy_decode;

  for (genvar i = 0; i < PREFETCH; i++) begin : g_queue_copy
    assign copy_decode[i] = queue_step(queue_copy_q[i], llr_out_valid, rec_tready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_copy_q <= '0;
    end else begin
      for (int i = 0; i < PREFETCH; i++) begin
        queue_copy_q[i] <= copy_decode[i].next;
      end
    end
  end

  // The head moves up one slot per record sent
  always_ff @(posedge clk) begin
    for (int i = 0; i < PREFETCH; i++) begin
      if (copy_decode[i].sent && (i < PREFETCH - 1)) begin
        if (copy_decode[i].fill[i+1]) begin
          slot_entry_q[i] <= copy_decode[i].land[i+1] ? rd_entry : wr_entry;
        end else begin
          slot_entry_q[i] <= slot_entry_q[i+1];
        end
      end else if (!copy_decode[i].sent && copy_decode[i].fill[i]) begin
        slot_entry_q[i] <= copy_decode[i].land[i] ? rd_entry : wr_entry;
      end
    end
  end

  dmd_ram_1r1w #(
      .DEPTH(D_OUT),
      .WIDTH(BUF_W)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(wr_ptr_q),
      .ram_wr_data(wr_entry),
      .ram_rd_en  (rd_en),
      .ram_rd_addr(rd_ptr_q),
      .ram_rd_data(rd_entry)
  );

  // ---------------------------------------------------------------------------
  // Record stream
  // ---------------------------------------------------------------------------
  assign rec_tvalid = slot_full_q[0];
  assign rec_tdata  = REC_DATA_W'(slot_entry_q[0].data);
  assign rec_tuser  = slot_entry_q[0].user;
  assign rec_tlast  = slot_entry_q[0].last;

  // ---------------------------------------------------------------------------
  // Bin count events
  // ---------------------------------------------------------------------------
  logic head_ok;

  assign head_ok = (slot_entry_q[0].user.status == STATUS_W'(ST_OK));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_regs_detected     <= 1'b0;
      out_regs_detected_ctx <= '0;
      out_regs_detected_bin <= '0;
    end else begin
      out_regs_detected <= sent && head_ok;
      if (sent) begin
        out_regs_detected_ctx <= slot_entry_q[0].user.ctx;
        out_regs_detected_bin <= slot_entry_q[0].user.bin;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------
  // Only records of vectors admitted OK were in flight, a mismatched prior
  // beat included
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vin_credit   <= 1'b0;
      out_regs_sent    <= 1'b0;
      out_vin_done     <= 1'b0;
      out_vin_done_ctx <= '0;
    end else begin
      out_vin_credit <= sent;
      out_regs_sent <= sent;
      out_vin_done   <= llr_out_valid &&
          ((llr_out_rec.tag.status == ST_OK) || (llr_out_rec.tag.status == ST_PRIOR_LIVE));
      if (llr_out_valid) begin
        out_vin_done_ctx <= llr_out_rec.tag.ctx;
      end
    end
  end

endmodule
