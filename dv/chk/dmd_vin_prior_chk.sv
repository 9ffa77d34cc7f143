// =============================================================================
// dmd_vin_prior_chk.sv : prior FIFO and pairing assertions
// =============================================================================

// The checker keeps its own queue of accepted beats, drop and realignment
// state, taken from the interface document alone, and compares the unit's
// registered terms and outputs with it
module dmd_vin_prior_chk
  import dmd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           prior_tvalid,
    input logic                           prior_tready,
    input logic        [PRIOR_DATA_W-1:0] prior_tdata,
    input logic                           prior_tlast,
    input logic        [PRIOR_USER_W-1:0] prior_tuser,
    input logic                           vec_tvalid,
    input logic                           vec_tready,
    input logic                           vec_tlast,
    input logic        [  VEC_USER_W-1:0] vec_tuser,
    input logic                           beat_ok_q,
    input logic        [        NCTX-1:0] realign_q,
    input prior_tag_t                     prior_head_tag,
    input logic                           prior_head_last,
    input rec_status_e                    head_status,
    input rec_status_e                    head_accept_status,
    input ctx_mode_t   [        NCTX-1:0] regs_mode_active,
    input slot_meta_t                     vin_rot_meta,
    input logic        [PRIOR_DATA_W-1:0] vin_apri_prior,
    input logic        [      GAIN_W-1:0] vin_apri_gain,
    input logic        [   ROT_LOADS-1:0] vin_rot_load
);

  localparam int SLOTS = PRIOR_DEPTH + 1;
  localparam int CNT_W = $clog2(SLOTS + 1);

  // ---------------------------------------------------------------------------
  // Queue of accepted beats, oldest first
  // ---------------------------------------------------------------------------
  logic       [SLOTS-1:0]                   q_ripe_q;
  logic       [SLOTS-1:0]                   q_last_q;
  prior_tag_t [SLOTS-1:0]                   q_tag_q;
  logic       [SLOTS-1:0][PRIOR_DATA_W-1:0] q_data_q;
  logic       [CNT_W-1:0]                   q_count_q;
  logic                                     drop_q;
  logic       [ NCTX-1:0]                   realign_model_q;
  logic                                     ready_q;

  logic                                     accept;
  logic                                     handshake;
  logic                                     prior_bit;
  logic       [CTX_W-1:0]                   ctx;
  logic                                     head_avail;
  logic                                     head_ok;
  logic                                     take;
  logic                                     mismatch;
  logic                                     drop_pop;
  logic                                     pop;

  assign accept     = prior_tvalid && prior_tready;
  assign handshake  = vec_tvalid && vec_tready;
  assign prior_bit  = vec_tuser[VEC_USER_W-1];
  assign ctx        = vec_tuser[CTX_W-1:0];

  // A beat accepted in cycle t ripens at the end of t + 1
  assign head_avail = (q_count_q != '0) && q_ripe_q[0];
  assign head_ok    = head_avail && !drop_q;
  assign take       = handshake && prior_bit && !realign_model_q[ctx] && head_ok;
  assign mismatch   = take && (q_tag_q[0] != vec_tuser[PRIOR_USER_W-1:0]);
  assign drop_pop   = drop_q && head_avail;
  assign pop        = take || drop_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q       <= '0;
      q_ripe_q        <= '0;
      drop_q          <= 1'b0;
      realign_model_q <= '0;
      ready_q         <= 1'b1;
    end else begin
      logic [CNT_W-1:0] count;
      count = q_count_q;
      // Ripen, pop, then push
      for (int e = 0; e < SLOTS; e++) begin
        if (CNT_W'(e) < count) q_ripe_q[e] <= 1'b1;
      end
      if (pop) begin
        for (int e = 0; e < SLOTS - 1; e++) begin
          q_ripe_q[e] <= (CNT_W'(e + 1) < count);
          q_last_q[e] <= q_last_q[e+1];
          q_tag_q[e]  <= q_tag_q[e+1];
          q_data_q[e] <= q_data_q[e+1];
        end
        count = count - CNT_W'(1);
      end
      if (accept && (count < CNT_W'(SLOTS))) begin
        q_ripe_q[count] <= 1'b0;
        q_last_q[count] <= prior_tlast;
        q_tag_q[count]  <= prior_tuser;
        q_data_q[count] <= prior_tdata;
      end
      q_count_q <= count + CNT_W'(accept);
      drop_q <= (mismatch && !q_last_q[0]) || (drop_q && !(drop_pop && q_last_q[0]));
      if (handshake) begin
        realign_model_q[ctx] <= (realign_model_q[ctx] || mismatch) && !vec_tlast;
      end
      ready_q <= ((CNT_W + 1)'(q_count_q) + (CNT_W + 1)'(accept)) < (CNT_W + 1)'(PRIOR_DEPTH);
    end
  end

  // ---------------------------------------------------------------------------
  // Expected prior and gain of each first slot, LAT_VIN cycles on
  // ---------------------------------------------------------------------------
  logic [LAT_VIN-1:0][PRIOR_DATA_W-1:0] hist_prior_q;
  logic [LAT_VIN-1:0][      GAIN_W-1:0] hist_gain_q;
  logic [LAT_VIN-1:0]                   hist_ext_q;

  // Only a taken, matching beat of a vector admitted OK reaches the slot
  always_ff @(posedge clk) begin
    hist_prior_q <= {
      hist_prior_q[LAT_VIN-2:0],
      (take && !mismatch && (head_status == ST_OK)) ? q_data_q[0] : PRIOR_DATA_W'(0)
    };
    hist_gain_q <= {
      hist_gain_q[LAT_VIN-2:0], (head_status == ST_OK) ? regs_mode_active[ctx].gain : GAIN_W'(0)
    };
    hist_ext_q <= {hist_ext_q[LAT_VIN-2:0], (head_status == ST_OK) && regs_mode_active[ctx].ext};
  end

  // ---------------------------------------------------------------------------
  // Port and FIFO
  // ---------------------------------------------------------------------------
  a_prior_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !prior_tready);

  // Ready in t + 1 exactly when the beats accepted up to t, less those taken
  // before t, are fewer than PRIOR_DEPTH
  a_prior_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) prior_tready == (rst_n && ready_q));

  a_prior_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_q <= CNT_W'(PRIOR_DEPTH));

  // The head can be taken exactly from the second cycle after its acceptance
  a_prior_beat_ok :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ok_q == head_ok);

  // The head is the oldest beat not yet taken, so nothing is lost, repeated
  // or reordered
  a_prior_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_avail |-> ((prior_head_tag == q_tag_q[0]) && (prior_head_last == q_last_q[0])));

  // ---------------------------------------------------------------------------
  // Pairing and realignment
  // ---------------------------------------------------------------------------
  a_prior_realign :
  assert property (@(posedge clk) disable iff (!rst_n) realign_q == realign_model_q);

  a_prior_realign_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (handshake && vec_tlast) |=> !realign_q[$past(
      ctx
  )]);

  // P2: without a beat a PRIOR vector goes only as a void PRIOR record
  a_prior_void :
  assert property (@(posedge clk) disable iff (!rst_n)
      (handshake && prior_bit && !take) |->
      ((head_status == ST_PRIOR) && (head_accept_status == ST_PRIOR)));

  a_prior_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ((head_accept_status == ST_PRIOR) == mismatch) && (head_status != ST_PRIOR));

  a_plain_unpaired :
  assert property (@(posedge clk) disable iff (!rst_n)
      (handshake && !prior_bit) |-> (head_accept_status != ST_PRIOR));

  // ---------------------------------------------------------------------------
  // Beat and gain beside the slot
  // ---------------------------------------------------------------------------
  a_prior_slot_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && !vin_rot_meta.second) |->
      ((vin_apri_prior == hist_prior_q[LAT_VIN-1]) &&
       (vin_apri_gain == hist_gain_q[LAT_VIN-1]) &&
       (vin_rot_meta.lmode.ext == hist_ext_q[LAT_VIN-1])));

  a_prior_second_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vin_rot_meta.valid && vin_rot_meta.second) |->
      ((vin_apri_prior == $past(
      vin_apri_prior
  )) && (vin_apri_gain == $past(
      vin_apri_gain
  ))));

  a_rot_load_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      vin_rot_load == {ROT_LOADS{vin_rot_meta.valid}});

endmodule

bind dmd_vin dmd_vin_prior_chk u_dmd_vin_prior_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .prior_tvalid      (prior_tvalid),
    .prior_tready      (prior_tready),
    .prior_tdata       (prior_tdata),
    .prior_tlast       (prior_tlast),
    .prior_tuser       (prior_tuser),
    .vec_tvalid        (vec_tvalid),
    .vec_tready        (vec_tready),
    .vec_tlast         (vec_tlast),
    .vec_tuser         (vec_tuser),
    .beat_ok_q         (beat_ok_q),
    .realign_q         (realign_q),
    .prior_head_tag    (prior_head_tag),
    .prior_head_last   (prior_head_last),
    .head_status       (head_status),
    .head_accept_status(head_accept_status),
    .regs_mode_active  (regs_mode_active),
    .vin_rot_meta      (vin_rot_meta),
    .vin_apri_prior    (vin_apri_prior),
    .vin_apri_gain     (vin_apri_gain),
    .vin_rot_load      (vin_rot_load)
);
