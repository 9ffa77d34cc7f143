// =============================================================================
// tb_vinprior.sv : prior stream pairing testbench
// =============================================================================

// dmd_vin and dmd_out with a fixed delay between them, as in tb_vinout. The
// expected record, beat and expiry report of every vector come from the
// pairing model in this file, and each sequence also states the records the
// document gives for it, which must agree with the model.
module tb_vinprior;
  import dmd_pkg::*;

  localparam int PIPE = LATENCY - LAT_VIN - LAT_OUT;
  localparam int PERIOD = 10;
  localparam int SAMPLE = 1;
  localparam int KPAR_MAX = 8;
  localparam int BIN_LSB = CTX_W + TONE_W + GEN_W + STATUS_W + 3 * STAT_W;

  typedef struct {
    logic [CTX_W-1:0]  ctx;
    logic [TONE_W-1:0] tone;
    logic [GEN_W-1:0]  gen;
    logic              last;
    rec_status_e       status;
    logic [BIN_W-1:0]  bin;
  } vec_t;

  // ---------------------------------------------------------------------------
  // Devices under test and their surroundings
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  logic                                        vec_tvalid;
  logic                                        vec_tready;
  logic        [  VEC_DATA_W-1:0]              vec_tdata;
  logic                                        vec_tlast;
  logic        [  VEC_USER_W-1:0]              vec_tuser;
  logic                                        prior_tvalid;
  logic                                        prior_tready;
  logic        [PRIOR_DATA_W-1:0]              prior_tdata;
  logic                                        prior_tlast;
  logic        [PRIOR_USER_W-1:0]              prior_tuser;
  ctx_mode_t   [        NCTX-1:0]              mode;
  logic        [      HOLD_W-1:0]              hold_limit;
  ctx_state_e  [        NCTX-1:0]              state;
  logic        [        NCTX-1:0][  GEN_W-1:0] gen;
  logic        [        NCTX-1:0]              fail_valid;
  logic        [        NCTX-1:0]              pending_write;
  logic        [        NCTX-1:0][  GEN_W-1:0] fail_gen;
  entry_t                                      store_entry;
  logic                                        slot_write;
  logic        [       CTX_W-1:0]              slot_write_ctx;
  logic        [      TONE_W-1:0]              slot_write_tone;
  logic                                        slot_write_two;
  logic                                        credit;
  logic                                        done;
  logic        [       CTX_W-1:0]              done_ctx;
  logic        [        NCTX-1:0]              idle;
  logic                                        rd_en;
  logic        [      ADDR_W-1:0]              rd_addr;
  logic                                        hold_fail_valid;
  logic        [       CTX_W-1:0]              hold_fail_ctx;
  logic        [       GEN_W-1:0]              hold_fail_gen;
  logic                                        accept;
  logic        [       CTX_W-1:0]              accept_ctx;
  rec_status_e                                 accept_status;
  logic        [        NCTX-1:0][D_OUT_W-1:0] inflight;
  slot_meta_t                                  slot_meta;
  logic        [   ROT_LOADS-1:0]              slot_load;
  cpx16_t      [     NRX_MAX-1:0]              slot_y;
  entry_t                                      slot_entry;
  logic        [PRIOR_DATA_W-1:0]              slot_prior;
  logic        [      GAIN_W-1:0]              slot_gain;
  logic                                        llr_valid;
  llr_rec_t                                    llr_rec;
  logic                                        rec_tvalid;
  logic                                        rec_tready;
  logic        [  REC_DATA_W-1:0]              rec_tdata;
  logic                                        rec_tlast;
  logic        [  REC_USER_W-1:0]              rec_tuser;
  logic                                        sent;

  dmd_vin u_vin (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .vec_tvalid            (vec_tvalid),
      .vec_tready            (vec_tready),
      .vec_tdata             (vec_tdata),
      .vec_tlast             (vec_tlast),
      .vec_tuser             (vec_tuser),
      .prior_tvalid          (prior_tvalid),
      .prior_tready          (prior_tready),
      .prior_tdata           (prior_tdata),
      .prior_tlast           (prior_tlast),
      .prior_tuser           (prior_tuser),
      .regs_mode_active      (mode),
      .regs_hold_limit       (hold_limit),
      .chst_state            (state),
      .chst_gen              (gen),
      .chst_fail_valid       (fail_valid),
      .chst_fail_gen         (fail_gen),
      .chin_pending          (pending_write),
      .chst_vin_rd_entry     (store_entry),
      .qrd_vin_slot_valid    (slot_write),
      .qrd_vin_slot_ctx      (slot_write_ctx),
      .qrd_vin_slot_tone     (slot_write_tone),
      .qrd_vin_slot_two      (slot_write_two),
      .out_vin_credit        (credit),
      .out_vin_done          (done),
      .out_vin_done_ctx      (done_ctx),
      .vin_chin_idle         (idle),
      .vin_chst_rd_en        (rd_en),
      .vin_chst_rd_addr      (rd_addr),
      .vin_chst_fail_valid   (hold_fail_valid),
      .vin_chst_fail_ctx     (hold_fail_ctx),
      .vin_chst_fail_gen     (hold_fail_gen),
      .vin_regs_accept       (accept),
      .vin_regs_accept_ctx   (accept_ctx),
      .vin_regs_accept_status(accept_status),
      .vin_regs_inflight     (inflight),
      .vin_rot_meta          (slot_meta),
      .vin_rot_load          (slot_load),
      .vin_rot_y             (slot_y),
      .vin_rot_entry         (slot_entry),
      .vin_apri_prior        (slot_prior),
      .vin_apri_gain         (slot_gain)
  );

  dmd_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .llr_out_valid   (llr_valid),
      .llr_out_rec     (llr_rec),
      .rec_tvalid      (rec_tvalid),
      .rec_tready      (rec_tready),
      .rec_tdata       (rec_tdata),
      .rec_tlast       (rec_tlast),
      .rec_tuser       (rec_tuser),
      .out_vin_credit  (credit),
      .out_vin_done    (done),
      .out_vin_done_ctx(done_ctx),
      .out_regs_sent   (sent)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Tone modes of the reference, and the store written from them
  // ---------------------------------------------------------------------------
  tone_mode_t tone_ref[NCTX][TONES];
  tone_mode_t addr_mode[2**ADDR_W];

  // Tones of contexts 0 to 2 take one slot, so that the cycle counts below
  // hold. Context 3 mixes both.
  function automatic tone_mode_t random_tone_mode(int ctx);
    tone_mode_t t;
    t.bin = BIN_W'($urandom_range(0, NBIN - 1));
    t.k   = K_W'($urandom_range(1, (ctx == 3) ? K_MAX : ((K_MAX < KPAR_MAX) ? K_MAX : KPAR_MAX)));
    t.m   = M_W'($urandom_range(0, 2 * NSS_MAX));
    return t;
  endfunction

  function automatic logic two_of(int ctx, int tone);
    return (K_MAX > KPAR_MAX) && (int'(tone_ref[ctx][tone].k) > KPAR_MAX);
  endfunction

  // Channel store: data RAM_RD_LAT cycles after the read
  logic   [RAM_RD_LAT-1:0] store_valid_q;
  entry_t [RAM_RD_LAT-1:0] store_entry_q;

  always_ff @(posedge clk) begin
    store_valid_q <= {store_valid_q[RAM_RD_LAT-2:0], rd_en};
    if (rd_en) begin
      store_entry_q[0]       <= entry_t'({($bits(entry_t) / ADDR_W + 1) {rd_addr}});
      store_entry_q[0].tmode <= addr_mode[rd_addr];
    end
    for (int d = 1; d < RAM_RD_LAT; d++) begin
      if (store_valid_q[d-1]) begin
        store_entry_q[d] <= store_entry_q[d-1];
      end
    end
  end

  assign store_entry = store_entry_q[RAM_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // Detection stand-in: first slots become records PIPE cycles later, with
  // the record data zero on every error record as the LLR unit makes it
  // ---------------------------------------------------------------------------
  logic     [PIPE-1:0] pipe_valid_q;
  llr_rec_t [PIPE-1:0] pipe_rec_q;
  llr_rec_t            pipe_in;

  always_comb begin
    pipe_in.tag        = slot_meta.tag;
    pipe_in.data       = '0;
    pipe_in.sat_count  = '0;
    pipe_in.clip_count = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE-2:0], slot_meta.valid && !slot_meta.second};
    end
  end

  always_ff @(posedge clk) begin
    pipe_rec_q <= {pipe_rec_q[PIPE-2:0], pipe_in};
  end

  assign llr_valid = pipe_valid_q[PIPE-1];
  assign llr_rec   = pipe_rec_q[PIPE-1];

  // ---------------------------------------------------------------------------
  // Cycle count and error tally
  // ---------------------------------------------------------------------------
  int cycle;
  int errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic section(string name);
    $display("tb_vinprior: %s (cycle %0d)", name, cycle);
  endtask

  task automatic fail(string message);
    $error("tb_vinprior: %s (cycle %0d)", message, cycle);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Slot check: the beat and gain beside each first slot, in order
  // ---------------------------------------------------------------------------
  logic [PRIOR_DATA_W-1:0] prior_q       [$];
  logic [      GAIN_W-1:0] gain_q        [$];
  logic                    two_q         [$];
  logic [PRIOR_DATA_W-1:0] prior_first;
  int                      slots_checked;

  always @(negedge clk) begin
    if (rst_n && slot_meta.valid) begin
      if (!slot_meta.second) begin
        if (prior_q.size() == 0) begin
          fail("slot with no accepted vector");
        end else begin
          logic [GAIN_W-1:0] gain_first;
          logic              two_first;
          prior_first = prior_q.pop_front();
          gain_first  = gain_q.pop_front();
          two_first   = two_q.pop_front();
          if (slot_prior != prior_first) fail("slot prior differs from the vector's beat");
          if (slot_gain != gain_first) fail("slot gain differs from the context's");
          if (slot_meta.two_slot != two_first) fail("slot count differs from the tone's");
        end
      end else if (slot_prior != prior_first) begin
        fail("second slot prior differs from the first");
      end
      slots_checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // Record scoreboard
  // ---------------------------------------------------------------------------
  vec_t expect_q[$];
  int   records;

  always @(negedge clk) begin
    if (rst_n && rec_tvalid && rec_tready) begin
      vec_t v;
      if (expect_q.size() == 0) begin
        fail("record with no accepted vector");
      end else begin
        v = expect_q.pop_front();
        if ((rec_tuser[CTX_W-1:0] != v.ctx) || (rec_tuser[CTX_W+:TONE_W] != v.tone) ||
            (rec_tuser[CTX_W+TONE_W+:GEN_W] != v.gen) ||
            (rec_tuser[CTX_W+TONE_W+GEN_W+:STATUS_W] != v.status) || (rec_tlast != v.last) ||
            (rec_tuser[BIN_LSB+:BIN_W] != v.bin)) begin
          $display("  record %h last %b, expected ctx %0d tone %0d status %0d", rec_tuser,
                   rec_tlast, v.ctx, v.tone, v.status);
          fail("record tag or status differs");
        end
      end
      records++;
    end
  end

  // ---------------------------------------------------------------------------
  // Prior beat source: a queue of beats, offered in order with optional gaps
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [PRIOR_DATA_W-1:0] data;
    prior_tag_t              tag;
    logic                    last;
  } beat_t;

  beat_t beat_q[$];
  int    beats_accepted;
  int    beat_accept_cycle[$];
  int    beat_gap;

  function automatic logic [PRIOR_DATA_W-1:0] beat_pattern(int index);
    logic [PRIOR_DATA_W-1:0] data;
    for (int w = 0; w < (PRIOR_DATA_W + 31) / 32; w++) begin
      data = (data << 32) | PRIOR_DATA_W'(32'(index * 32'h9E37_79B9) ^ $urandom);
    end
    return data;
  endfunction

  function automatic beat_t make_beat(int ctx, int tone, int g, logic last);
    beat_t b;
    b.data = beat_pattern(beats_accepted + beat_q.size());
    b.tag  = '{gen: GEN_W'(g), tone: TONE_W'(tone), ctx: CTX_W'(ctx)};
    b.last = last;
    return b;
  endfunction

  // Transfers are taken at the edge, with the values of the cycle ending
  always @(posedge clk) begin
    if (rst_n && prior_tvalid && prior_tready) begin
      void'(beat_q.pop_front());
      beats_accepted++;
      beat_accept_cycle.push_back(cycle);
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      prior_tvalid = 1'b0;
    end else begin
      prior_tvalid = (beat_q.size() != 0) && ($urandom_range(0, 99) >= beat_gap);
      if (beat_q.size() != 0) begin
        prior_tdata = beat_q[0].data;
        prior_tuser = beat_q[0].tag;
        prior_tlast = beat_q[0].last;
      end else begin
        prior_tdata = beat_pattern(-1);
        prior_tuser = '1;
        prior_tlast = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pairing model: FIFO, refused mark, late list and owed count of the
  // interface document
  // ---------------------------------------------------------------------------
  localparam int LATE_ENTRIES = 4;
  localparam int OWED_MAX = 65535;

  typedef struct {
    prior_tag_t              tag;
    logic [PRIOR_DATA_W-1:0] data;
    int                      accepted;
  } queued_t;

  queued_t    model_fifo    [$];
  prior_tag_t model_late    [$];
  logic       model_refused;
  int         model_owed;
  int         model_drops;

  // A beat accepted in cycle t can be taken from t + 2
  function automatic logic model_ripe();
    return (model_fifo.size() != 0) && (model_fifo[0].accepted <= cycle - 2);
  endfunction

  // The oldest list entry that the head beat equals, index 0 the newest,
  // else -1
  function automatic int model_late_hit();
    if (model_fifo.size() == 0) return -1;
    for (int i = model_late.size() - 1; i >= 0; i--) begin
      if (model_late[i] == model_fifo[0].tag) return i;
    end
    return -1;
  endfunction

  function automatic logic model_head_late();
    return (model_late_hit() >= 0) || (model_owed != 0);
  endfunction

  function automatic logic model_beat_ok();
    return model_ripe() && !model_head_late();
  endfunction

  // The state moves at the edge with the values of the cycle ending: a drop
  // first, then the admitted vector, then the accepted beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fifo.delete();
      model_late.delete();
      model_refused = 1'b0;
      model_owed    = 0;
    end else begin
      logic       beat_ok;
      logic       drop;
      int         hit;
      prior_tag_t tag;
      beat_ok = model_beat_ok();
      drop    = model_ripe() && model_head_late();
      hit     = model_late_hit();
      tag     = prior_tag_t'(vec_tuser[PRIOR_USER_W-1:0]);
      if (drop) begin
        void'(model_fifo.pop_front());
        model_refused = 1'b0;
        if (model_owed != 0) begin
          model_owed--;
        end else begin
          while (model_late.size() > hit) void'(model_late.pop_back());
        end
        model_drops++;
      end
      if (vec_tvalid && vec_tready && vec_tuser[VEC_USER_W-1]) begin
        if (!beat_ok) begin
          if (model_late.size() == LATE_ENTRIES) begin
            void'(model_late.pop_back());
            if (model_owed < OWED_MAX) model_owed++;
          end
          model_late.push_front(tag);
        end else if (model_fifo[0].tag == tag) begin
          void'(model_fifo.pop_front());
          model_late.delete();
          model_owed = 0;
          if (model_refused) model_late.push_front(tag);
          model_refused = 1'b0;
        end else begin
          if (model_refused) void'(model_fifo.pop_front());
          model_refused = !model_refused;
          if (model_late.size() == LATE_ENTRIES) void'(model_late.pop_back());
          model_late.push_front(tag);
        end
      end
      if (prior_tvalid && prior_tready) begin
        model_fifo.push_back('{tag: prior_tuser, data: prior_tdata, accepted: cycle});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vector driver
  // ---------------------------------------------------------------------------
  typedef struct {
    rec_status_e             record;
    logic                    hold_fail;
    logic [PRIOR_DATA_W-1:0] prior;
    int                      held;
  } outcome_t;

  int   accept_cycle;
  logic two_due;

  // Presents one vector whose outcome by the admission table is own, and
  // waits for its acceptance. In every cycle it waits, the model must give a
  // reason: no beat to take, a held context or the second slot of the vector
  // before. The record, the beat and the expiry report follow from the model
  // in the cycle of acceptance.
  task automatic send(input int ctx, input int tone, input int g, input logic last,
                      input logic prior, input rec_status_e own, output outcome_t out);
    vec_t       v;
    prior_tag_t tag;
    logic       beat;
    logic       reads;
    int         count;
    tag        = '{gen: GEN_W'(g), tone: TONE_W'(tone), ctx: CTX_W'(ctx)};
    v.ctx      = CTX_W'(ctx);
    v.tone     = TONE_W'(tone);
    v.gen      = GEN_W'(g);
    v.last     = last;
    vec_tvalid = 1'b1;
    vec_tdata  = {(VEC_DATA_W / 32) {$urandom}};
    vec_tlast  = last;
    vec_tuser  = {prior, v.gen, v.tone, v.ctx};
    out.held   = 0;
    count      = 0;
    #(SAMPLE);
    forever begin
      logic blocked;
      logic expired;
      logic slot_block;
      beat       = prior && model_beat_ok();
      blocked    = (prior && !beat) || (own == ST_HOLD);
      expired    = (hold_limit != '0) && (count >= int'(hold_limit));
      slot_block = two_due && (cycle == accept_cycle + 1);
      if (vec_tready) begin
        if (blocked && !expired) fail("vector admitted while it must wait");
        break;
      end
      if (!slot_block && !(blocked && !expired)) fail("vector waited with nothing to wait for");
      if ((prior && !beat) ||
          ((own == ST_HOLD) && !pending_write[ctx] && (state[ctx] != CTX_WRITE))) begin
        count++;
      end
      @(negedge clk);
      #(SAMPLE);
      out.held++;
    end

    // Outcome in the cycle of acceptance
    out.prior = '0;
    if (prior && !beat) begin
      out.record = ST_PRIOR;
    end else if (prior && (model_fifo[0].tag != tag)) begin
      out.record = ST_PRIOR;
    end else begin
      out.record = own;
      if (prior && (own == ST_OK)) out.prior = model_fifo[0].data;
    end
    reads         = (own == ST_OK) && !(prior && !beat);
    out.hold_fail = (own == ST_HOLD) && !(prior && !beat);
    v.status      = out.record;
    v.bin         = (out.record == ST_OK) ? tone_ref[ctx][tone].bin : BIN_W'(0);
    expect_q.push_back(v);
    prior_q.push_back(out.prior);
    gain_q.push_back(reads ? mode[ctx].gain : GAIN_W'(0));
    two_q.push_back(reads && two_of(ctx, tone));
    two_due      = reads && two_of(ctx, tone);
    accept_cycle = cycle;

    @(negedge clk);
    vec_tvalid = 1'b0;
    vec_tuser  = '1;
    #(SAMPLE);
    if (!accept || (record_status(accept_status) != out.record) || (accept_ctx != v.ctx)) begin
      $display("  vector ctx %0d tone %0d gen %0d prior %b: status %0d, expected %0d", ctx, tone,
               g, prior, accept_status, out.record);
      fail("admission status differs");
    end
    if (out.hold_fail != hold_fail_valid) fail("hold expiry report differs");
  endtask

  // The record each sequence states from the document, checked against the
  // model, and the beat of a matching vector
  task automatic send_expect(input int ctx, input int tone, input int g, input logic last,
                             input logic prior, input rec_status_e own, input rec_status_e expected,
                             input logic [PRIOR_DATA_W-1:0] expected_prior,
                             input int held_expected);
    outcome_t out;
    send(ctx, tone, g, last, prior, own, out);
    if (out.record != expected) begin
      $display("  vector ctx %0d tone %0d: model gives status %0d, sequence %0d", ctx, tone,
               out.record, expected);
      fail("model and sequence differ");
    end
    if (out.prior != expected_prior) fail("model beat differs from the sequence's");
    if ((held_expected >= 0) && (out.held != held_expected)) begin
      $display("  vector ctx %0d tone %0d held %0d cycles, expected %0d", ctx, tone, out.held,
               held_expected);
      fail("hold time differs");
    end
  endtask

  `include "vin_context.svh"

  task automatic drain();
    int guard;
    guard = 0;
    while (((expect_q.size() != 0) || (inflight != '0)) && (guard < 10 * LATENCY)) begin
      @(negedge clk);
      guard++;
    end
    if (expect_q.size() != 0) fail("records missing after drain");
    if (inflight != '0) fail("in-flight count left after drain");
  endtask

  // Waits until every queued beat is accepted and can be taken
  task automatic settle_beats();
    while (beat_q.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  // Every sequence ends with the FIFO, the mark and the list empty
  task automatic expect_clean(int drops_expected, int drops_before);
    if (model_drops - drops_before != drops_expected) begin
      $display("  %0d late beats dropped, expected %0d", model_drops - drops_before,
               drops_expected);
      fail("late drops differ");
    end
    if ((model_fifo.size() != 0) || (model_late.size() != 0) || model_refused ||
        (model_owed != 0)) begin
      fail("beats, mark, late entries or owed count left after the sequence");
    end
  endtask

  // Reset with the refusal or beats left in the unit: records in flight are
  // lost, and ready is high in the first cycle after it
  task automatic reset_unit();
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    beat_q.delete();
    expect_q.delete();
    prior_q.delete();
    gain_q.delete();
    two_q.delete();
    two_due = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #(SAMPLE);
    if (!prior_tready) fail("prior ready low in the first cycle after reset");
    @(negedge clk);
  endtask

  function automatic ctx_mode_t make_mode(int base, int length, int k, int gain);
    ctx_mode_t m;
    m = '0;
    m.nss = NSS_W'(NSS_MAX);
    m.k = K_W'(k);
    m.m = M_W'(1);
    m.n0 = 32'd1000;
    m.ped_shift = SH_W'(5);
    m.n0_inv = INV_W'(65012);
    m.llr_scale = SCALE_W'(23);
    m.clip = CLIP_W'(77);
    m.ext = 1'b1;
    m.gain = GAIN_W'(gain);
    m.base = ADDR_W'(base);
    m.length = LEN_W'(length);
    return m;
  endfunction

  // A vector that is never admitted would stop the sequence
  initial begin
    #(PERIOD * 200_000);
    $error("tb_vinprior: FAIL, time-out at cycle %0d", cycle);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int    first_cycle;
  int    count;
  int    k_two;
  int    drops;
  beat_t b[$];

  initial begin
    errors = 0;
    cycle = 0;
    records = 0;
    slots_checked = 0;
    beats_accepted = 0;
    beat_gap = 0;
    model_drops = 0;
    model_refused = 1'b0;
    model_owed = 0;
    two_due = 1'b0;
    accept_cycle = 0;
    k_two = (K_MAX > KPAR_MAX) ? 12 : K_MAX;
    vec_tvalid = 1'b0;
    vec_tdata = '0;
    vec_tlast = 1'b0;
    vec_tuser = '1;
    prior_tvalid = 1'b0;
    prior_tdata = '0;
    prior_tlast = 1'b0;
    prior_tuser = '0;
    rec_tready = 1'b1;
    hold_limit = '0;
    mode[0] = make_mode(100, 64, 4, 4321);
    mode[1] = make_mode(0, 50, 2, 77);
    mode[2] = make_mode(200, 30, 3, 1);
    mode[3] = make_mode(300, 20, k_two, 65535);
    state = {CTX_READY, CTX_READY, CTX_READY, CTX_READY};
    gen = {GEN_W'(0), GEN_W'(0), GEN_W'(0), GEN_W'(1)};
    fail_valid = '0;
    pending_write = '0;
    fail_gen = '0;

    // -------------------------------------------------------------------------
    // Reset: ready low throughout, high in the first cycle after it
    // -------------------------------------------------------------------------
    for (int c = 0; c < NCTX; c++) begin
      for (int t = 0; t < TONES; t++) tone_ref[c][t] = random_tone_mode(c);
    end
    tone_ref[3][1].k = K_W'(k_two);
    tone_ref[3][2].k = K_W'(3);
    tone_ref[3][7].k = K_W'(K_MAX);
    tone_ref[3][8].k = K_W'(8 < K_MAX ? 8 : K_MAX);

    section("reset");
    rst_n = 1'b0;
    slot_write = 1'b0;
    for (int c = 0; c < NCTX; c++) write_context(c);
    repeat (4) begin
      @(negedge clk);
      if (prior_tready) fail("prior ready during reset");
    end
    rst_n = 1'b1;
    #(SAMPLE);
    if (!prior_tready) fail("prior ready low in the first cycle after reset");
    @(negedge clk);

    // -------------------------------------------------------------------------
    // Four beats fill the FIFO, the fifth waits until two cycles after a take
    // -------------------------------------------------------------------------
    section("FIFO depth");
    drops = model_drops;
    for (int i = 0; i < 6; i++) beat_q.push_back(make_beat(0, i, 1, i == 5));
    b = beat_q;
    repeat (12) @(negedge clk);
    if (beats_accepted != PRIOR_DEPTH) begin
      $display("  %0d beats accepted into an idle FIFO, expected %0d", beats_accepted, PRIOR_DEPTH);
      fail("FIFO depth differs");
    end
    send_expect(0, 0, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    // Ready rises in the second cycle after the take, so the fifth beat is
    // accepted then
    repeat (4) @(negedge clk);
    if ((beats_accepted != PRIOR_DEPTH + 1) ||
        (beat_accept_cycle[PRIOR_DEPTH] != accept_cycle + 2)) begin
      fail("ready did not return two cycles after the take");
    end
    for (int i = 1; i < 6; i++) begin
      send_expect(0, i, 1, i == 5, 1'b1, ST_OK, ST_OK, b[i].data, -1);
    end
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // A beat accepted in cycle t is taken in t + 2, not earlier
    // -------------------------------------------------------------------------
    section("two-cycle round trip");
    b.delete();
    b.push_back(make_beat(1, 7, 0, 1'b1));
    fork
      send_expect(1, 7, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[0].data, -1);
      begin
        repeat (5) @(negedge clk);
        beat_q.push_back(b[0]);
      end
    join
    if (accept_cycle != beat_accept_cycle[beat_accept_cycle.size()-1] + 2) begin
      $display("  beat accepted in %0d, vector in %0d", beat_accept_cycle[$], accept_cycle);
      fail("vector did not take its beat two cycles after acceptance");
    end
    drain();

    // -------------------------------------------------------------------------
    // Just in time: beat and vector offered in the same cycle, twice in a row
    // -------------------------------------------------------------------------
    section("beat and vector together");
    b.delete();
    b.push_back(make_beat(2, 3, 0, 1'b0));
    b.push_back(make_beat(2, 4, 0, 1'b1));
    @(posedge clk);
    beat_q.push_back(b[0]);
    @(negedge clk);
    send_expect(2, 3, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 2);
    if (accept_cycle != beat_accept_cycle[beat_accept_cycle.size()-1] + 2) begin
      fail("vector did not take a beat offered with it two cycles on");
    end
    @(posedge clk);
    beat_q.push_back(b[1]);
    @(negedge clk);
    send_expect(2, 4, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 2);
    drain();

    // -------------------------------------------------------------------------
    // Full rate: a beat and a PRIOR vector in every cycle
    // -------------------------------------------------------------------------
    section("full rate");
    for (int i = 0; i < 40; i++) beat_q.push_back(make_beat(2, i % 30, 0, (i % 10) == 9));
    b = beat_q;
    for (int i = 0; i < 40; i++) begin
      send_expect(2, i % 30, 0, (i % 10) == 9, 1'b1, ST_OK, ST_OK, b[i].data, -1);
      if (i == 0) first_cycle = accept_cycle;
    end
    if (accept_cycle - first_cycle != 39) begin
      $display("  40 paired vectors took %0d cycles", accept_cycle - first_cycle + 1);
      fail("paired vectors below one per cycle");
    end
    drain();

    // -------------------------------------------------------------------------
    // Mixed PRIOR set and clear, beats with random gaps
    // -------------------------------------------------------------------------
    section("mixed PRIOR");
    beat_gap = 40;
    for (int i = 0; i < 30; i++) begin
      if ((i % 3) != 1) beat_q.push_back(make_beat(1, i, 0, i == 29));
    end
    b = beat_q;
    count = 0;
    for (int i = 0; i < 30; i++) begin
      if ((i % 3) != 1) begin
        send_expect(1, i, 0, i == 29, 1'b1, ST_OK, ST_OK, b[count].data, -1);
        count++;
      end else begin
        send_expect(1, i, 0, i == 29, 1'b0, ST_OK, ST_OK, '0, -1);
      end
    end
    beat_gap = 0;
    drain();

    // -------------------------------------------------------------------------
    // Error outcomes take their beats: STALE, RANGE, NOCHAN
    // -------------------------------------------------------------------------
    section("error outcomes");
    fail_valid[2] = 1'b1;
    fail_gen[2]   = GEN_W'(3);
    beat_q.push_back(make_beat(0, 3, 3, 1'b0));
    beat_q.push_back(make_beat(0, 70, 1, 1'b0));
    beat_q.push_back(make_beat(2, 4, 3, 1'b0));
    beat_q.push_back(make_beat(0, 5, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(0, 3, 3, 1'b0, 1'b1, ST_STALE, ST_STALE, '0, 0);
    send_expect(0, 70, 1, 1'b0, 1'b1, ST_RANGE, ST_RANGE, '0, 0);
    send_expect(2, 4, 3, 1'b0, 1'b1, ST_NOCHAN, ST_NOCHAN, '0, 0);
    send_expect(0, 5, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    fail_valid[2] = 1'b0;
    drain();

    // -------------------------------------------------------------------------
    // Hold limit without a beat: PRIOR record, no failed generation, counted
    // even while the context has a write pending, and the vector joins the
    // late list. A matching beat of the next vector empties the list.
    // -------------------------------------------------------------------------
    section("expiry without a beat");
    drops = model_drops;
    hold_limit = HOLD_W'(5);
    send_expect(0, 9, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 5);
    pending_write[1] = 1'b1;
    send_expect(1, 9, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 5);
    pending_write[1] = 1'b0;
    if (inflight != '0) fail("PRIOR record without a beat counted in flight");
    beat_q.push_back(make_beat(0, 10, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(0, 10, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // Hold limit with a beat: HOLD record, failed generation, beat taken. A
    // mismatch at the expiry still fails the generation, and its beat stays
    // refused for the vector it belongs to. That vector joins the late list,
    // which the next matching beat empties.
    // -------------------------------------------------------------------------
    section("expiry with a beat");
    drops = model_drops;
    state[1] = CTX_EMPTY;
    beat_q.push_back(make_beat(1, 11, 0, 1'b0));
    beat_q.push_back(make_beat(0, 12, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(1, 11, 0, 1'b0, 1'b1, ST_HOLD, ST_HOLD, '0, 5);
    send_expect(0, 12, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    beat_q.push_back(make_beat(1, 13, 0, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(1, 14, 0, 1'b1, 1'b1, ST_HOLD, ST_PRIOR, '0, 5);
    state[1]   = CTX_READY;
    hold_limit = '0;
    beat_q.push_back(make_beat(1, 15, 0, 1'b1));
    b.push_back(beat_q[0]);
    send_expect(1, 13, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    if (model_late.size() != 1) fail("consumer of a refused beat not on the model's list");
    send_expect(1, 15, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, -1);
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // Lost beats: the vector that meets the next vector's beat gets the one
    // PRIOR record, and that vector consumes the refused beat. The lost beat
    // carries prior_tlast in the first case and not in the second.
    // -------------------------------------------------------------------------
    section("lost beat with prior_tlast");
    drops = model_drops;
    beat_q.push_back(make_beat(0, 31, 1, 1'b0));
    beat_q.push_back(make_beat(0, 32, 1, 1'b0));
    beat_q.push_back(make_beat(0, 34, 1, 1'b0));
    beat_q.push_back(make_beat(0, 35, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(0, 31, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(0, 32, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(0, 33, 1, 1'b1, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(0, 34, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(0, 35, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_clean(0, drops);
    drain();

    section("lost beat without prior_tlast");
    drops = model_drops;
    beat_q.push_back(make_beat(0, 41, 1, 1'b0));
    beat_q.push_back(make_beat(0, 43, 1, 1'b1));
    beat_q.push_back(make_beat(0, 44, 1, 1'b0));
    b = beat_q;
    settle_beats();
    send_expect(0, 41, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(0, 42, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(0, 43, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(0, 44, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // Repeated beat: the next vector leaves the copy refused, the one after
    // consumes it, and the beats of both are dropped as late
    // -------------------------------------------------------------------------
    section("repeated beat");
    drops = model_drops;
    for (int i = 1; i <= 6; i++) begin
      beat_q.push_back(make_beat(2, i, 0, 1'b0));
      if (i == 3) beat_q.push_back(beat_q[beat_q.size()-1]);
    end
    b = beat_q;
    send_expect(2, 1, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, -1);
    send_expect(2, 2, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, -1);
    send_expect(2, 3, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, -1);
    send_expect(2, 4, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    send_expect(2, 5, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    // Two drops, one a cycle, before the sixth beat can be taken
    send_expect(2, 6, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 2);
    expect_clean(2, drops);
    drain();

    // -------------------------------------------------------------------------
    // Wrong tag in the tone, the context or the generation: the beat is
    // refused once and consumed by the next vector, whose own beat is then
    // late and takes both entries out of the list
    // -------------------------------------------------------------------------
    for (int variant = 0; variant < 3; variant++) begin
      section($sformatf("wrong-tag beat, field %0d", variant));
      drops = model_drops;
      beat_q.push_back(make_beat(0, 51, 1, 1'b0));
      case (variant)
        0: beat_q.push_back(make_beat(0, 60, 1, 1'b0));
        1: beat_q.push_back(make_beat(3, 52, 1, 1'b0));
        default: beat_q.push_back(make_beat(0, 52, 2, 1'b0));
      endcase
      beat_q.push_back(make_beat(0, 53, 1, 1'b0));
      beat_q.push_back(make_beat(0, 54, 1, 1'b1));
      b = beat_q;
      settle_beats();
      send_expect(0, 51, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
      send_expect(0, 52, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
      send_expect(0, 53, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
      send_expect(0, 54, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[3].data, 1);
      expect_clean(1, drops);
      drain();
    end

    // A wrong tag that is the next vector's: that vector consumes the refused
    // beat as its own and joins the list, so its real beat is dropped
    section("wrong-tag beat, tag of the next vector");
    drops = model_drops;
    beat_q.push_back(make_beat(0, 51, 1, 1'b0));
    beat_q.push_back(make_beat(0, 53, 1, 1'b0));
    beat_q.push_back(make_beat(0, 53, 1, 1'b0));
    beat_q.push_back(make_beat(0, 54, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(0, 51, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(0, 52, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(0, 53, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(0, 54, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[3].data, 1);
    expect_clean(1, drops);
    drain();

    // -------------------------------------------------------------------------
    // Extra beat sent for a vector with PRIOR clear
    // -------------------------------------------------------------------------
    section("extra beat for a PRIOR-clear vector");
    drops = model_drops;
    beat_q.push_back(make_beat(1, 1, 0, 1'b0));
    beat_q.push_back(make_beat(1, 2, 0, 1'b0));
    beat_q.push_back(make_beat(1, 3, 0, 1'b0));
    beat_q.push_back(make_beat(1, 4, 0, 1'b0));
    beat_q.push_back(make_beat(1, 5, 0, 1'b1));
    b = beat_q;
    send_expect(1, 1, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, -1);
    send_expect(1, 2, 0, 1'b0, 1'b0, ST_OK, ST_OK, '0, -1);
    send_expect(1, 3, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    send_expect(1, 4, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    send_expect(1, 5, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[4].data, -1);
    expect_clean(2, drops);
    drain();

    // -------------------------------------------------------------------------
    // Interleaved contexts: a lost beat of one and a repeated beat of the
    // other, each paired again within the stream of both
    // -------------------------------------------------------------------------
    section("interleaved contexts, lost beat");
    drops = model_drops;
    beat_q.push_back(make_beat(0, 1, 1, 1'b0));
    beat_q.push_back(make_beat(0, 2, 1, 1'b0));
    beat_q.push_back(make_beat(1, 2, 0, 1'b0));
    beat_q.push_back(make_beat(0, 3, 1, 1'b1));
    beat_q.push_back(make_beat(1, 3, 0, 1'b1));
    b = beat_q;
    send_expect(0, 1, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, -1);
    send_expect(1, 1, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    send_expect(0, 2, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, -1);
    send_expect(1, 2, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, -1);
    send_expect(0, 3, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[3].data, -1);
    send_expect(1, 3, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[4].data, -1);
    expect_clean(0, drops);
    drain();

    section("interleaved contexts, repeated beat");
    drops = model_drops;
    beat_q.push_back(make_beat(0, 11, 1, 1'b0));
    beat_q.push_back(make_beat(1, 11, 0, 1'b0));
    beat_q.push_back(make_beat(0, 12, 1, 1'b0));
    beat_q.push_back(make_beat(0, 12, 1, 1'b0));
    beat_q.push_back(make_beat(1, 12, 0, 1'b0));
    beat_q.push_back(make_beat(0, 13, 1, 1'b1));
    beat_q.push_back(make_beat(1, 13, 0, 1'b1));
    beat_q[3].data = beat_q[2].data;
    b = beat_q;
    send_expect(0, 11, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, -1);
    send_expect(1, 11, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, -1);
    send_expect(0, 12, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, -1);
    send_expect(1, 12, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    send_expect(0, 13, 1, 1'b1, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    send_expect(1, 13, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, -1);
    expect_clean(2, drops);
    drain();

    // -------------------------------------------------------------------------
    // Late beats arriving after the vectors that missed them: a wrong beat is
    // refused and consumed, and the two vectors' own beats come afterwards
    // -------------------------------------------------------------------------
    section("late beats after their vectors");
    drops = model_drops;
    beat_q.push_back(make_beat(2, 20, 0, 1'b0));
    beat_q.push_back(make_beat(2, 29, 0, 1'b0));
    b = beat_q;
    settle_beats();
    send_expect(2, 20, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(2, 21, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(2, 22, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    beat_q.push_back(make_beat(2, 21, 0, 1'b0));
    beat_q.push_back(make_beat(2, 22, 0, 1'b0));
    beat_q.push_back(make_beat(2, 23, 0, 1'b1));
    b = beat_q;
    // The beats are accepted in this and the next two cycles, the first two
    // dropped as each can be taken, and the third taken two cycles on
    send_expect(2, 23, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[2].data, 5);
    expect_clean(2, drops);
    drain();

    // -------------------------------------------------------------------------
    // Expiry without a beat, then the late arrival of that beat
    // -------------------------------------------------------------------------
    section("expiry, then its beat late");
    drops = model_drops;
    hold_limit = HOLD_W'(4);
    send_expect(3, 10, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 4);
    hold_limit = '0;
    beat_q.push_back(make_beat(3, 10, 0, 1'b0));
    beat_q.push_back(make_beat(3, 11, 0, 1'b1));
    b = beat_q;
    send_expect(3, 11, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 4);
    expect_clean(1, drops);
    drain();

    // -------------------------------------------------------------------------
    // Full late list: the fifth and sixth expiries without a beat push out
    // the two oldest entries and raise the owed count, so the two beats that
    // equal no entry are dropped by the count and the other four by the list
    // -------------------------------------------------------------------------
    section("full late list");
    drops = model_drops;
    hold_limit = HOLD_W'(3);
    for (int i = 0; i < LATE_ENTRIES + 2; i++) begin
      send_expect(2, 10 + i, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 3);
    end
    hold_limit = '0;
    if ((model_late.size() != LATE_ENTRIES) || (model_owed != 2)) begin
      fail("model list not full or owed count not two");
    end
    for (int i = 0; i <= LATE_ENTRIES + 2; i++) begin
      beat_q.push_back(make_beat(2, 10 + i, 0, i == LATE_ENTRIES + 2));
    end
    b = beat_q;
    send_expect(2, 10 + LATE_ENTRIES + 2, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[LATE_ENTRIES+2].data, -1);
    expect_clean(LATE_ENTRIES + 2, drops);
    drain();

    // The same with the oldest expiry's beat lost: the count takes the next
    // two beats whatever their tags, the second of them equal to an entry
    // that stays, and the list the rest
    section("owed count before the list");
    drops = model_drops;
    hold_limit = HOLD_W'(3);
    for (int i = 0; i < LATE_ENTRIES + 2; i++) begin
      send_expect(1, 20 + i, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 3);
    end
    hold_limit = '0;
    for (int i = 1; i <= LATE_ENTRIES + 2; i++) begin
      beat_q.push_back(make_beat(1, 20 + i, 0, i == LATE_ENTRIES + 2));
    end
    b = beat_q;
    send_expect(1, 20 + LATE_ENTRIES + 2, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[LATE_ENTRIES+1].data, -1);
    expect_clean(LATE_ENTRIES + 1, drops);
    drain();

    // -------------------------------------------------------------------------
    // Two slots carry the beat in both (K above 8 only)
    // -------------------------------------------------------------------------
    section("two slots");
    beat_q.push_back(make_beat(3, 1, 0, 1'b0));
    beat_q.push_back(make_beat(3, 2, 0, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(3, 1, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(3, 2, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, int'(two_of(3, 1)));
    drain();

    // -------------------------------------------------------------------------
    // A mismatch keeps the slots of the vector's own outcome: two on a tone of
    // K above 8, one on a tone of K 8
    // -------------------------------------------------------------------------
    section("mismatch on one- and two-slot tones");
    drops = model_drops;
    beat_q.push_back(make_beat(3, 9, 0, 1'b0));
    beat_q.push_back(make_beat(3, 9, 0, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(3, 7, 0, 1'b1, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(0, 20, 1, 1'b0, 1'b0, ST_OK, ST_OK, '0, int'(two_of(3, 7)));
    send_expect(3, 8, 0, 1'b1, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(0, 21, 1, 1'b0, 1'b0, ST_OK, ST_OK, '0, int'(two_of(3, 8)));
    send_expect(3, 9, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // Reset in the middle of a refusal clears the FIFO, the mark and the
    // list: the refused vector's own beat is then taken, not dropped, and
    // the first mismatch after reset is refused, not consumed
    // -------------------------------------------------------------------------
    section("reset during a refusal, list cleared");
    beat_q.push_back(make_beat(0, 52, 1, 1'b0));
    beat_q.push_back(make_beat(0, 53, 1, 1'b0));
    settle_beats();
    send_expect(0, 51, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    reset_unit();
    beat_q.push_back(make_beat(0, 51, 1, 1'b0));
    beat_q.push_back(make_beat(0, 52, 1, 1'b1));
    b = beat_q;
    settle_beats();
    drops = model_drops;
    send_expect(0, 51, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(0, 52, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    expect_clean(0, drops);
    drain();

    section("reset during a refusal, mark cleared");
    beat_q.push_back(make_beat(0, 57, 1, 1'b0));
    settle_beats();
    send_expect(0, 56, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    reset_unit();
    beat_q.push_back(make_beat(0, 62, 1, 1'b0));
    b = beat_q;
    settle_beats();
    drops = model_drops;
    send_expect(0, 61, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(0, 62, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    beat_q.push_back(make_beat(0, 63, 1, 1'b1));
    b = beat_q;
    send_expect(0, 63, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[0].data, -1);
    expect_clean(0, drops);
    drain();

    repeat (10) @(negedge clk);
    if ((errors != 0) || (records == 0) || (slots_checked == 0)) begin
      $error("tb_vinprior: FAIL, %0d errors, %0d records", errors, records);
    end else begin
      $display("tb_vinprior: PASS, %0d records, %0d slots, %0d beats, %0d dropped", records,
               slots_checked, beats_accepted, model_drops);
    end
    $finish;
  end

endmodule
