// =============================================================================
// out_formal.sv : formal harness of the output buffer
// =============================================================================

module out_formal
  import dmd_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           llr_out_valid,
    input llr_rec_t       llr_out_rec,
    input logic           rec_tready,
    input logic     [7:0] watch_seq
);

  localparam int SEQ_W = 8;
  localparam int BUF_AW = $clog2(D_OUT);
  localparam int TAG_USER_W = CTX_W + TONE_W + GEN_W + STATUS_W;
  localparam int STATS_W = 3 * STAT_W;

  typedef struct packed {
    logic                  last;
    logic [BIN_W-1:0]      bin;
    logic [STATS_W-1:0]    stats;
    logic [TAG_USER_W-1:0] tag;
    logic [REC_DATA_W-1:0] data;
  } beat_t;

  logic                  rec_tvalid;
  logic [REC_DATA_W-1:0] rec_tdata;
  logic                  rec_tlast;
  logic [REC_USER_W-1:0] rec_tuser;
  logic                  out_vin_credit;
  logic                  out_vin_done;
  logic [     CTX_W-1:0] out_vin_done_ctx;
  logic                  out_regs_sent;

  dmd_out u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .llr_out_valid   (llr_out_valid),
      .llr_out_rec     (llr_out_rec),
      .rec_tvalid      (rec_tvalid),
      .rec_tready      (rec_tready),
      .rec_tdata       (rec_tdata),
      .rec_tlast       (rec_tlast),
      .rec_tuser       (rec_tuser),
      .out_vin_credit  (out_vin_credit),
      .out_vin_done    (out_vin_done),
      .out_vin_done_ctx(out_vin_done_ctx),
      .out_regs_sent   (out_regs_sent)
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
  // Record counts and credits held by the pipeline
  // ---------------------------------------------------------------------------
  logic             sent;
  logic [SEQ_W-1:0] wr_count_q;
  logic [SEQ_W-1:0] slot_count_q;
  logic [SEQ_W-1:0] sent_count_q;
  logic [SEQ_W-1:0] held;
  logic [D_OUT_W:0] taken_q;
  logic             sent_q;
  logic             pending_q;
  logic             done_q;
  logic [CTX_W-1:0] done_ctx_q;

  assign sent = rec_tvalid && rec_tready;
  assign held = wr_count_q - sent_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q   <= '0;
      slot_count_q <= '0;
      sent_count_q <= '0;
      taken_q      <= '0;
      sent_q       <= 1'b0;
      pending_q    <= 1'b0;
      done_q       <= 1'b0;
      done_ctx_q   <= '0;
    end else begin
      done_q <= llr_out_valid &&
          ((llr_out_rec.tag.status == ST_OK) || (llr_out_rec.tag.status == ST_PRIOR_LIVE));
      if (llr_out_valid) begin
        done_ctx_q <= llr_out_rec.tag.ctx;
      end
      wr_count_q   <= wr_count_q + SEQ_W'(llr_out_valid);
      slot_count_q <= slot_count_q + SEQ_W'(u_dut.direct || u_dut.rd_en);
      sent_count_q <= sent_count_q + SEQ_W'(sent);
      taken_q      <= taken_q + (D_OUT_W + 1)'(llr_out_valid) - (D_OUT_W + 1)'(out_vin_credit);
      sent_q       <= sent;
      pending_q    <= held > SEQ_W'(sent);
    end
  end

  // A record is written only against a credit that has not come back
  always_comb begin
    if (llr_out_valid) begin
      assume (taken_q < (D_OUT_W + 1)'(D_OUT));
    end
  end

  // ---------------------------------------------------------------------------
  // One record watched from its write to its send
  // ---------------------------------------------------------------------------
  logic  [     SEQ_W-1:0] watch_seq_q;
  logic                   watch_written_q;
  logic                   watch_fresh_q;
  logic                   watch_slot_q;
  logic  [RAM_RD_LAT-1:0] watch_flight_q;
  logic                   watch_sent_q;
  logic  [    BUF_AW-1:0] watch_addr_q;
  beat_t                  watch_q;
  beat_t                  written;
  beat_t                  seen;
  logic                   watch_write;
  logic                   watch_slot;
  logic                   watch_send;

  always_comb begin
    written.last = llr_out_rec.tag.last;
    written.bin = llr_out_rec.tag.bin;
    written.stats = u_dut.wr_entry.user.stats;
    written.tag = {
      record_status(llr_out_rec.tag.status),
      llr_out_rec.tag.gen,
      llr_out_rec.tag.tone,
      llr_out_rec.tag.ctx
    };
    written.data = REC_DATA_W'(llr_out_rec.data);
    seen.last = rec_tlast;
    seen.bin = rec_tuser[REC_USER_W-1-:BIN_W];
    seen.stats = rec_tuser[REC_USER_W-BIN_W-1:TAG_USER_W];
    seen.tag = rec_tuser[TAG_USER_W-1:0];
    seen.data = rec_tdata;
  end

  // The watched place is a free input held constant over the run
  always_ff @(posedge clk) begin
    watch_seq_q <= watch_seq;
  end

  always_comb begin
    if (started_q) begin
      assume (watch_seq == watch_seq_q);
    end
  end

  assign watch_write = llr_out_valid && !watch_written_q && (wr_count_q == watch_seq);
  // A record written straight into the queue takes its slot as it is written
  assign watch_slot  = (u_dut.direct || u_dut.rd_en) && (watch_written_q || watch_write) &&
      !watch_slot_q && (slot_count_q == watch_seq);
  assign watch_send = sent && watch_slot_q && !watch_sent_q && (sent_count_q == watch_seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_written_q <= 1'b0;
      watch_fresh_q   <= 1'b0;
      watch_slot_q    <= 1'b0;
      watch_sent_q    <= 1'b0;
      watch_flight_q  <= '0;
    end else begin
      watch_flight_q <= {watch_flight_q[RAM_RD_LAT-2:0], watch_slot && u_dut.rd_en};
      if (watch_write) begin
        watch_written_q <= 1'b1;
      end
      watch_fresh_q <= watch_write;
      if (watch_slot) begin
        watch_slot_q <= 1'b1;
      end
      if (watch_send) begin
        watch_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_write) begin
      watch_q      <= written;
      watch_addr_q <= u_dut.wr_ptr_q;
    end
  end

  // RAM write held in the wrapper's port copies
  logic              ram_write_q;
  logic [BUF_AW-1:0] ram_write_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= u_dut.ram_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    ram_write_addr_q <= u_dut.wr_ptr_q;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic  stall_q;
  beat_t stall_beat_q;

  always_ff @(posedge clk) begin
    stall_q      <= rst_n && rec_tvalid && !rec_tready;
    stall_beat_q <= seen;
  end

  always_comb begin
    if (rst_n) begin
      // Buffer never overfills and never sends what was not written
      assert (held <= SEQ_W'(D_OUT));
      if (sent) begin
        assert (held != '0);
      end

      // The record sent in place n is the record written in place n, so each
      // record leaves once and in write order
      if (sent && watch_written_q && !watch_sent_q && (sent_count_q == watch_seq)) begin
        assert (seen == watch_q);
      end

      // Beat stable while stalled
      if (stall_q) begin
        assert (rec_tvalid);
        assert (seen == stall_beat_q);
      end

      // Returns
      assert (out_vin_credit == sent_q);
      assert (out_regs_sent == sent_q);
      // Completion leaves a cycle after the buffer write
      assert (out_vin_done == done_q);
      if (out_vin_done) begin
        assert (out_vin_done_ctx == done_ctx_q);
      end
      assert (taken_q == (D_OUT_W + 1)'(held) + (D_OUT_W + 1)'(sent_q));

      // A record still buffered at the end of a cycle is offered in the next,
      // so with rec_tready high a record written in cycle t with n records
      // ahead of it leaves in cycle t + 1 + n
      if (pending_q) begin
        assert (rec_tvalid);
      end
      if (rec_tvalid) begin
        assert (held != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants that close the induction
  // ---------------------------------------------------------------------------
  localparam int DATA_W = $bits(rec_data_t);
  localparam int BUF_W = DATA_W + REC_USER_W + 1;

  logic  [SEQ_W-1:0] watch_ahead;
  logic  [BUF_W-1:0] watch_word;
  beat_t             watch_stored;

  assign watch_ahead = watch_seq - slot_count_q;

  // The wrapper places 32x46 tiles at this depth, a row of them per 32
  // entries and a column per 46 bits
  localparam int TILE_AW = 5;
  localparam int TILE_W = 46;
  localparam int TILE_ROWS = (D_OUT + 31) / 32;
  localparam int TILE_COLS = (BUF_W + TILE_W - 1) / TILE_W;
  localparam int ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

  logic [TILE_ROWS-1:0][TILE_COLS*TILE_W-1:0] tile_word;

  for (genvar row = 0; row < TILE_ROWS; row++) begin : g_tile_row
    for (genvar col = 0; col < TILE_COLS; col++) begin : g_tile_col
      assign tile_word[row][col*TILE_W+:TILE_W] =
          u_dut.u_buffer.g_macros.g_row[row].g_col[col].g_32x46.u_macro.mem_q[
          watch_addr_q[TILE_AW-1:0]];
    end
  end

  if (TILE_ROWS > 1) begin : g_tile_rows
    assign watch_word = BUF_W'(tile_word[watch_addr_q[BUF_AW-1:TILE_AW]]);
  end else begin : g_tile_single
    assign watch_word = BUF_W'(tile_word[0]);
  end

  always_comb begin
    watch_stored.last  = watch_word[BUF_W-1];
    watch_stored.bin   = watch_word[BUF_W-2-:BIN_W];
    watch_stored.stats = watch_word[BUF_W-2-BIN_W-:STATS_W];
    watch_stored.tag   = watch_word[DATA_W+:TAG_USER_W];
    watch_stored.data  = REC_DATA_W'(watch_word[DATA_W-1:0]);
  end

  // Queue slots in use, slots waiting on a read, reads in flight
  localparam int PREFETCH = RAM_RD_LAT + 2;
  localparam int QUEUE_W = $clog2(PREFETCH + 1);

  logic  [QUEUE_W-1:0] used_count;
  logic  [QUEUE_W-1:0] waiting_count;
  logic  [QUEUE_W-1:0] flight_count;
  logic  [  SEQ_W-1:0] watch_place;
  logic  [  BUF_W-1:0] slot_word;
  beat_t               watch_queued;

  always_comb begin
    used_count    = '0;
    waiting_count = '0;
    flight_count  = '0;
    for (int i = 0; i < PREFETCH; i++) begin
      used_count    = used_count + QUEUE_W'(u_dut.slot_used_q[i]);
      waiting_count = waiting_count + QUEUE_W'(u_dut.slot_used_q[i] && !u_dut.slot_full_q[i]);
    end
    for (int d = 0; d < RAM_RD_LAT; d++) begin
      flight_count = flight_count + QUEUE_W'(u_dut.land_q[d]);
    end
  end

  assign watch_place = watch_seq - sent_count_q;

  // Reads land in issue order on the waiting slots in slot order
  logic [QUEUE_W-1:0] waiting_below;
  logic [QUEUE_W-1:0] flight_older;

  always_comb begin
    waiting_below = '0;
    flight_older  = '0;
    for (int i = 0; i < PREFETCH; i++) begin
      if (i < int'(watch_place)) begin
        waiting_below = waiting_below + QUEUE_W'(u_dut.slot_used_q[i] && !u_dut.slot_full_q[i]);
      end
    end
    for (int d = 0; d < RAM_RD_LAT; d++) begin
      for (int e = 0; e < d; e++) begin
        if (watch_flight_q[e]) begin
          flight_older = flight_older + QUEUE_W'(u_dut.land_q[d]);
        end
      end
    end
  end

  // Watched word as the wrapper holds it
  logic [BUF_W-1:0] watch_word_in;
  logic [ROW_SEL_W-1:0] watch_row;

  assign watch_word_in = {watch_q.last, watch_q.bin, watch_q.stats, watch_q.tag, DATA_W'(watch_q.data)};
  assign watch_row = ROW_SEL_W'(watch_addr_q >> TILE_AW);
  assign slot_word = u_dut.slot_entry_q[watch_place[QUEUE_W-1:0]];

  always_comb begin
    watch_queued.last  = slot_word[BUF_W-1];
    watch_queued.bin   = slot_word[BUF_W-2-:BIN_W];
    watch_queued.stats = slot_word[BUF_W-2-BIN_W-:STATS_W];
    watch_queued.tag   = slot_word[DATA_W+:TAG_USER_W];
    watch_queued.data  = REC_DATA_W'(slot_word[DATA_W-1:0]);
  end

  always_comb begin
    if (rst_n) begin
      assert (int'(u_dut.wr_ptr_q) < D_OUT);
      assert (int'(u_dut.rd_ptr_q) < D_OUT);
      assert (wr_count_q - slot_count_q == SEQ_W'(u_dut.stored_q));
      assert (slot_count_q - sent_count_q == SEQ_W'(used_count));
      assert (waiting_count == flight_count);
      assert (rec_tvalid == u_dut.slot_full_q[0]);
      for (int i = 0; i < PREFETCH; i++) begin
        if (u_dut.slot_full_q[i]) begin
          assert (u_dut.slot_used_q[i]);
        end
        if ((i > 0) && u_dut.slot_used_q[i]) begin
          assert (u_dut.slot_used_q[i-1]);
        end
      end

      // Every slot's copy of the queue state equals the queue state
      for (int i = 0; i < PREFETCH; i++) begin
        assert (u_dut.queue_copy_q[i] ==
                {u_dut.stored_q, u_dut.land_q, u_dut.slot_used_q, u_dut.slot_full_q});
      end

      // While the RAM holds records the queue has at most one free slot
      if (u_dut.stored_q != '0) begin
        assert (u_dut.slot_used_q[PREFETCH-2]);
      end

      if (u_dut.stored_q == D_OUT_W'(D_OUT)) begin
        assert (u_dut.wr_ptr_q == u_dut.rd_ptr_q);
      end else if (u_dut.wr_ptr_q >= u_dut.rd_ptr_q) begin
        assert (D_OUT_W'(u_dut.wr_ptr_q - u_dut.rd_ptr_q) == u_dut.stored_q);
      end else begin
        assert (D_OUT_W'(D_OUT) + D_OUT_W'(u_dut.wr_ptr_q) - D_OUT_W'(u_dut.rd_ptr_q)
                == u_dut.stored_q);
      end

      // Watched record in the RAM, in a queue slot, or gone. A record
      // written to the RAM reaches the array a cycle later.
      if (watch_sent_q) begin
        assert (watch_slot_q);
      end
      if (watch_slot_q) begin
        assert (watch_written_q);
      end
      if (watch_written_q && !watch_slot_q) begin
        assert (watch_ahead < SEQ_W'(u_dut.stored_q));
        if (!watch_fresh_q) begin
          assert (watch_stored == watch_q);
        end
        if (int'(u_dut.rd_ptr_q) + int'(watch_ahead) < D_OUT) begin
          assert (int'(watch_addr_q) == int'(u_dut.rd_ptr_q) + int'(watch_ahead));
        end else begin
          assert (int'(watch_addr_q) == int'(u_dut.rd_ptr_q) + int'(watch_ahead) - D_OUT);
        end
      end
      if (watch_slot_q && !watch_sent_q) begin
        assert (watch_place < SEQ_W'(used_count));
        if (u_dut.slot_full_q[watch_place[QUEUE_W-1:0]]) begin
          assert (watch_queued == watch_q);
        end else begin
          assert (watch_flight_q != '0);
          assert (waiting_below == flight_older);
        end
      end

      // Wrapper port copies follow the buffer's own ports
      assert (u_dut.u_buffer.g_macros.wr_en_q[0][0] == ram_write_q);
      assert (u_dut.u_buffer.g_macros.rd_en_q[0][0] == u_dut.land_q[0]);
      assert (u_dut.u_buffer.g_macros.sel_en_q[0] == u_dut.land_q[1]);
      if (ram_write_q) begin
        assert (u_dut.u_buffer.g_macros.wr_addr_q[0][0] == ram_write_addr_q);
        assert (u_dut.stored_q != '0);
        if (u_dut.wr_ptr_q == '0) begin
          assert (int'(ram_write_addr_q) == D_OUT - 1);
        end else begin
          assert (ram_write_addr_q == u_dut.wr_ptr_q - BUF_AW'(1));
        end
      end

      // Watched record on its way through the wrapper
      assert ((watch_flight_q & ~u_dut.land_q) == '0);
      if (watch_fresh_q && !watch_slot_q) begin
        assert (u_dut.u_buffer.g_macros.wr_en_q[0][0]);
        assert (u_dut.u_buffer.g_macros.wr_addr_q[0][0] == watch_addr_q);
        assert (BUF_W'(u_dut.u_buffer.g_macros.wr_data_q[0]) == watch_word_in);
      end
      if (watch_flight_q[0]) begin
        assert (u_dut.u_buffer.g_macros.rd_addr_q[0][0] == watch_addr_q);
        assert (watch_stored == watch_q);
      end
      if (watch_flight_q[1]) begin
        assert (BUF_W'(u_dut.u_buffer.g_macros.row_rd_data[watch_row]) == watch_word_in);
        if (TILE_ROWS > 1) begin
          assert (u_dut.u_buffer.g_macros.g_sel.sel_row_q[0] == watch_row);
        end
      end
      if (watch_flight_q[2]) begin
        assert (u_dut.u_buffer.g_macros.rd_data_q == watch_word_in);
      end
      if (!watch_written_q) begin
        assert (SEQ_W'(watch_seq - sent_count_q) >= held);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of a full buffer and of a record sent after a wrap
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (held == SEQ_W'(D_OUT));
      cover (watch_send && (watch_seq == SEQ_W'(D_OUT + 1)));
    end
  end

endmodule
