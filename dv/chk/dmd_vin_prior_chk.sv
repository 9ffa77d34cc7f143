// =============================================================================
// dmd_vin_prior_chk.sv : prior FIFO and pairing assertions
// =============================================================================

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
    input logic        [PRIOR_LATE_DEPTH-1:0] prior_late_weak,
    input logic        [    PRIOR_OWED_W-1:0] prior_owed,
    input prior_tag_t                         prior_head_tag,
    input logic                               prior_head_repeat,
    input logic                               head_mismatch,
    input rec_status_e                        head_status,
    input rec_status_e                        head_accept_status,
    input ctx_mode_t   [            NCTX-1:0] regs_mode_active,
    input slot_meta_t                         vin_rot_meta,
    input logic        [    PRIOR_DATA_W-1:0] vin_apri_prior,
    input logic        [          GAIN_W-1:0] vin_apri_gain,
    input logic        [       ROT_LOADS-1:0] vin_rot_load
);

  localparam int LATE = PRIOR_LATE_DEPTH;
  localparam int LATE_ENTRIES = 4;
  localparam int OWED_BITS = 16;

  // ---------------------------------------------------------------------------
  // Reference of section 5.4
  // ---------------------------------------------------------------------------
  logic                                     ref_prior_tready;
  logic       [$clog2(PRIOR_DEPTH + 2)-1:0] ref_count;
  logic                                     ref_head_ripe;
  prior_tag_t                               ref_head_tag;
  logic       [           PRIOR_DATA_W-1:0] ref_head_data;
  logic                                     ref_head_repeat;
  logic       [                   LATE-1:0] ref_late_hit;
  logic       [                   LATE-1:0] ref_late_gone;
  logic       [                   LATE-1:0] ref_late_oldest;
  logic                                     ref_oldest_hit;
  logic                                     ref_head_late;
  logic                                     ref_head_suspect;
  logic                                     ref_beat_ok;
  logic                                     ref_drop;
  logic                                     ref_take;
  logic                                     ref_match;
  logic                                     ref_refuse;
  logic                                     ref_consume;
  logic                                     ref_beatless;
  logic                                     ref_weaken;
  logic                                     ref_harden;
  logic                                     ref_shed;
  logic                                     ref_enlist;
  logic                                     ref_join_weak;
  logic                                     ref_refused;
  logic       [                   LATE-1:0] ref_late_valid;
  prior_tag_t [                   LATE-1:0] ref_late_tag;
  logic       [                   LATE-1:0] ref_late_weak;
  logic       [                   LATE-1:0] ref_late_expiry;
  logic       [           PRIOR_OWED_W-1:0] ref_owed;

  dmd_vin_prior_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_n),
      .prior_tvalid    (prior_tvalid),
      .prior_tready    (prior_tready),
      .prior_tdata     (prior_tdata),
      .prior_tuser     (prior_tuser),
      .vec_tvalid      (vec_tvalid),
      .vec_tready      (vec_tready),
      .vec_tuser       (vec_tuser),
      .ref_prior_tready(ref_prior_tready),
      .ref_count       (ref_count),
      .ref_head_ripe   (ref_head_ripe),
      .ref_head_tag    (ref_head_tag),
      .ref_head_data   (ref_head_data),
      .ref_head_repeat (ref_head_repeat),
      .ref_late_hit    (ref_late_hit),
      .ref_late_gone   (ref_late_gone),
      .ref_late_oldest (ref_late_oldest),
      .ref_oldest_hit  (ref_oldest_hit),
      .ref_head_late   (ref_head_late),
      .ref_head_suspect(ref_head_suspect),
      .ref_beat_ok     (ref_beat_ok),
      .ref_drop        (ref_drop),
      .ref_take        (ref_take),
      .ref_match       (ref_match),
      .ref_refuse      (ref_refuse),
      .ref_consume     (ref_consume),
      .ref_beatless    (ref_beatless),
      .ref_weaken      (ref_weaken),
      .ref_harden      (ref_harden),
      .ref_shed        (ref_shed),
      .ref_enlist      (ref_enlist),
      .ref_join_weak   (ref_join_weak),
      .ref_refused     (ref_refused),
      .ref_late_valid  (ref_late_valid),
      .ref_late_tag    (ref_late_tag),
      .ref_late_weak   (ref_late_weak),
      .ref_late_expiry (ref_late_expiry),
      .ref_owed        (ref_owed)
  );

  logic             prior_bit;
  logic [CTX_W-1:0] ctx;
  logic             handshake;
  logic             mismatch;
  logic             late_tags_equal;
  logic             late_weak_equal;
  logic             late_order;

  assign prior_bit = vec_tuser[VEC_USER_W-1];
  assign ctx       = vec_tuser[CTX_W-1:0];
  assign handshake = vec_tvalid && vec_tready;
  assign mismatch  = ref_take && !ref_match;

  // Tags and marks of empty entries are free
  always_comb begin
    late_tags_equal = 1'b1;
    late_weak_equal = 1'b1;
    for (int i = 0; i < LATE; i++) begin
      if (ref_late_valid[i] && (prior_late_tag[i] !== ref_late_tag[i])) late_tags_equal = 1'b0;
      if (ref_late_valid[i] && (prior_late_weak[i] !== ref_late_weak[i])) late_weak_equal = 1'b0;
    end
  end

  // Entries fill the list from the newest, and a weak entry has only weak
  // entries older than it
  always_comb begin
    late_order = 1'b1;
    for (int i = 1; i < LATE; i++) begin
      if (prior_late_valid[i] && !prior_late_valid[i-1]) late_order = 1'b0;
      if (prior_late_valid[i] && prior_late_weak[i-1] && !prior_late_weak[i]) late_order = 1'b0;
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
      (ref_take && ref_match && (head_status == ST_OK)) ? ref_head_data : PRIOR_DATA_W'(0)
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
  assert property (@(posedge clk) disable iff (!rst_n) prior_tready == ref_prior_tready);

  a_prior_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count <= PRIOR_DEPTH);

  // A beat can be taken from the second cycle after its acceptance, unless
  // it is late
  a_prior_beat_ok :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ok == ref_beat_ok);

  // The head is the oldest beat not yet taken, so nothing is lost, repeated
  // or reordered, and a late beat is dropped when it ripens
  a_prior_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_head_ripe |-> (prior_head_tag == ref_head_tag));

  // The copy of a beat sent twice in a row repeats, and reset forgets the
  // last beat
  a_prior_head_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_head_ripe |-> (prior_head_repeat == ref_head_repeat));

  // ---------------------------------------------------------------------------
  // Refused mark and late list
  // ---------------------------------------------------------------------------
  // The list length and the count's saturation are fixed by the document,
  // not by the build
  initial begin
    a_prior_late_entries : assert (PRIOR_LATE_DEPTH == LATE_ENTRIES);
    a_prior_owed_bits : assert (PRIOR_OWED_W == OWED_BITS);
  end

  a_prior_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_count != '0) |-> (prior_refused == ref_refused));

  a_prior_late_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prior_late_valid == ref_late_valid);

  a_prior_late_tags :
  assert property (@(posedge clk) disable iff (!rst_n) late_tags_equal);

  a_prior_late_weak :
  assert property (@(posedge clk) disable iff (!rst_n) late_weak_equal);

  a_prior_weak_older :
  assert property (@(posedge clk) disable iff (!rst_n) late_order);

  a_prior_owed :
  assert property (@(posedge clk) disable iff (!rst_n) prior_owed == ref_owed);

  // ---------------------------------------------------------------------------
  // Pairing
  // ---------------------------------------------------------------------------
  // P1: without a beat a PRIOR vector goes only as a PRIOR record of its own
  a_prior_beatless :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_beatless |-> ((head_status == ST_PRIOR) && (record_status(
      head_accept_status
  ) == ST_PRIOR)));

  // P2 and P3: the record is the vector's own unless the beat differs
  a_prior_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) ref_take |-> ((record_status(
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
    .prior_late_weak   (prior_late_weak),
    .prior_owed        (prior_owed),
    .prior_head_tag    (prior_head_tag),
    .prior_head_repeat (prior_head_repeat),
    .head_mismatch     (head_mismatch),
    .head_status       (head_status),
    .head_accept_status(head_accept_status),
    .regs_mode_active  (regs_mode_active),
    .vin_rot_meta      (vin_rot_meta),
    .vin_apri_prior    (vin_apri_prior),
    .vin_apri_gain     (vin_apri_gain),
    .vin_rot_load      (vin_rot_load)
);
