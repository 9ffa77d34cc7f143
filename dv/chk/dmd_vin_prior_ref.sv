// =============================================================================
// dmd_vin_prior_ref.sv : reference prior FIFO, late list and pairing
// =============================================================================

module dmd_vin_prior_ref
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Prior stream handshake
    input logic                    prior_tvalid,
    input logic                    prior_tready,
    input logic [PRIOR_DATA_W-1:0] prior_tdata,
    input logic [PRIOR_USER_W-1:0] prior_tuser,

    // Vector stream handshake
    input logic                  vec_tvalid,
    input logic                  vec_tready,
    input logic [VEC_USER_W-1:0] vec_tuser,

    // Port and FIFO
    output logic                                     ref_prior_tready,
    output logic       [$clog2(PRIOR_DEPTH + 2)-1:0] ref_count,
    output logic                                     ref_head_ripe,
    output prior_tag_t                               ref_head_tag,
    output logic       [           PRIOR_DATA_W-1:0] ref_head_data,
    output logic                                     ref_head_repeat,

    // Head beat against the list
    output logic [PRIOR_LATE_DEPTH-1:0] ref_late_hit,
    output logic [PRIOR_LATE_DEPTH-1:0] ref_late_gone,
    output logic [PRIOR_LATE_DEPTH-1:0] ref_late_oldest,
    output logic                        ref_oldest_hit,
    output logic                        ref_head_late,
    output logic                        ref_head_suspect,
    output logic                        ref_beat_ok,
    output logic                        ref_drop,

    // Admitted vector with PRIOR set
    output logic ref_take,
    output logic ref_match,
    output logic ref_refuse,
    output logic ref_consume,
    output logic ref_beatless,
    output logic ref_weaken,
    output logic ref_harden,
    output logic ref_shed,
    output logic ref_enlist,
    output logic ref_join_weak,

    // Refused mark, late list, newest first, and owed count
    output logic                              ref_refused,
    output logic       [PRIOR_LATE_DEPTH-1:0] ref_late_valid,
    output prior_tag_t [PRIOR_LATE_DEPTH-1:0] ref_late_tag,
    output logic       [PRIOR_LATE_DEPTH-1:0] ref_late_weak,
    output logic       [PRIOR_LATE_DEPTH-1:0] ref_late_expiry,
    output logic       [    PRIOR_OWED_W-1:0] ref_owed
);

  localparam int SLOTS = PRIOR_DEPTH + 1;
  localparam int CNT_W = $clog2(PRIOR_DEPTH + 2);
  localparam int LATE = PRIOR_LATE_DEPTH;
  localparam int OWED_W = PRIOR_OWED_W;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Queue of accepted beats, oldest first. A beat is ripe from the second
  // cycle after its acceptance.
  logic       [       SLOTS-1:0]                   q_ripe_q;
  logic       [       SLOTS-1:0]                   q_repeat_q;
  prior_tag_t [       SLOTS-1:0]                   q_tag_q;
  logic       [       SLOTS-1:0][PRIOR_DATA_W-1:0] q_data_q;
  logic       [       CNT_W-1:0]                   q_count_q;
  logic                                            ready_q;

  // Last beat accepted since reset
  logic                                            last_valid_q;
  prior_tag_t                                      last_tag_q;
  logic       [PRIOR_DATA_W-1:0]                   last_data_q;

  logic                                            refused_q;
  logic       [        LATE-1:0]                   late_valid_q;
  prior_tag_t [        LATE-1:0]                   late_tag_q;
  logic       [        LATE-1:0]                   late_weak_q;
  logic       [        LATE-1:0]                   late_expiry_q;
  logic       [      OWED_W-1:0]                   owed_q;

  // ---------------------------------------------------------------------------
  // Decisions of the cycle
  // ---------------------------------------------------------------------------
  logic                                            accept;
  logic                                            handshake;
  logic                                            prior_bit;
  prior_tag_t                                      vec_tag;
  logic                                            accept_repeat;
  logic       [        LATE-1:0]                   firm_hit;
  logic                                            mismatch;
  logic                                            own_beat;
  logic                                            refuser_only;
  logic                                            list_empty;
  logic                                            pop;

  assign accept = prior_tvalid && prior_tready;
  assign handshake = vec_tvalid && vec_tready;
  assign prior_bit = vec_tuser[VEC_USER_W-1];
  assign vec_tag = prior_tag_t'(vec_tuser[PRIOR_USER_W-1:0]);

  assign accept_repeat = last_valid_q && (prior_tag_t'(prior_tuser) == last_tag_q) &&
      (prior_tdata == last_data_q);

  assign ref_count = q_count_q;
  assign ref_head_ripe = (q_count_q != '0) && q_ripe_q[0];
  assign ref_head_tag = q_tag_q[0];
  assign ref_head_data = q_data_q[0];
  assign ref_head_repeat = q_repeat_q[0];

  // A drop while nothing is owed removes the oldest firm entry equal to its
  // beat and every older one. Index 0 is the newest entry, and the valid
  // entries always fill the list from index 0.
  always_comb begin
    for (int i = 0; i < LATE; i++) begin
      ref_late_hit[i]    = late_valid_q[i] && (late_tag_q[i] == q_tag_q[0]);
      ref_late_oldest[i] = late_valid_q[i];
      firm_hit[i]        = ref_late_hit[i] && !late_weak_q[i];
    end
    for (int i = 0; i < LATE - 1; i++) begin
      if (late_valid_q[i+1]) ref_late_oldest[i] = 1'b0;
    end
    for (int i = 0; i < LATE; i++) begin
      ref_late_gone[i] = late_valid_q[i];
      for (int j = i + 1; j < LATE; j++) begin
        if (firm_hit[j]) ref_late_gone[i] = 1'b0;
      end
    end
  end

  // Only the oldest weak entry can be the next beat of the reading in which
  // the refused beat belonged to no vector
  assign ref_oldest_hit   = |(ref_late_hit & ref_late_oldest & late_weak_q);
  assign ref_head_late    = (owed_q != '0) || (|firm_hit);
  assign ref_head_suspect = !ref_head_late && (q_repeat_q[0] || ref_oldest_hit);
  assign ref_beat_ok      = ref_head_ripe && !ref_head_late;
  assign ref_drop         = ref_head_ripe && ref_head_late;

  // P1 to P3
  assign ref_take         = handshake && prior_bit && ref_beat_ok;
  assign ref_beatless     = handshake && prior_bit && !ref_beat_ok;
  assign ref_match        = (q_tag_q[0] == vec_tag);
  assign mismatch         = ref_take && !ref_match;
  assign ref_refuse       = mismatch && !refused_q && !ref_head_suspect;
  assign ref_consume      = ref_take && (ref_match || refused_q || ref_head_suspect);
  assign pop              = ref_consume || ref_drop;

  // List changes of the admitted vector, first match
  assign ref_join_weak    = ref_take && ref_oldest_hit && ref_match;
  assign ref_harden       = ref_take && ref_oldest_hit && !ref_match;
  assign own_beat         = ref_take && !ref_oldest_hit && ref_match;
  assign refuser_only     = own_beat && refused_q;
  assign ref_weaken       = ref_join_weak || refuser_only;
  assign list_empty       = own_beat && !refused_q;
  assign ref_shed         = mismatch && !ref_oldest_hit;
  assign ref_enlist       = mismatch || ref_beatless || ref_weaken;

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  logic       [SLOTS-1:0]                   q_ripe_d;
  logic       [SLOTS-1:0]                   q_repeat_d;
  prior_tag_t [SLOTS-1:0]                   q_tag_d;
  logic       [SLOTS-1:0][PRIOR_DATA_W-1:0] q_data_d;
  logic       [CNT_W-1:0]                   q_count_d;

  // Ripen, pop, then push
  always_comb begin
    logic [CNT_W-1:0] count;
    q_repeat_d = q_repeat_q;
    q_tag_d    = q_tag_q;
    q_data_d   = q_data_q;
    for (int e = 0; e < SLOTS; e++) begin
      q_ripe_d[e] = q_ripe_q[e] || (CNT_W'(e) < q_count_q);
    end
    count = q_count_q;
    if (pop) begin
      for (int e = 0; e < SLOTS - 1; e++) begin
        q_ripe_d[e]   = (CNT_W'(e + 1) < q_count_q);
        q_repeat_d[e] = q_repeat_q[e+1];
        q_tag_d[e]    = q_tag_q[e+1];
        q_data_d[e]   = q_data_q[e+1];
      end
      count = count - CNT_W'(1);
    end
    for (int e = 0; e < SLOTS; e++) begin
      if (accept && (CNT_W'(e) == count)) begin
        q_ripe_d[e]   = 1'b0;
        q_repeat_d[e] = accept_repeat;
        q_tag_d[e]    = prior_tag_t'(prior_tuser);
        q_data_d[e]   = prior_tdata;
      end
    end
    q_count_d = count + CNT_W'(accept);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_count_q    <= '0;
      q_ripe_q     <= '0;
      ready_q      <= 1'b1;
      last_valid_q <= 1'b0;
    end else begin
      q_count_q <= q_count_d;
      q_ripe_q  <= q_ripe_d;

      // Beats accepted up to this cycle less those taken before it
      ready_q   <= ((CNT_W + 1)'(q_count_q) + (CNT_W + 1)'(accept)) < (CNT_W + 1)'(PRIOR_DEPTH);
      if (accept) begin
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    q_repeat_q <= q_repeat_d;
    q_tag_q    <= q_tag_d;
    q_data_q   <= q_data_d;
    if (accept) begin
      last_tag_q  <= prior_tag_t'(prior_tuser);
      last_data_q <= prior_tdata;
    end
  end

  assign ref_prior_tready = rst_n && ready_q;

  // ---------------------------------------------------------------------------
  // Refused mark, late list and owed count
  // ---------------------------------------------------------------------------
  logic                    refused_d;
  logic       [  LATE-1:0] late_valid_d;
  prior_tag_t [  LATE-1:0] late_tag_d;
  logic       [  LATE-1:0] late_weak_d;
  logic       [  LATE-1:0] late_expiry_d;
  logic       [OWED_W-1:0] owed_d;

  // The mark belongs to the head, so every pop clears it
  assign refused_d = pop ? 1'b0 : (refused_q || ref_refuse);

  // The drop first, then the admitted vector
  always_comb begin
    late_valid_d  = late_valid_q;
    late_tag_d    = late_tag_q;
    late_weak_d   = late_weak_q;
    late_expiry_d = late_expiry_q;
    owed_d        = owed_q;
    if (ref_drop && (owed_q != '0)) begin
      owed_d = owed_q - OWED_W'(1);
    end else if (ref_drop) begin
      late_valid_d = late_valid_q & ~ref_late_gone;
    end
    if (ref_take && ref_oldest_hit) begin
      late_valid_d = late_valid_d & ~ref_late_oldest;
    end
    if (list_empty) begin
      late_valid_d = '0;
    end

    // The refusing vector joined last and nothing has changed the list since
    if (refuser_only) begin
      late_valid_d = late_valid_d & LATE'(1);
    end
    if (ref_shed) begin
      late_valid_d = late_valid_d & ~late_weak_q;
    end
    if (ref_weaken) begin
      late_weak_d = '1;
    end
    if (ref_harden) begin
      late_weak_d = '0;
    end
    if (ref_enlist) begin
      // Only a firm entry pushed out by an expiry is owed, because the beat of
      // a weak entry may never come
      if (ref_beatless && (&late_valid_d) && !late_weak_d[LATE-1] && (owed_d != '1)) begin
        owed_d = owed_d + OWED_W'(1);
      end
      late_valid_d  = {late_valid_d[LATE-2:0], 1'b1};
      late_tag_d    = {late_tag_q[LATE-2:0], vec_tag};
      late_weak_d   = {late_weak_d[LATE-2:0], ref_join_weak};
      late_expiry_d = {late_expiry_q[LATE-2:0], ref_beatless};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q     <= 1'b0;
      late_valid_q  <= '0;
      late_weak_q   <= '0;
      late_expiry_q <= '0;
      owed_q        <= '0;
    end else begin
      refused_q     <= refused_d;
      late_valid_q  <= late_valid_d;
      late_weak_q   <= late_weak_d;
      late_expiry_q <= late_expiry_d;
      owed_q        <= owed_d;
    end
  end

  always_ff @(posedge clk) begin
    late_tag_q <= late_tag_d;
  end

  assign ref_refused     = refused_q;
  assign ref_late_valid  = late_valid_q;
  assign ref_late_tag    = late_tag_q;
  assign ref_late_weak   = late_weak_q;
  assign ref_late_expiry = late_expiry_q;
  assign ref_owed        = owed_q;

endmodule
