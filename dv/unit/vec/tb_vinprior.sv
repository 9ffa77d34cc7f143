// =============================================================================
// tb_vinprior.sv : prior stream pairing testbench
// =============================================================================

// dmd_vin and dmd_out with a fixed delay between them, as in tb_vinout. Every
// expected outcome below follows from the pairing rules of the interface
// document, written out case by case.
module tb_vinprior;
  import dmd_pkg::*;

  localparam int PIPE = LATENCY - LAT_VIN - LAT_OUT;
  localparam int PERIOD = 10;
  localparam int SAMPLE = 1;
  localparam int KPAR_MAX = 8;
  localparam int BIN_LSB = CTX_W + TONE_W + GEN_W + STATUS_W + 3 * STAT_W;

  typedef struct {
    logic [CTX_W-1:0]        ctx;
    logic [TONE_W-1:0]       tone;
    logic [GEN_W-1:0]        gen;
    logic                    last;
    rec_status_e             status;
    logic [BIN_W-1:0]        bin;
    logic [PRIOR_DATA_W-1:0] prior;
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
  // Vector driver
  // ---------------------------------------------------------------------------
  int accept_cycle;

  // Presents one vector and waits for its acceptance, then checks the
  // admission events. held counts the cycles with tready low.
  task automatic send(input int ctx, input int tone, input int g, input logic last,
                      input logic prior, input rec_status_e expected, input logic hold_fail,
                      input logic [PRIOR_DATA_W-1:0] expected_prior, output int held);
    vec_t v;
    v.ctx = CTX_W'(ctx);
    v.tone = TONE_W'(tone);
    v.gen = GEN_W'(g);
    v.last = last;
    v.status = expected;
    v.bin = (expected == ST_OK) ? tone_ref[ctx][tone].bin : BIN_W'(0);
    v.prior = expected_prior;
    vec_tvalid = 1'b1;
    vec_tdata = {(VEC_DATA_W / 32) {$urandom}};
    vec_tlast = last;
    vec_tuser = {prior, v.gen, v.tone, v.ctx};
    held = 0;
    #(SAMPLE);
    while (!vec_tready) begin
      @(negedge clk);
      #(SAMPLE);
      held++;
    end
    expect_q.push_back(v);
    prior_q.push_back(expected_prior);
    gain_q.push_back(((expected == ST_OK) || (accept_status_live(expected
                     ))) ? mode[ctx].gain : GAIN_W'(0));
    two_q.push_back(((expected == ST_OK) || accept_status_live(expected)) && two_of(ctx, tone));
    accept_cycle = cycle;
    @(negedge clk);
    vec_tvalid = 1'b0;
    vec_tuser  = '1;
    #(SAMPLE);
    if (!accept || (accept_status != expected) || (accept_ctx != v.ctx)) begin
      $display("  vector ctx %0d tone %0d gen %0d prior %b: status %0d, expected %0d", ctx, tone,
               g, prior, accept_status, expected);
      fail("admission status differs");
    end
    if (hold_fail != hold_fail_valid) begin
      fail("hold expiry report differs");
    end
  endtask

  // The gain travels with every vector that reads the store. A mismatch
  // keeps the store read of a vector admitted OK, which the test names by
  // the flag below.
  logic live_mismatch;

  function automatic logic accept_status_live(rec_status_e expected);
    return live_mismatch && (expected == ST_PRIOR);
  endfunction

  task automatic send_expect(input int ctx, input int tone, input int g, input logic last,
                             input logic prior, input rec_status_e expected, input logic hold_fail,
                             input logic [PRIOR_DATA_W-1:0] expected_prior,
                             input int held_expected);
    int held;
    send(ctx, tone, g, last, prior, expected, hold_fail, expected_prior, held);
    if ((held_expected >= 0) && (held != held_expected)) begin
      $display("  vector ctx %0d tone %0d held %0d cycles, expected %0d", ctx, tone, held,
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

  // Waits until every queued beat is accepted and has reached the FIFO head
  task automatic settle_beats();
    while (beat_q.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);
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
  int    held;
  int    first_cycle;
  int    count;
  int    k_two;
  beat_t b[$];

  initial begin
    errors = 0;
    cycle = 0;
    records = 0;
    slots_checked = 0;
    beats_accepted = 0;
    beat_gap = 0;
    live_mismatch = 1'b0;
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
    for (int i = 0; i < 6; i++) beat_q.push_back(make_beat(0, i, 1, i == 5));
    b = beat_q;
    repeat (12) @(negedge clk);
    if (beats_accepted != PRIOR_DEPTH) begin
      $display("  %0d beats accepted into an idle FIFO, expected %0d", beats_accepted, PRIOR_DEPTH);
      fail("FIFO depth differs");
    end
    send_expect(0, 0, 1, 1'b0, 1'b1, ST_OK, 1'b0, b[0].data, 0);
    // Ready rises in the second cycle after the take, so the fifth beat is
    // accepted then
    repeat (4) @(negedge clk);
    if ((beats_accepted != PRIOR_DEPTH + 1) ||
        (beat_accept_cycle[PRIOR_DEPTH] != accept_cycle + 2)) begin
      fail("ready did not return two cycles after the take");
    end
    for (int i = 1; i < 6; i++) begin
      send_expect(0, i, 1, i == 5, 1'b1, ST_OK, 1'b0, b[i].data, -1);
    end
    drain();

    // -------------------------------------------------------------------------
    // A beat accepted in cycle t is taken in t + 2, not earlier
    // -------------------------------------------------------------------------
    section("two-cycle round trip");
    b.delete();
    b.push_back(make_beat(1, 7, 0, 1'b1));
    fork
      send_expect(1, 7, 0, 1'b1, 1'b1, ST_OK, 1'b0, b[0].data, -1);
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
    // Full rate: a beat and a PRIOR vector in every cycle
    // -------------------------------------------------------------------------
    section("full rate");
    for (int i = 0; i < 40; i++) beat_q.push_back(make_beat(2, i % 30, 0, (i % 10) == 9));
    b = beat_q;
    for (int i = 0; i < 40; i++) begin
      send_expect(2, i % 30, 0, (i % 10) == 9, 1'b1, ST_OK, 1'b0, b[i].data, -1);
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
        send_expect(1, i, 0, i == 29, 1'b1, ST_OK, 1'b0, b[count].data, -1);
        count++;
      end else begin
        send_expect(1, i, 0, i == 29, 1'b0, ST_OK, 1'b0, '0, -1);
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
    send_expect(0, 3, 3, 1'b0, 1'b1, ST_STALE, 1'b0, '0, 0);
    send_expect(0, 70, 1, 1'b0, 1'b1, ST_RANGE, 1'b0, '0, 0);
    send_expect(2, 4, 3, 1'b0, 1'b1, ST_NOCHAN, 1'b0, '0, 0);
    send_expect(0, 5, 1, 1'b1, 1'b1, ST_OK, 1'b0, b[3].data, 0);
    fail_valid[2] = 1'b0;
    drain();

    // -------------------------------------------------------------------------
    // Hold limit without a beat: PRIOR record, no failed generation, counted
    // even while the context has a write pending
    // -------------------------------------------------------------------------
    section("expiry without a beat");
    hold_limit = HOLD_W'(5);
    send_expect(0, 9, 1, 1'b0, 1'b1, ST_PRIOR, 1'b0, '0, 5);
    pending_write[1] = 1'b1;
    send_expect(1, 9, 0, 1'b0, 1'b1, ST_PRIOR, 1'b0, '0, 5);
    pending_write[1] = 1'b0;
    if (inflight != '0) fail("void PRIOR record counted in flight");
    // The beat then pairs with the next vector of its own
    beat_q.push_back(make_beat(0, 10, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(0, 10, 1, 1'b1, 1'b1, ST_OK, 1'b0, b[0].data, 0);
    drain();

    // -------------------------------------------------------------------------
    // Hold limit with a beat: HOLD record, failed generation, beat taken
    // -------------------------------------------------------------------------
    section("expiry with a beat");
    state[1] = CTX_EMPTY;
    beat_q.push_back(make_beat(1, 11, 0, 1'b0));
    beat_q.push_back(make_beat(0, 12, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(1, 11, 0, 1'b0, 1'b1, ST_HOLD, 1'b1, '0, 5);
    send_expect(0, 12, 1, 1'b1, 1'b1, ST_OK, 1'b0, b[1].data, 0);
    // A mismatch at an expiry still fails the generation
    beat_q.push_back(make_beat(1, 13, 0, 1'b1));
    settle_beats();
    send_expect(1, 14, 0, 1'b1, 1'b1, ST_PRIOR, 1'b1, '0, 5);
    state[1]   = CTX_READY;
    hold_limit = '0;
    drain();

    // -------------------------------------------------------------------------
    // Mismatch without tlast: drop through the next prior tlast, the context
    // realigns up to its next tlast vector, other contexts wait for the drop
    // -------------------------------------------------------------------------
    section("mismatch and realignment");
    beat_q.push_back(make_beat(0, 21, 1, 1'b0));  // tone differs
    beat_q.push_back(make_beat(0, 22, 1, 1'b0));  // dropped
    beat_q.push_back(make_beat(0, 23, 1, 1'b1));  // dropped, ends the drop
    beat_q.push_back(make_beat(1, 30, 0, 1'b1));
    b = beat_q;
    settle_beats();
    beat_q.push_back(make_beat(0, 40, 1, 1'b1));
    b.push_back(beat_q[0]);
    live_mismatch = 1'b1;
    send_expect(0, 20, 1, 1'b0, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    live_mismatch = 1'b0;
    // Realigning: no beat, at once, even for a held generation
    send_expect(0, 22, 2, 1'b0, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    // PRIOR clear is not affected
    send_expect(0, 24, 1, 1'b0, 1'b0, ST_OK, 1'b0, '0, 0);
    // Another context waits while the two beats are dropped
    send_expect(1, 30, 0, 1'b1, 1'b1, ST_OK, 1'b0, b[3].data, -1);
    // The tlast vector ends the realignment with a PRIOR record of its own
    send_expect(0, 25, 1, 1'b1, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    send_expect(0, 40, 1, 1'b1, 1'b1, ST_OK, 1'b0, b[4].data, -1);
    drain();

    // -------------------------------------------------------------------------
    // Mismatch of the context and of the generation on tlast beats and
    // vectors: no drop and no realignment
    // -------------------------------------------------------------------------
    section("mismatch on tlast");
    beat_q.push_back(make_beat(1, 5, 1, 1'b1));  // context differs
    beat_q.push_back(make_beat(0, 6, 2, 1'b1));  // generation differs
    beat_q.push_back(make_beat(0, 7, 1, 1'b1));
    b = beat_q;
    settle_beats();
    live_mismatch = 1'b1;
    send_expect(0, 5, 1, 1'b1, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    send_expect(0, 6, 1, 1'b1, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    live_mismatch = 1'b0;
    send_expect(0, 7, 1, 1'b1, 1'b1, ST_OK, 1'b0, b[2].data, 0);
    drain();

    // -------------------------------------------------------------------------
    // Two slots carry the beat in both (K above 8 only)
    // -------------------------------------------------------------------------
    section("two slots");
    beat_q.push_back(make_beat(3, 1, 0, 1'b0));
    beat_q.push_back(make_beat(3, 2, 0, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(3, 1, 0, 1'b0, 1'b1, ST_OK, 1'b0, b[0].data, 0);
    send_expect(3, 2, 0, 1'b1, 1'b1, ST_OK, 1'b0, b[1].data, int'(two_of(3, 1)));
    drain();

    // -------------------------------------------------------------------------
    // A mismatch keeps the slots of the vector's own outcome: two on a tone of
    // K above 8, one on a tone of K 8
    // -------------------------------------------------------------------------
    section("mismatch on one- and two-slot tones");
    beat_q.push_back(make_beat(3, 9, 0, 1'b1));  // tone differs
    beat_q.push_back(make_beat(3, 9, 0, 1'b1));  // tone differs
    settle_beats();
    live_mismatch = 1'b1;
    send_expect(3, 7, 0, 1'b1, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    send_expect(0, 20, 1, 1'b0, 1'b0, ST_OK, 1'b0, '0, int'(two_of(3, 7)));
    send_expect(3, 8, 0, 1'b1, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    send_expect(0, 21, 1, 1'b0, 1'b0, ST_OK, 1'b0, '0, int'(two_of(3, 8)));
    live_mismatch = 1'b0;
    drain();

    // -------------------------------------------------------------------------
    // Reset empties the FIFO and ends realignment
    // -------------------------------------------------------------------------
    section("reset with beats queued");
    beat_q.push_back(make_beat(0, 50, 1, 1'b0));
    beat_q.push_back(make_beat(0, 51, 1, 1'b0));
    beat_q.push_back(make_beat(0, 52, 1, 1'b0));
    settle_beats();
    live_mismatch = 1'b1;
    send_expect(0, 49, 1, 1'b0, 1'b1, ST_PRIOR, 1'b0, '0, 0);
    live_mismatch = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    prior_q.delete();
    gain_q.delete();
    two_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #(SAMPLE);
    if (!prior_tready) fail("prior ready low in the first cycle after reset");
    @(negedge clk);
    beat_q.push_back(make_beat(0, 60, 1, 1'b1));
    b = beat_q;
    send_expect(0, 60, 1, 1'b1, 1'b1, ST_OK, 1'b0, b[0].data, -1);
    drain();

    repeat (10) @(negedge clk);
    if ((errors != 0) || (records == 0) || (slots_checked == 0)) begin
      $error("tb_vinprior: FAIL, %0d errors, %0d records", errors, records);
    end else begin
      $display("tb_vinprior: PASS, %0d records, %0d slots, %0d beats", records, slots_checked,
               beats_accepted);
    end
    $finish;
  end

endmodule
