// =============================================================================
// dmd_out_chk.sv : output buffer and record stream assertions
// =============================================================================

module dmd_out_chk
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
    input logic                      out_vin_credit,
    input logic                      out_vin_done,
    input logic     [     CTX_W-1:0] out_vin_done_ctx,
    input logic                      out_regs_sent,
    input logic                      out_regs_detected,
    input logic     [     CTX_W-1:0] out_regs_detected_ctx,
    input logic     [     BIN_W-1:0] out_regs_detected_bin,

    // Prefetch queue
    input logic [   D_OUT_W-1:0] stored_q,
    input logic [RAM_RD_LAT-1:0] land_q,
    input logic [RAM_RD_LAT+1:0] slot_used_q,
    input logic [RAM_RD_LAT+1:0] slot_full_q,

    // Queue state copies, one per slot
    input logic [RAM_RD_LAT+1:0][D_OUT_W+3*RAM_RD_LAT+3:0] queue_copy_q
);

  localparam int TAG_USER_W = CTX_W + TONE_W + GEN_W + STATUS_W;
  localparam int STATS_LSB = TAG_USER_W;
  localparam int STATS_W = 3 * STAT_W;
  localparam int BIN_LSB = STATS_LSB + STATS_W;
  localparam int STATUS_LSB = TAG_USER_W - STATUS_W;

  typedef struct packed {
    logic                  last;
    logic [BIN_W-1:0]      bin;
    logic [TAG_USER_W-1:0] user;
  } tag_t;

  logic [STATUS_W-1:0] rec_status;
  logic [   BIN_W-1:0] rec_bin;
  logic                rec_ok;

  assign rec_status = rec_tuser[STATUS_LSB+:STATUS_W];
  assign rec_bin    = rec_tuser[BIN_LSB+:BIN_W];
  assign rec_ok     = (rec_status == STATUS_W'(ST_OK));

  logic [BIN_W+CTX_W-1:0] head_fields;

  assign head_fields = {rec_bin, rec_tuser[CTX_W-1:0]};

  logic             sent;
  logic [D_OUT_W:0] held_q;
  tag_t             order_q [$];
  tag_t             written;

  assign sent = rec_tvalid && rec_tready;
  assign written.last = llr_out_rec.tag.last;
  assign written.bin = llr_out_rec.tag.bin;
  assign written.user = {
    record_status(llr_out_rec.tag.status),
    llr_out_rec.tag.gen,
    llr_out_rec.tag.tone,
    llr_out_rec.tag.ctx
  };

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (D_OUT_W + 1)'(llr_out_valid) - (D_OUT_W + 1)'(sent);
    end
  end

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= (D_OUT_W + 1)'(D_OUT));

  a_send_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) sent |-> (held_q != '0));

  // ---------------------------------------------------------------------------
  // Stream rules
  // ---------------------------------------------------------------------------
  // A run from random start values sees no reset edge before its first clock
  // edge, so registers still hold those values there. The first edge is left
  // out; every later reset is checked from its first edge.
  logic powered_up;

  initial begin
    powered_up = 1'b0;
    @(posedge clk);
    powered_up = 1'b1;
  end

  a_valid_in_reset :
  assert property (@(posedge clk) (powered_up && !rst_n) |-> !rec_tvalid);

  a_stable_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rec_tvalid && !rec_tready
  ) |-> (rec_tvalid && $stable(
      rec_tdata
  ) && $stable(
      rec_tuser
  ) && $stable(
      rec_tlast
  )));

  a_stats_on_last_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_tvalid && !rec_tlast) |-> (rec_tuser[STATS_LSB+:STATS_W] == '0));

  a_error_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_tvalid && !rec_ok) |-> (rec_tdata == '0 && rec_bin == '0));

  if (REC_PAD_W > 0) begin : g_pad
    a_pad_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_tvalid |-> (rec_tdata[REC_DATA_W-1:REC_BITS] == '0));
  end

  // ---------------------------------------------------------------------------
  // Returns
  // ---------------------------------------------------------------------------
  a_credit_after_send :
  assert property (@(posedge clk) disable iff (!rst_n) out_vin_credit == $past(sent));

  a_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_regs_sent == $past(sent));

  // A bin count event follows exactly the records with status OK
  a_detected_ok_only :
  assert property (@(posedge clk) disable iff (!rst_n) out_regs_detected == $past(sent && rec_ok));

  a_detected_fields :
  assert property (@(posedge clk) disable iff (!rst_n) out_regs_detected |->
      ({out_regs_detected_bin, out_regs_detected_ctx} == $past(
      head_fields
  )));

  // The completion reaches admission a cycle after the buffer write
  a_done_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) (out_vin_done == $past(
      llr_out_valid &&
      ((llr_out_rec.tag.status == ST_OK) || (llr_out_rec.tag.status == ST_PRIOR_LIVE))
  )) && (!$past(
      llr_out_valid
  ) || (out_vin_done_ctx == $past(
      llr_out_rec.tag.ctx
  ))));

  // ---------------------------------------------------------------------------
  // Prefetch queue
  // ---------------------------------------------------------------------------
  localparam int PREFETCH = RAM_RD_LAT + 2;

  a_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ((slot_used_q >> 1) & ~slot_used_q) == '0);

  a_full_slots_used :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_full_q & ~slot_used_q) == '0);

  a_head_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used_q[0] |-> slot_full_q[0]);

  a_read_lands_on_waiting_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_q[RAM_RD_LAT-1] |-> ((slot_used_q & ~slot_full_q) != '0));

  a_queue_ahead_of_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stored_q != '0) |-> slot_used_q[PREFETCH-2]);

  // Each slot's entry loads on its own copy of the queue state, so the
  // copies must equal the queue state in every cycle
  for (genvar i = 0; i < PREFETCH; i++) begin : g_queue_copy
    a_queue_copy :
    assert property (@(posedge clk) powered_up |->
        (queue_copy_q[i] == {stored_q, land_q, slot_used_q, slot_full_q}));
  end

  // ---------------------------------------------------------------------------
  // Records leave in write order, once each
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (sent) begin
        if (order_q.size() == 0) begin
          $error("dmd_out_chk: record sent with nothing written");
        end else begin
          if ((order_q[0].user != rec_tuser[TAG_USER_W-1:0]) || (order_q[0].last != rec_tlast) ||
              (order_q[0].bin != rec_bin)) begin
            $error(
                "dmd_out_chk: record out of order, expected %h bin %0d last %b, seen %h bin %0d last %b",
                order_q[0].user, order_q[0].bin, order_q[0].last, rec_tuser[TAG_USER_W-1:0],
                rec_bin, rec_tlast);
          end
          void'(order_q.pop_front());
        end
      end
      if (llr_out_valid) begin
        order_q.push_back(written);
      end
    end
  end

endmodule

bind dmd_out dmd_out_chk u_dmd_out_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .llr_out_valid        (llr_out_valid),
    .llr_out_rec          (llr_out_rec),
    .rec_tvalid           (rec_tvalid),
    .rec_tready           (rec_tready),
    .rec_tdata            (rec_tdata),
    .rec_tlast            (rec_tlast),
    .rec_tuser            (rec_tuser),
    .out_vin_credit       (out_vin_credit),
    .out_vin_done         (out_vin_done),
    .out_vin_done_ctx     (out_vin_done_ctx),
    .out_regs_sent        (out_regs_sent),
    .out_regs_detected    (out_regs_detected),
    .out_regs_detected_ctx(out_regs_detected_ctx),
    .out_regs_detected_bin(out_regs_detected_bin),
    .stored_q             (stored_q),
    .land_q               (land_q),
    .slot_used_q          (slot_used_q),
    .slot_full_q          (slot_full_q),
    .queue_copy_q         (queue_copy_q)
);
