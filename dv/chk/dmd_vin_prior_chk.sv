// =============================================================================
// dmd_vin_prior_chk.sv : prior FIFO and pairing assertions
// =============================================================================

// The checker keeps its own queue of accepted beats, refused mark, late list
// and owed count, taken from the interface document alone, and compares the
// unit's registered terms and outputs with it
module dmd_vin_prior_chk
  import dmd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               prior_tvalid,
    input logic                               prior_tready,
    input logic        [    PRIOR_DATA_W-1:0] prior_tdata,
    input logic        [    PRIOR_USER_W-1:0] prior_tuser,
    input logic                               vec_tvalid,
    input logic                               vec_tready,
    input logic        [      VEC_USER_W-1:0] vec_tuser,
    input logic                               beat_ok,
    input logic                               prior_refused,
    input logic        [PRIOR_LATE_DEPTH-1:0] prior_late_valid,
    input prior_tag_t  [PRIOR_LATE_DEPTH-1:0] prior_late_tag,
    input logic        [    PRIOR_OWED_W-1:0] prior_owed,
    input prior_tag_t                         prior_head_tag,
    input logic                               head_mismatch,
    input rec_status_e                        head_status,
    input rec_status_e                        head_accept_status,
    input ctx_mode_t   [            NCTX-1:0] regs_mode_active,
    input slot_meta_t                         vin_rot_meta,
    input logic        [    PRIOR_DATA_W-1:0] vin_apri_prior,
    input logic        [          GAIN_W-1:0] vin_apri_gain,
    input logic        [       ROT_LOADS-1:0] vin_rot_load
);

  localparam int SLOTS = PRIOR_DEPTH + 1;
  localparam int CNT_W = $clog2(SLOTS + 1);
  localparam int LATE = PRIOR_LATE_DEPTH;
  localparam int LATE_ENTRIES = 4;
  localparam int OWED_W = 16;

  // ---------------------------------------------------------------------------
  // Queue of accepted beats, oldest first, refused mark, late list and owed
  // count
  // ---------------------------------------------------------------------------
  logic       [ SLOTS-1:0]                   q_ripe_q;
  prior_tag_t [ SLOTS-1:0]                   q_tag_q;
  logic       [ SLOTS-1:0][PRIOR_DATA_W-1:0] q_data_q;
  logic       [ CNT_W-1:0]                   q_count_q;
  logic                                      refused_q;
  logic                                      ready_q;
  logic       [  LATE-1:0]                   late_valid_q;
  prior_tag_t [  LATE-1:0]                   late_tag_q;
  logic       [OWED_W-1:0]                   owed_q;

  logic                                      accept;
  logic                                      handshake;
  logic                                      prior_bit;
  logic       [ CTX_W-1:0]                   ctx;
  prior_tag_t                                vec_tag;
  logic                                      head_ripe;
  logic       [  LATE-1:0]                   late_hit;
  logic       [  LATE-1:0]                   late_keep;
  logic                                      head_late;
  logic                                      model_beat_ok;
  logic                                      drop;
  logic                                      take;
  logic                                      match;
  logic                                      mismatch;
  logic                                      refuse;
  logic                                      consume;
  logic                                      beatless;
  logic                                      enlist;
  logic                                      pop;
  logic                                      late_tags_equal;

  assign accept    = prior_tvalid && prior_tready;
  assign handshake = vec_tvalid && vec_tready;
  assign prior_bit = vec_tuser[VEC_USER_W-1];
  assign ctx       = vec_tuser[CTX_W-1:0];
  assign vec_tag   = prior_tag_t'(vec_tuser[PRIOR_USER_W-1:0]);

  // A beat accepted in cycle t ripens at the end of t + 1
  assign head_ripe = (q_count_q != '0) && q_ripe_q[0];

  // A drop while nothing is owed keeps the entries newer than the oldest one
  // equal to its beat, index 0 the newest
  always_comb begin
    for (int i = 0; i < LATE; i++) begin
      late_hit[i] = late_valid_q[i] && (late_tag_q[i] == q_tag_q[0]);
    end
    for (int i = 0; i < LATE; i++) begin
      late_keep[i] = 1'b0;
      for (int j = i + 1; j < LATE; j++) begin
        late_keep[i] = late_keep[i] || late_hit[j];
      end
    end
  end

  always_comb begin
    late_tags_equal = 1'b1;
    for (int i = 0; i < LATE; i++) begin
      if (late_valid_q[i] && (prior_late_tag[i] != late_tag_q[i])) late_tags_equal = 1'b0;
    end
  end

  assign head_late     = (|late_hit) || (owed_q != '0);
  assign model_beat_ok = head_ripe && !head_late;
  assign drop          = head_ripe && head_late;
  assign take          = handshake && prior_bit && model_beat_ok;
  assign match         = (q_tag_q[0] == vec_tag);
  assign mismatch      = take && !match;
  assign refuse        = mismatch && !refused_q;
  assign consume       = take && (match || refused_q);
  assign beatless      = handshake && prior_bit && !model_beat_ok;
  assign enlist        = mismatch || beatless || (take && match && refused_q);
  assign pop           = consume || drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q    <= '0;
      q_ripe_q     <= '0;
      refused_q    <= 1'b0;
      late_valid_q <= '0;
      owed_q       <= '0;
      ready_q      <= 1'b1;
    end else begin
      logic [ CNT_W-1:0] count;
      logic [  LATE-1:0] valid;
      logic [OWED_W-1:0] owed;

      // Ripen, pop, then push
      count = q_count_q;
      for (int e = 0; e < SLOTS; e++) begin
        if (CNT_W'(e) < count) q_ripe_q[e] <= 1'b1;
      end
      if (pop) begin
        for (int e = 0; e < SLOTS - 1; e++) begin
          q_ripe_q[e] <= (CNT_W'(e + 1) < count);
          q_tag_q[e]  <= q_tag_q[e+1];
          q_data_q[e] <= q_data_q[e+1];
        end
        count = count - CNT_W'(1);
      end
      if (accept && (count < CNT_W'(SLOTS))) begin
        q_ripe_q[count] <= 1'b0;
        q_tag_q[count]  <= prior_tuser;
        q_data_q[count] <= prior_tdata;
      end
      q_count_q <= count + CNT_W'(accept);
      ready_q   <= ((CNT_W + 1)'(q_count_q) + (CNT_W + 1)'(accept)) < (CNT_W + 1)'(PRIOR_DEPTH);

      // The mark belongs to the head, so every pop clears it
      refused_q <= pop ? 1'b0 : (refused_q || refuse);

      // The drop first, then the admitted vector
      valid = late_valid_q;
      owed  = owed_q;
      if (drop && (owed != '0)) begin
        owed = owed - OWED_W'(1);
      end else if (drop) begin
        valid = valid & late_keep;
      end
      if (take && match) begin
        valid = '0;
        owed  = '0;
      end
      if (enlist) begin
        if (beatless && (&valid) && (owed != '1)) owed = owed + OWED_W'(1);
        valid = {valid[LATE-2:0], 1'b1};
        late_tag_q <= {late_tag_q[LATE-2:0], vec_tag};
      end
      late_valid_q <= valid;
      owed_q       <= owed;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected prior and gain of each first slot, LAT_VIN cycles on
  // ---------------------------------------------------------------------------
  logic [LAT_VIN-1:0][PRIOR_DATA_W-1:0] hist_prior_q;
  logic [LAT_VIN-1:0][      GAIN_W-1:0] hist_gain_q;
  logic [LAT_VIN-1:0]                   hist_ext_q;

  // Only a consumed, matching beat of a vector admitted OK reaches the slot
  always_ff @(posedge clk) begin
    hist_prior_q <= {
      hist_prior_q[LAT_VIN-2:0],
      (take && match && (head_status == ST_OK)) ? q_data_q[0] : PRIOR_DATA_W'(0)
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
  // before t, are fewer than PRIOR_DEPTH. The sampled reset covers the edge
  // that ends it, which disable iff does not see.
  a_prior_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) prior_tready == (rst_n && ready_q));

  a_prior_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) q_count_q <= CNT_W'(PRIOR_DEPTH));

  // A beat can be taken from the second cycle after its acceptance, unless
  // it is late
  a_prior_beat_ok :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ok == model_beat_ok);

  // The head is the oldest beat not yet taken, so nothing is lost, repeated
  // or reordered, and a late beat is dropped when it ripens
  a_prior_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ripe |-> (prior_head_tag == q_tag_q[0]));

  // ---------------------------------------------------------------------------
  // Refused mark and late list
  // ---------------------------------------------------------------------------
  // The list length is fixed by the document, not by the build
  initial begin
    a_prior_late_entries : assert (PRIOR_LATE_DEPTH == LATE_ENTRIES);
  end

  a_prior_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (q_count_q != '0) |-> (prior_refused == refused_q));

  a_prior_late_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prior_late_valid == late_valid_q);

  a_prior_late_tags :
  assert property (@(posedge clk) disable iff (!rst_n) late_tags_equal);

  a_prior_owed :
  assert property (@(posedge clk) disable iff (!rst_n) OWED_W'(prior_owed) == owed_q);

  // ---------------------------------------------------------------------------
  // Pairing
  // ---------------------------------------------------------------------------
  // P1: without a beat a PRIOR vector goes only as a PRIOR record of its own
  a_prior_beatless :
  assert property (@(posedge clk) disable iff (!rst_n)
      beatless |-> ((head_status == ST_PRIOR) && (record_status(
      head_accept_status
  ) == ST_PRIOR)));

  // P2 and P3: the record is the vector's own unless the beat differs
  a_prior_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> ((record_status(
      head_accept_status
  ) == ST_PRIOR) == mismatch) && (head_status != ST_PRIOR) && (head_mismatch == mismatch));

  a_plain_unpaired :
  assert property (@(posedge clk) disable iff (!rst_n) (handshake && !prior_bit) |-> (record_status(
      head_accept_status
  ) != ST_PRIOR));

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
    .prior_tuser       (prior_tuser),
    .vec_tvalid        (vec_tvalid),
    .vec_tready        (vec_tready),
    .vec_tuser         (vec_tuser),
    .beat_ok           (beat_ok),
    .prior_refused     (prior_refused),
    .prior_late_valid  (prior_late_valid),
    .prior_late_tag    (prior_late_tag),
    .prior_owed        (prior_owed),
    .prior_head_tag    (prior_head_tag),
    .head_mismatch     (head_mismatch),
    .head_status       (head_status),
    .head_accept_status(head_accept_status),
    .regs_mode_active  (regs_mode_active),
    .vin_rot_meta      (vin_rot_meta),
    .vin_apri_prior    (vin_apri_prior),
    .vin_apri_gain     (vin_apri_gain),
    .vin_rot_load      (vin_rot_load)
);
