// =============================================================================
// tb_vinout.sv : admission, credits and record stream testbench
// =============================================================================

// A fixed delay stands in for the detection pipeline between dmd_vin and
// dmd_out, so credits circulate as in the full design.
module tb_vinout;
  import dmd_pkg::*;

  localparam int PIPE = LATENCY - LAT_VIN - LAT_OUT;
  localparam int PERIOD = 10;
  localparam int SAMPLE = 1;
  localparam int STAT_LSB = CTX_W + TONE_W + GEN_W + STATUS_W;
  localparam int BIN_LSB = STAT_LSB + 3 * STAT_W;
  localparam int KPAR_MAX = 8;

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
  logic                                      clk;
  logic                                      rst_n;
  logic                                      vec_tvalid;
  logic                                      vec_tready;
  logic        [VEC_DATA_W-1:0]              vec_tdata;
  logic                                      vec_tlast;
  logic        [VEC_USER_W-1:0]              vec_tuser;
  ctx_mode_t   [      NCTX-1:0]              mode;
  logic        [    HOLD_W-1:0]              hold_limit;
  ctx_state_e  [      NCTX-1:0]              state;
  logic        [      NCTX-1:0][  GEN_W-1:0] gen;
  logic        [      NCTX-1:0]              fail_valid;
  logic        [      NCTX-1:0]              pending_write;
  logic        [      NCTX-1:0][  GEN_W-1:0] fail_gen;
  entry_t                                    store_entry;
  logic                                      slot_write;
  logic        [     CTX_W-1:0]              slot_write_ctx;
  logic        [    TONE_W-1:0]              slot_write_tone;
  logic                                      slot_write_two;
  logic                                      credit;
  logic                                      done;
  logic        [     CTX_W-1:0]              done_ctx;
  logic        [      NCTX-1:0]              idle;
  logic                                      rd_en;
  logic        [    ADDR_W-1:0]              rd_addr;
  logic                                      hold_fail_valid;
  logic        [     CTX_W-1:0]              hold_fail_ctx;
  logic        [     GEN_W-1:0]              hold_fail_gen;
  logic                                      accept;
  logic        [     CTX_W-1:0]              accept_ctx;
  rec_status_e                               accept_status;
  logic        [      NCTX-1:0][D_OUT_W-1:0] inflight;
  slot_meta_t                                slot_meta;
  cpx16_t      [   NRX_MAX-1:0]              slot_y;
  entry_t                                    slot_entry;
  logic                                      llr_valid;
  llr_rec_t                                  llr_rec;
  logic                                      rec_tvalid;
  logic                                      rec_tready;
  logic        [REC_DATA_W-1:0]              rec_tdata;
  logic                                      rec_tlast;
  logic        [REC_USER_W-1:0]              rec_tuser;
  logic                                      sent;

  dmd_vin u_vin (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .vec_tvalid            (vec_tvalid),
      .vec_tready            (vec_tready),
      .vec_tdata             (vec_tdata),
      .vec_tlast             (vec_tlast),
      .vec_tuser             (vec_tuser),
      .prior_tvalid          (1'b0),
      .prior_tready          (),
      .prior_tdata           ('0),
      .prior_tlast           (1'b0),
      .prior_tuser           ('0),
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
      .vin_rot_load          (),
      .vin_rot_y             (slot_y),
      .vin_rot_entry         (slot_entry),
      .vin_apri_prior        (),
      .vin_apri_gain         ()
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
  // Each context's tones get their own bin, K and M, unrelated to the mode's K
  // and M, as the QR unit's output stage would store them
  tone_mode_t tone_ref[NCTX][TONES];
  tone_mode_t addr_mode[2**ADDR_W];

  function automatic tone_mode_t random_tone_mode();
    tone_mode_t t;
    t.bin = BIN_W'($urandom_range(0, NBIN - 1));
    t.k   = K_W'($urandom_range(1, K_MAX));
    t.m   = M_W'($urandom_range(0, 2 * NSS_MAX));
    return t;
  endfunction

  // Slot count of a tone by its K, one slot up to K of 8
  function automatic logic two_of(int ctx, int tone);
    return (K_MAX > KPAR_MAX) && (int'(tone_ref[ctx][tone].k) > KPAR_MAX);
  endfunction

  // Test patterns of the store and the record data
  function automatic entry_t store_pattern(logic [ADDR_W-1:0] addr);
    entry_t e;
    e = entry_t'({($bits(entry_t) / ADDR_W + 1) {addr}});
    e.tmode = addr_mode[addr];
    return e;
  endfunction

  function automatic rec_data_t data_pattern(vec_t v);
    return rec_data_t'({($bits(rec_data_t) / 16 + 1) {v.tone, v.gen, v.ctx, 1'b1}});
  endfunction

  function automatic logic [5:0] sat_pattern(vec_t v);
    return 6'(int'(v.tone) % 49);
  endfunction

  // Channel store: data RAM_RD_LAT cycles after the read
  logic   [RAM_RD_LAT-1:0] store_valid_q;
  entry_t [RAM_RD_LAT-1:0] store_entry_q;

  always_ff @(posedge clk) begin
    store_valid_q <= {store_valid_q[RAM_RD_LAT-2:0], rd_en};
    if (rd_en) begin
      store_entry_q[0] <= store_pattern(rd_addr);
    end
    for (int d = 1; d < RAM_RD_LAT; d++) begin
      if (store_valid_q[d-1]) begin
        store_entry_q[d] <= store_entry_q[d-1];
      end
    end
  end

  assign store_entry = store_entry_q[RAM_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // Detection stand-in: first slots become records PIPE cycles later
  // ---------------------------------------------------------------------------
  logic     [PIPE-1:0] pipe_valid_q;
  llr_rec_t [PIPE-1:0] pipe_rec_q;
  llr_rec_t            pipe_in;
  vec_t                slot_vec;

  always_comb begin
    slot_vec.ctx = slot_meta.tag.ctx;
    slot_vec.tone = slot_meta.tag.tone;
    slot_vec.gen = slot_meta.tag.gen;
    slot_vec.last = slot_meta.tag.last;
    slot_vec.status = slot_meta.tag.status;
    pipe_in.tag = slot_meta.tag;
    pipe_in.data = (slot_meta.tag.status == ST_OK) ? data_pattern(slot_vec) : '0;
    pipe_in.sat_count = (slot_meta.tag.status == ST_OK) ? sat_pattern(slot_vec) : '0;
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

  task automatic fail(string message);
    $error("tb_vinout: %s (cycle %0d)", message, cycle);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Slot checks: content of the slot meta, y and store entry
  // ---------------------------------------------------------------------------
  cpx16_t [NRX_MAX-1:0] y_q           [$];
  cpx16_t [NRX_MAX-1:0] y_first;
  int                   slots_checked;

  always @(negedge clk) begin
    if (rst_n && slot_meta.valid) begin
      ctx_mode_t m;
      logic      ok;
      m  = mode[slot_meta.tag.ctx];
      ok = (slot_meta.tag.status == ST_OK);
      if (ok) begin
        tone_mode_t t;
        t = tone_ref[slot_meta.tag.ctx][slot_meta.tag.tone];
        if (slot_entry != store_pattern(m.base + ADDR_W'(slot_meta.tag.tone))) begin
          fail("slot entry is not the store entry of base + tone");
        end
        if ((slot_meta.dmode.nss != m.nss) || (slot_meta.dmode.ped_shift != m.ped_shift)) begin
          fail("slot streams or PED shift differ from the context mode");
        end
        if ((slot_meta.dmode.k != t.k) || (slot_meta.dmode.m != t.m)) begin
          $display("  slot K %0d M %0d, tone K %0d M %0d", slot_meta.dmode.k, slot_meta.dmode.m,
                   t.k, t.m);
          fail("slot K or M differs from the tone's");
        end
        if (slot_meta.tag.bin != t.bin) begin
          fail("slot bin differs from the tone's");
        end
        if ((slot_meta.lmode.llr_factor != FACTOR_W'(int'(m.n0_inv) * int'(m.llr_scale))) ||
            (slot_meta.lmode.clip != m.clip) || (slot_meta.lmode.label_map != m.label_map) ||
            (slot_meta.lmode.label_inv != m.label_inv)) begin
          fail("slot LLR mode differs from the context mode");
        end
        if (slot_meta.two_slot != two_of(slot_meta.tag.ctx, slot_meta.tag.tone)) begin
          fail("slot count does not follow the tone's K");
        end
      end else begin
        if ((slot_entry != '0) || (slot_y != '0)) begin
          fail("error slot carries store or vector data");
        end
        if ((slot_meta.tag.bin != '0) || (slot_meta.dmode.k != K_W'(1)) ||
            (slot_meta.dmode.m != '0)) begin
          fail("error slot carries a bin or a mode other than K 1, M 0");
        end
        if (slot_meta.two_slot || slot_meta.second) begin
          fail("error vector took two slots");
        end
      end
      if (!slot_meta.second) begin
        y_first = y_q.pop_front();
        for (int r = 0; r < NRX_MAX; r++) begin
          if (r >= int'(m.nrx)) y_first[r] = '0;
        end
        if (ok && (slot_y != y_first)) begin
          fail("slot y differs from the accepted tdata, lanes at or above NRX zeroed");
        end
      end else if (slot_y != y_first) begin
        fail("second slot y differs from the first");
      end
      slots_checked++;
    end
  end

  // ---------------------------------------------------------------------------
  // Record scoreboard with packet statistics per context
  // ---------------------------------------------------------------------------
  vec_t        expect_q       [   $];
  int          records;
  int unsigned pkt_vectors    [NCTX];
  int unsigned pkt_errors     [NCTX];
  int unsigned pkt_saturated  [NCTX];
  int          last_rec_cycle;

  function automatic int unsigned clamp16(int unsigned value);
    return (value > 65535) ? 65535 : value;
  endfunction

  always @(negedge clk) begin
    if (rst_n && rec_tvalid && rec_tready) begin
      vec_t                  v;
      logic [REC_USER_W-1:0] user;
      if (expect_q.size() == 0) begin
        fail("record with no accepted vector");
      end else begin
        v = expect_q.pop_front();
        pkt_vectors[v.ctx]++;
        if (v.status != ST_OK) pkt_errors[v.ctx]++;
        else pkt_saturated[v.ctx] += sat_pattern(v);
        user = '0;
        user[CTX_W-1:0] = v.ctx;
        user[CTX_W+:TONE_W] = v.tone;
        user[CTX_W+TONE_W+:GEN_W] = v.gen;
        user[CTX_W+TONE_W+GEN_W+:STATUS_W] = v.status;
        user[BIN_LSB+:BIN_W] = v.bin;
        if (v.last) begin
          user[STAT_LSB+:STAT_W] = STAT_W'(clamp16(pkt_vectors[v.ctx]));
          user[STAT_LSB+STAT_W+:STAT_W] = STAT_W'(clamp16(pkt_errors[v.ctx]));
          user[STAT_LSB+2*STAT_W+:STAT_W] = STAT_W'(clamp16(pkt_saturated[v.ctx]));
          pkt_vectors[v.ctx] = 0;
          pkt_errors[v.ctx] = 0;
          pkt_saturated[v.ctx] = 0;
        end
        if ((rec_tuser != user) || (rec_tlast != v.last)) begin
          $display("  seen %h last %b, expected %h last %b", rec_tuser, rec_tlast, user, v.last);
          fail("record tag or statistics differ");
        end
        if (rec_tdata != REC_DATA_W'((v.status == ST_OK) ? data_pattern(v) : '0)) begin
          fail("record data differ");
        end
      end
      records++;
      last_rec_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Output latency: with the buffer empty and the sink ready, a record is
  // valid LAT_OUT cycles after it leaves the LLR unit
  // ---------------------------------------------------------------------------
  int pending;
  int latency_due[$];
  int latency_checks;

  always @(negedge clk) begin
    if (!rst_n) begin
      pending = 0;
      latency_due.delete();
    end else begin
      if ((latency_due.size() != 0) && (latency_due[0] == cycle)) begin
        void'(latency_due.pop_front());
        if (!rec_tvalid) begin
          fail("record not valid LAT_OUT cycles after the LLR unit");
        end
        latency_checks++;
      end else if (rec_tvalid && (latency_due.size() != 0) && (pending == 1)) begin
        fail("record valid before LAT_OUT cycles");
      end
      if (llr_valid && (pending == 0) && !rec_tvalid && rec_tready) begin
        latency_due.push_back(cycle + LAT_OUT);
      end
      pending = pending + int'(llr_valid) - int'(rec_tvalid && rec_tready);
      if (!rec_tready) begin
        latency_due.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vector driver
  // ---------------------------------------------------------------------------
  int accept_cycle;
  int send_count;

  // Random data in every lane, and in the cycles without a vector
  function automatic logic [VEC_DATA_W-1:0] y_pattern(int index);
    logic [VEC_DATA_W-1:0] y;
    for (int r = 0; r < NRX_MAX; r++) y[32*r+:32] = 32'(index * 32'h9E37_79B9) ^ $urandom;
    return y;
  endfunction

  // Presents one vector and waits for its acceptance. held is the number of
  // cycles tready stayed low while the vector was presented.
  task automatic send(input int ctx, input int tone, input int g, input logic last,
                      input rec_status_e expected, output int held);
    vec_t v;
    v.ctx = CTX_W'(ctx);
    v.tone = TONE_W'(tone);
    v.gen = GEN_W'(g);
    v.last = last;
    v.status = expected;
    v.bin = (expected == ST_OK) ? tone_ref[ctx][tone].bin : BIN_W'(0);
    vec_tvalid = 1'b1;
    vec_tdata = y_pattern(send_count);
    vec_tlast = last;
    vec_tuser = {v.gen, v.tone, v.ctx};
    held = 0;
    #(SAMPLE);
    while (!vec_tready) begin
      @(negedge clk);
      #(SAMPLE);
      held++;
    end
    expect_q.push_back(v);
    y_q.push_back(vec_tdata);
    accept_cycle = cycle;
    send_count++;
    // The admission events are registered and show in the next cycle
    @(negedge clk);
    vec_tvalid = 1'b0;
    vec_tdata  = y_pattern(-1);
    #(SAMPLE);
    if (!accept || (accept_status != expected) || (accept_ctx != v.ctx)) begin
      $display("  vector ctx %0d tone %0d gen %0d: status %0d, expected %0d", ctx, tone, g,
               accept_status, expected);
      fail("admission status differs");
    end
    if ((expected == ST_HOLD) != hold_fail_valid) begin
      fail("hold expiry report differs");
    end
    if (hold_fail_valid && ((hold_fail_ctx != v.ctx) || (hold_fail_gen != v.gen))) begin
      fail("hold expiry names the wrong context or generation");
    end
  endtask

  task automatic send_expect(input int ctx, input int tone, input int g, input logic last,
                             input rec_status_e expected, input int held_expected);
    int held;
    send(ctx, tone, g, last, expected, held);
    if (held != held_expected) begin
      $display("  vector ctx %0d tone %0d gen %0d held %0d cycles, expected %0d", ctx, tone, g,
               held, held_expected);
      fail("hold time differs");
    end
  endtask

  // Presents a vector that the rules hold, for a number of cycles
  task automatic expect_held(input int ctx, input int tone, input int g, input int cycles);
    vec_tvalid = 1'b1;
    vec_tdata  = y_pattern(send_count);
    vec_tlast  = 1'b0;
    vec_tuser  = {GEN_W'(g), TONE_W'(tone), CTX_W'(ctx)};
    repeat (cycles) begin
      #(SAMPLE);
      if (vec_tready) begin
        fail("vector that must be held was ready");
      end
      @(negedge clk);
    end
    vec_tvalid = 1'b0;
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (((expect_q.size() != 0) || (inflight != '0)) && (guard < 10 * LATENCY)) begin
      @(negedge clk);
      guard++;
    end
    if (expect_q.size() != 0) begin
      fail("records missing after drain");
    end
  endtask

  `include "vin_context.svh"

  // ---------------------------------------------------------------------------
  // Context setup
  // ---------------------------------------------------------------------------
  function automatic ctx_mode_t make_mode(int base, int length, int k);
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
    for (int b = 0; b < LABEL_BITS; b++) m.label_map[b] = MAP_W'(LABEL_BITS - 1 - b);
    m.label_inv = LABEL_BITS'(12'hA5C);
    m.base = ADDR_W'(base);
    m.length = LEN_W'(length);
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int held;
  int first_send;
  int accepted;
  int k_two;
  int slots;
  int mixed_two;
  int prev_two;
  int last_tone;

  initial begin
    errors = 0;
    cycle = 0;
    records = 0;
    latency_checks = 0;
    slots_checked = 0;
    send_count = 0;
    for (int c = 0; c < NCTX; c++) begin
      pkt_vectors[c] = 0;
      pkt_errors[c] = 0;
      pkt_saturated[c] = 0;
    end
    k_two = (K_MAX > 8) ? 12 : K_MAX;
    vec_tvalid = 1'b0;
    vec_tdata = '0;
    vec_tlast = 1'b0;
    vec_tuser = '0;
    rec_tready = 1'b1;
    hold_limit = '0;
    mode[0] = make_mode(100, 64, 4);
    mode[1] = make_mode(0, 50, 2);
    mode[2] = make_mode(200, 30, 3);
    mode[3] = make_mode(300, 20, k_two);
    state = {CTX_READY, CTX_WRITE, CTX_EMPTY, CTX_READY};
    gen = {GEN_W'(0), GEN_W'(2), GEN_W'(0), GEN_W'(1)};
    fail_valid = 4'b1000;
    pending_write = '0;
    fail_gen = {GEN_W'(3), GEN_W'(0), GEN_W'(0), GEN_W'(0)};

    // Tone modes at random, then the tones that the directed sections name.
    // K 8 takes one slot and K 9 two.
    for (int c = 0; c < NCTX; c++) begin
      for (int t = 0; t < TONES; t++) tone_ref[c][t] = random_tone_mode();
    end
    tone_ref[0][5].k = K_W'(3);
    tone_ref[0][63].k = K_W'(8 < K_MAX ? 8 : K_MAX);
    tone_ref[1][4].k = K_W'(1);
    tone_ref[3][1].k = K_W'(k_two);
    tone_ref[3][2].k = K_W'(5 < K_MAX ? 5 : K_MAX);
    tone_ref[3][3].k = K_W'(K_MAX);
    tone_ref[0][6].k = K_W'(9 < K_MAX ? 9 : K_MAX);
    tone_ref[0][4].k = K_W'(k_two);

    // Every context's tones are stored while reset is asserted. The slot
    // table keeps them through the reset.
    rst_n = 1'b0;
    slot_write = 1'b0;
    for (int c = 0; c < NCTX; c++) write_context(c);

    // Reset: ready stays low
    vec_tvalid = 1'b1;
    vec_tuser  = {GEN_W'(1), TONE_W'(0), CTX_W'(0)};
    repeat (4) begin
      @(negedge clk);
      if (vec_tready) fail("vector ready during reset");
    end
    vec_tvalid = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);

    // Rule 3: current generation of a READY context, in range
    send_expect(0, 5, 1, 1'b0, ST_OK, 0);
    send_expect(0, 63, 1, 1'b0, ST_OK, 0);
    // Rule 3: tone at LENGTH
    send_expect(0, 64, 1, 1'b0, ST_RANGE, 0);
    send_expect(0, 2047, 1, 1'b0, ST_RANGE, 0);
    // Rule 6: G_c + 2 and G_c + 3 of a READY context
    send_expect(0, 1, 3, 1'b0, ST_STALE, 0);
    send_expect(0, 1, 0, 1'b0, ST_STALE, 0);
    // Rule 1 ahead of rule 3: the failed generation of a READY context
    send_expect(3, 2, 3, 1'b0, ST_NOCHAN, 0);
    // Rule 5 and 6 on a WRITE context (G_c = 2)
    expect_held(2, 1, 2, 12);
    expect_held(2, 1, 3, 12);
    send_expect(2, 1, 0, 1'b0, ST_STALE, 0);
    send_expect(2, 1, 1, 1'b0, ST_STALE, 0);
    // Rule 4: G_c + 1 of a READY context
    expect_held(0, 3, 2, 12);
    // Rule 2: EMPTY context, any generation
    expect_held(1, 3, 0, 12);
    expect_held(1, 3, 3, 12);
    drain();

    // A held vector blocks the stream and goes once the context is ready
    fork
      send_expect(1, 4, 0, 1'b1, ST_OK, 20);
      begin
        repeat (20) @(negedge clk);
        state[1] = CTX_READY;
        gen[1]   = GEN_W'(0);
      end
    join
    // DRAIN admits the current generation
    state[0] = CTX_DRAIN;
    send_expect(0, 6, 1, 1'b0, ST_OK, 0);
    state[0] = CTX_READY;
    drain();

    // Hold limit of 5: the vector goes as HOLD after five held cycles, and
    // the next vector of that generation is answered at once
    hold_limit = HOLD_W'(5);
    state[1]   = CTX_EMPTY;
    send_expect(1, 7, 2, 1'b0, ST_HOLD, 5);
    fail_valid[1] = 1'b1;
    fail_gen[1]   = GEN_W'(2);
    send_expect(1, 8, 2, 1'b1, ST_NOCHAN, 0);
    // Hold limit of 1
    hold_limit = HOLD_W'(1);
    state[2]   = CTX_EMPTY;
    send_expect(2, 9, 1, 1'b0, ST_HOLD, 1);
    // The count stands still while a write is pending: 12 cycles pending,
    // then 5 counted
    hold_limit = HOLD_W'(5);
    pending_write[1] = 1'b1;
    fork
      send_expect(1, 11, 3, 1'b0, ST_HOLD, 17);
      begin
        repeat (12) @(negedge clk);
        pending_write[1] = 1'b0;
      end
    join
    // and while the context is in WRITE, where the vector then goes OK once
    // its tones are stored again, one a cycle. The last tone changes its slot
    // count and is read in the first cycle of READY, right after its write.
    state[2] = CTX_WRITE;
    gen[2] = GEN_W'(2);
    last_tone = int'(mode[2].length) - 1;
    tone_ref[2][last_tone].k = two_of(2, last_tone) ? K_W'(3) : K_W'(K_MAX);
    fork
      send_expect(2, last_tone, 2, 1'b0, ST_OK, int'(mode[2].length));
      begin
        write_context(2);
        state[2] = CTX_READY;
      end
    join
    send_expect(2, 0, 2, 1'b0, ST_OK, int'(two_of(2, last_tone)));
    hold_limit = '0;
    drain();

    // A context whose write is pending and which has nothing in flight may
    // commit in any cycle, so its vectors wait until the write leaves the
    // pending state. The tone takes no part, so a vector beyond the length
    // waits as well.
    pending_write[0] = 1'b1;
    fork
      send_expect(0, 70, 1, 1'b0, ST_RANGE, 4);
      begin
        repeat (4) @(negedge clk);
        pending_write[0] = 1'b0;
      end
    join
    pending_write[0] = 1'b1;
    fork
      send_expect(0, 5, 1, 1'b0, ST_OK, 6);
      begin
        repeat (6) @(negedge clk);
        pending_write[0] = 1'b0;
      end
    join
    drain();

    // Two-slot tones leave a gap whatever the context's mode K, one-slot
    // tones and error vectors do not
    send_expect(3, 1, 0, 1'b0, ST_OK, 0);
    send_expect(3, 20, 0, 1'b0, ST_RANGE, int'(two_of(3, 1)));
    send_expect(3, 2, 0, 1'b0, ST_OK, 0);
    send_expect(3, 3, 0, 1'b1, ST_OK, int'(two_of(3, 2)));
    send_expect(0, 6, 1, 1'b0, ST_OK, int'(two_of(3, 3)));
    send_expect(0, 4, 1, 1'b0, ST_OK, int'(two_of(0, 6)));
    send_expect(0, 64, 1, 1'b0, ST_RANGE, int'(two_of(0, 4)));
    drain();

    // Mixed slots back to back over two contexts: every vector waits exactly
    // the second slot of the one ahead of it, so the cycles equal the slots
    prev_two = 0;
    slots = 0;
    mixed_two = 0;
    for (int i = 0; i < 400; i++) begin
      int ctx;
      int tone;
      ctx  = ($urandom_range(0, 1) == 0) ? 0 : 3;
      tone = $urandom_range(0, int'(mode[ctx].length) - 1);
      send_expect(ctx, tone, (ctx == 0) ? 1 : 0, 1'b0, ST_OK, prev_two);
      if (i == 0) first_send = accept_cycle;
      prev_two = int'(two_of(ctx, tone));
      slots += 1 + prev_two;
      mixed_two += prev_two;
    end
    if (accept_cycle - first_send + 1 + prev_two != slots) begin
      $display("  400 vectors took %0d cycles for %0d slots",
               accept_cycle - first_send + 1 + prev_two, slots);
      fail("mixed-slot cycles differ from the slots taken");
    end
    if ((K_MAX > KPAR_MAX) && ((mixed_two == 0) || (mixed_two == 400))) begin
      fail("mixed-slot run did not mix one- and two-slot tones");
    end
    drain();
    if (idle != '1) fail("contexts not idle after the drain");

    // Credit exhaustion with the sink stalled: exactly D_OUT vectors go in
    rec_tready = 1'b0;
    first_send = send_count;
    fork
      begin
        for (int i = 0; i < D_OUT + 6; i++) begin
          send(0, i % 64, 1, 1'b0, ST_OK, held);
        end
      end
      begin
        repeat (D_OUT + 3 * LATENCY) @(negedge clk);
        accepted   = send_count;
        rec_tready = 1'b1;
      end
    join
    if (accepted - first_send != D_OUT) begin
      $display("  %0d vectors accepted with the sink stalled, expected %0d", accepted - first_send,
               D_OUT);
      fail("credit count differs");
    end
    drain();

    // Credit return delay: a record sent in cycle H frees admission in H + 2
    rec_tready = 1'b0;
    for (int i = 0; i < D_OUT; i++) begin
      send(0, i % 64, 1, 1'b0, ST_OK, held);
    end
    repeat (2 * LATENCY) @(negedge clk);
    fork
      send(0, 9, 1, 1'b0, ST_OK, held);
      begin
        repeat (3) @(negedge clk);
        rec_tready = 1'b1;
      end
    join
    if (held != 3 + CREDIT_RET) begin
      $display("  admission waited %0d cycles, expected %0d", held, 3 + CREDIT_RET);
      fail("credit return delay differs");
    end
    drain();

    // Packet statistics: saturated sum clamps at 65535 within a packet
    for (int i = 0; i < 1400; i++) begin
      send(0, 48, 1, 1'b0, ST_OK, held);
      if ((i % 100) == 0) send(0, 64, 1, 1'b0, ST_RANGE, held);
    end
    send(0, 10, 1, 1'b1, ST_OK, held);
    // Packets of two contexts interleaved, RANGE records in the second
    state[1] = CTX_READY;
    for (int i = 0; i < 40; i++) begin
      if ((i % 2) == 0) begin
        send(0, i, 1, (i % 10) >= 8, ST_OK, held);
      end else if (i > 30) begin
        send(1, 60, 0, (i % 10) >= 8, ST_RANGE, held);
      end else begin
        send(1, i, 0, (i % 10) >= 8, ST_OK, held);
      end
    end
    drain();

    // Random sink stalls with back-to-back vectors
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          int ctx;
          int tone;
          ctx  = $urandom_range(0, 1);
          tone = $urandom_range(0, 70);
          send(ctx, tone, (ctx == 0) ? 1 : 0, ($urandom_range(0, 9) == 0),
               (tone < int'(mode[ctx].length)) ? ST_OK : ST_RANGE, held);
        end
      end
      begin
        repeat (3000) begin
          @(negedge clk);
          rec_tready = ($urandom_range(0, 3) != 0);
        end
        rec_tready = 1'b1;
      end
    join_any
    wait fork;
    drain();
    repeat (10) @(negedge clk);

    if (latency_checks == 0) begin
      fail("output latency never measured");
    end
    if ((errors != 0) || (records == 0)) begin
      $error("tb_vinout: FAIL, %0d errors, %0d records", errors, records);
    end else begin
      $display("tb_vinout: PASS, %0d records, %0d slots, %0d latency checks", records,
               slots_checked, latency_checks);
    end
    $finish;
  end

endmodule
