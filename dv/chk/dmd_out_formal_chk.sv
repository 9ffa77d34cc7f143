// =============================================================================
// dmd_out_formal_chk.sv : formal output buffer properties for simulation
// =============================================================================

module dmd_out_formal_chk
  import dmd_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      llr_out_valid,
    input llr_rec_t                  llr_out_rec,
    input logic                      rec_tvalid,
    input logic                      rec_tready,
    input logic     [REC_DATA_W-1:0] rec_tdata,
    input logic                      rec_tlast,
    input logic     [REC_USER_W-1:0] rec_tuser,
    input logic                      out_vin_credit
);

  localparam int SEQ_W = 8;
  localparam int TAG_USER_W = CTX_W + TONE_W + GEN_W + STATUS_W;

  typedef struct packed {
    logic                  last;
    logic [TAG_USER_W-1:0] tag;
    logic [REC_DATA_W-1:0] data;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Record counts
  // ---------------------------------------------------------------------------
  logic             sent;
  logic [SEQ_W-1:0] wr_count_q;
  logic [SEQ_W-1:0] sent_count_q;
  logic [SEQ_W-1:0] held;
  logic [SEQ_W-1:0] credit_count_q;
  logic             pending_q;

  assign sent = rec_tvalid && rec_tready;
  assign held = wr_count_q - sent_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q     <= '0;
      sent_count_q   <= '0;
      credit_count_q <= '0;
      pending_q      <= 1'b0;
    end else begin
      wr_count_q     <= wr_count_q + SEQ_W'(llr_out_valid);
      sent_count_q   <= sent_count_q + SEQ_W'(sent);
      credit_count_q <= credit_count_q + SEQ_W'(out_vin_credit);
      pending_q      <= held > SEQ_W'(sent);
    end
  end

  // ---------------------------------------------------------------------------
  // Watched record: the next one written after the last watch has left
  // ---------------------------------------------------------------------------
  logic              watch_armed_q;
  logic  [SEQ_W-1:0] watch_seq_q;
  beat_t             watch_q;
  beat_t             written;
  beat_t             seen;
  logic              watch_write;
  logic              watch_send;

  always_comb begin
    written.last = llr_out_rec.tag.last;
    written.tag = {
      record_status(llr_out_rec.tag.status),
      llr_out_rec.tag.gen,
      llr_out_rec.tag.tone,
      llr_out_rec.tag.ctx
    };
    written.data = REC_DATA_W'(llr_out_rec.data);
    seen.last = rec_tlast;
    seen.tag = rec_tuser[TAG_USER_W-1:0];
    seen.data = rec_tdata;
  end

  assign watch_write = llr_out_valid && !watch_armed_q;
  assign watch_send  = sent && watch_armed_q && (sent_count_q == watch_seq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_seq_q   <= '0;
    end else if (watch_write) begin
      watch_armed_q <= 1'b1;
      watch_seq_q   <= wr_count_q;
    end else if (watch_send) begin
      watch_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_write) begin
      watch_q <= written;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_no_send_from_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rec_tvalid |-> (held != '0));

  a_record_in_place :
  assert property (@(posedge clk) disable iff (!rst_n) watch_send |-> (seen == watch_q));

  a_record_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> rec_tvalid);

  a_credits_equal_sends :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_count_q == sent_count_q - SEQ_W'($past(
      sent
  )));

endmodule

bind dmd_out dmd_out_formal_chk u_dmd_out_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .llr_out_valid (llr_out_valid),
    .llr_out_rec   (llr_out_rec),
    .rec_tvalid    (rec_tvalid),
    .rec_tready    (rec_tready),
    .rec_tdata     (rec_tdata),
    .rec_tlast     (rec_tlast),
    .rec_tuser     (rec_tuser),
    .out_vin_credit(out_vin_credit)
);
