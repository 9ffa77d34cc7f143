// =============================================================================
// dmd_top_chk.sv : port handshake and source rule assertions
// =============================================================================

// The source rule can be switched off with +dmd_no_source_rule for tests that
// break it on purpose to provoke stale records.
module dmd_top_chk
  import dmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   apb_pready,
    input logic                   chan_tvalid,
    input logic                   chan_tready,
    input logic [CHAN_DATA_W-1:0] chan_tdata,
    input logic                   chan_tlast,
    input logic [CHAN_USER_W-1:0] chan_tuser,
    input logic                   vec_tvalid,
    input logic                   vec_tready,
    input logic [ VEC_DATA_W-1:0] vec_tdata,
    input logic                   vec_tlast,
    input logic [ VEC_USER_W-1:0] vec_tuser,
    input logic                   rec_tvalid,
    input logic                   rec_tready,
    input logic [ REC_DATA_W-1:0] rec_tdata,
    input logic                   rec_tlast,
    input logic [ REC_USER_W-1:0] rec_tuser,
    input logic                   irq
);

  // The record's tuser repeats the vector's context, tone and generation,
  // not its PRIOR bit
  localparam int TAG_W = CTX_W + TONE_W + GEN_W;
  localparam int NGEN = 1 << GEN_W;

  typedef struct packed {
    logic             last;
    logic [TAG_W-1:0] user;
  } vec_tag_t;

  logic                                  source_rule_on;
  logic                                  powered_up;
  logic                                  reset_window;
  logic                                  rst_past_q;
  logic                                  rst_past2_q;
  vec_tag_t                              accepted_q        [$];

  logic                                  chan_beat;
  logic                                  vec_beat;
  logic                                  rec_beat;
  logic     [      CTX_W-1:0]            chan_ctx;
  logic     [      GEN_W-1:0]            chan_gen;
  logic     [      CTX_W-1:0]            vec_ctx;
  logic     [      GEN_W-1:0]            vec_gen;
  logic                                  chan_start;
  logic                                  chan_offer;
  logic                                  chan_prev_valid_q;
  logic                                  chan_prev_last_q;
  logic     [CHAN_USER_W-1:0]            chan_prev_user_q;
  logic     [       NCTX-1:0]            write_seen_q;
  logic     [       NCTX-1:0][GEN_W-1:0] write_gen_q;
  logic     [       NCTX-1:0][ NGEN-1:0] tlast_seen_q;
  logic                                  chan_new_gen;
  logic                                  current_closed;
  logic                                  source_ok;
  logic                                  offer_ok;

  initial begin
    source_rule_on = !$test$plusargs("dmd_no_source_rule");
  end

  // A register whose reset input is already low at time zero keeps its start
  // value until the first clock edge runs its reset branch, because the
  // simulator sees no reset edge. The quiet check therefore starts at the
  // second edge of the run. Later resets are checked from their first edge.
  initial begin
    powered_up = 1'b0;
    @(posedge clk);
    powered_up = 1'b1;
  end

  assign chan_beat = chan_tvalid && chan_tready;
  assign vec_beat  = vec_tvalid && vec_tready;
  assign rec_beat  = rec_tvalid && rec_tready;

  assign chan_ctx  = chan_tuser[CTX_W-1:0];
  assign chan_gen  = chan_tuser[CTX_W+TONE_W+:GEN_W];
  assign vec_ctx   = vec_tuser[CTX_W-1:0];
  assign vec_gen   = vec_tuser[CTX_W+TONE_W+:GEN_W];

  // ---------------------------------------------------------------------------
  // Reset: outputs quiet up to the second edge after release
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_past_q  <= 1'b0;
      rst_past2_q <= 1'b0;
    end else begin
      rst_past_q  <= 1'b1;
      rst_past2_q <= rst_past_q;
    end
  end

  assign reset_window = !rst_n || !rst_past_q || !rst_past2_q;

  a_quiet_in_reset :
  assert property (@(posedge clk) (powered_up && reset_window) |->
      (!chan_tready && !vec_tready && !rec_tvalid && !apb_pready && !irq));

  // ---------------------------------------------------------------------------
  // Stream stability, sources and the record master
  // ---------------------------------------------------------------------------
  a_chan_source_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      chan_tvalid && !chan_tready
  ) |-> (chan_tvalid && $stable(
      chan_tdata
  ) && $stable(
      chan_tuser
  ) && $stable(
      chan_tlast
  )));

  a_vec_source_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      vec_tvalid && !vec_tready
  ) |-> (vec_tvalid && $stable(
      vec_tdata
  ) && $stable(
      vec_tuser
  ) && $stable(
      vec_tlast
  )));

  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rec_tvalid && !rec_tready
  ) |-> (rec_tvalid && $stable(
      rec_tdata
  ) && $stable(
      rec_tuser
  ) && $stable(
      rec_tlast
  )));

  // ---------------------------------------------------------------------------
  // One record per accepted vector, in acceptance order
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q.delete();
    end else begin
      if (rec_beat) begin
        if (accepted_q.size() == 0) begin
          $error("dmd_top_chk: record with no accepted vector");
        end else begin
          if ((accepted_q[0].user != rec_tuser[TAG_W-1:0]) ||
              (accepted_q[0].last != rec_tlast)) begin
            $error("dmd_top_chk: record %h last %b, expected %h last %b", rec_tuser[TAG_W-1:0],
                   rec_tlast, accepted_q[0].user, accepted_q[0].last);
          end
          void'(accepted_q.pop_front());
        end
      end
      if (vec_beat) begin
        accepted_q.push_back('{last: vec_tlast, user: vec_tuser[TAG_W-1:0]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Source rule: a context's next generation is written only after the
  // vector with tlast of its current generation has been accepted
  // ---------------------------------------------------------------------------
  assign chan_start = chan_beat &&
      (!chan_prev_valid_q || chan_prev_last_q || (chan_tuser[CTX_W-1:0] !=
      chan_prev_user_q[CTX_W-1:0]) || (chan_gen != chan_prev_user_q[CTX_W+TONE_W+:GEN_W]));

  assign chan_new_gen = !write_seen_q[chan_ctx] || (write_gen_q[chan_ctx] != chan_gen);

  // The tlast vector of a generation can be accepted before that
  // generation's write starts, for instance when it was held as the next
  // generation and expired. Acceptance in this cycle counts as well.
  assign current_closed = tlast_seen_q[chan_ctx][write_gen_q[chan_ctx]] ||
      (vec_beat && vec_tlast && (vec_ctx == chan_ctx) && (vec_gen == write_gen_q[chan_ctx]));

  assign source_ok = !chan_start || !write_seen_q[chan_ctx] ||
      (write_gen_q[chan_ctx] == chan_gen) || current_closed;

  // A first beat on offer cannot be withdrawn, so a write that waits for the
  // rule while its first beat is offered holds back every other context's
  // write. The rule is therefore checked on offer as well as on acceptance.
  assign chan_offer = chan_tvalid &&
      (!chan_prev_valid_q || chan_prev_last_q || (chan_tuser[CTX_W-1:0] !=
      chan_prev_user_q[CTX_W-1:0]) || (chan_gen != chan_prev_user_q[CTX_W+TONE_W+:GEN_W]));

  assign offer_ok = !chan_offer || !write_seen_q[chan_ctx] ||
      (write_gen_q[chan_ctx] == chan_gen) || current_closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_prev_valid_q <= 1'b0;
      chan_prev_last_q  <= 1'b0;
      chan_prev_user_q  <= '0;
      write_seen_q      <= '0;
      write_gen_q       <= '0;
      tlast_seen_q      <= '0;
    end else begin
      if (chan_beat) begin
        chan_prev_valid_q <= 1'b1;
        chan_prev_last_q  <= chan_tlast;
        chan_prev_user_q  <= chan_tuser;
      end

      // A new write keeps the marks of its own generation and the next one,
      // whose tlast vectors may already have been accepted. Older marks
      // belong to packets that are closed.
      if (chan_start && chan_new_gen) begin
        write_seen_q[chan_ctx] <= 1'b1;
        write_gen_q[chan_ctx]  <= chan_gen;
        for (int g = 0; g < NGEN; g++) begin
          if ((GEN_W'(g) != chan_gen) && (GEN_W'(g) != GEN_W'(chan_gen + 1'b1))) begin
            tlast_seen_q[chan_ctx][g] <= 1'b0;
          end
        end
      end
      if (vec_beat && vec_tlast) begin
        tlast_seen_q[vec_ctx][vec_gen] <= 1'b1;
      end
    end
  end

  a_source_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !source_rule_on) source_ok);

  a_source_rule_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !source_rule_on) offer_ok);

endmodule

bind dmd_top dmd_top_chk u_dmd_top_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_pready (apb_pready),
    .chan_tvalid(chan_tvalid),
    .chan_tready(chan_tready),
    .chan_tdata (chan_tdata),
    .chan_tlast (chan_tlast),
    .chan_tuser (chan_tuser),
    .vec_tvalid (vec_tvalid),
    .vec_tready (vec_tready),
    .vec_tdata  (vec_tdata),
    .vec_tlast  (vec_tlast),
    .vec_tuser  (vec_tuser),
    .rec_tvalid (rec_tvalid),
    .rec_tready (rec_tready),
    .rec_tdata  (rec_tdata),
    .rec_tlast  (rec_tlast),
    .rec_tuser  (rec_tuser),
    .irq        (irq)
);
