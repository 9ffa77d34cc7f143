// =============================================================================
// tb_vinprior.sv : prior stream pairing testbench
// =============================================================================

// dmd_vin and dmd_out with a fixed delay between them, as in tb_vinout. The
// expected record, beat and expiry report of every vector, and prior_tready,
// the refused mark, the late list and the owed count in every cycle, come
// from the pairing model in this file. Each sequence also states the records,
// hold times and late lists worked from the document, which must agree with
// the model.
module tb_vinprior;
  import dmd_pkg::*;

  localparam int PIPE = LATENCY - LAT_VIN - LAT_OUT;
  localparam int PERIOD = 10;
  localparam int SAMPLE = 1;
  localparam int PROBE_STEP = 1;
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
  int tone_probes;

  always @(posedge clk) cycle <= cycle + 1;

  // A failed sequence leaves the unit and the model apart, so the next one
  // starts from reset and each failure is reported on its own
  string failed_sections[$];
  string section_name;
  int    section_errors;
  logic  skipping;
  logic  state_reported;

  task automatic section(string name);
    if (errors != section_errors) begin
      failed_sections.push_back(section_name);
      vec_tvalid = 1'b0;
      vec_tuser  = '1;
      skipping   = 1'b0;
      reset_unit();
    end
    skipping       = 1'b0;
    state_reported = 1'b0;
    section_name   = name;
    section_errors = errors;
    $display("tb_vinprior: %s (cycle %0d)", name, cycle);
  endtask

  // A vector or beat that waits this long ends its sequence
  localparam int STUCK_LIMIT = 2000;

  task automatic give_up(string what);
    fail(what);
    skipping   = 1'b1;
    vec_tvalid = 1'b0;
    vec_tuser  = '1;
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
  // Pairing model: FIFO with repeat marks, refused mark, late list with weak
  // marks and owed count of the interface document
  // ---------------------------------------------------------------------------
  localparam int LATE_ENTRIES = 4;
  localparam int OWED_MAX = 65535;

  typedef struct {
    prior_tag_t              tag;
    logic [PRIOR_DATA_W-1:0] data;
    int                      accepted;
    logic                    repeats;
  } queued_t;

  typedef struct {
    prior_tag_t tag;
    logic       is_weak;
  } late_t;

  queued_t                       model_fifo        [$];
  late_t                         model_late        [$];
  logic                          model_refused;
  prior_tag_t                    model_refuser;
  int                            model_owed;
  int                            model_drops;
  logic                          model_last_valid;
  prior_tag_t                    model_last_tag;
  logic       [PRIOR_DATA_W-1:0] model_last_data;
  logic                          model_ready_known;
  logic                          model_ready_next;

  // A beat accepted in cycle t can be taken from t + 2
  function automatic logic model_ripe();
    return (model_fifo.size() != 0) && (model_fifo[0].accepted <= cycle - 2);
  endfunction

  // The oldest firm entry that the head beat equals, index 0 the newest,
  // else -1
  function automatic int model_late_hit();
    if (model_fifo.size() == 0) return -1;
    for (int i = model_late.size() - 1; i >= 0; i--) begin
      if (!model_late[i].is_weak && (model_late[i].tag == model_fifo[0].tag)) return i;
    end
    return -1;
  endfunction

  // Whether the head beat equals a firm entry
  function automatic logic model_head_firm();
    if (model_fifo.size() == 0) return 1'b0;
    foreach (model_late[i]) begin
      if (!model_late[i].is_weak && (model_late[i].tag == model_fifo[0].tag)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether the head beat equals the oldest entry while that entry is weak
  function automatic logic model_head_oldest_weak();
    late_t oldest;
    if ((model_fifo.size() == 0) || (model_late.size() == 0)) return 1'b0;
    oldest = model_late[model_late.size()-1];
    return oldest.is_weak && (oldest.tag == model_fifo[0].tag);
  endfunction

  function automatic logic model_head_late();
    return model_head_firm() || (model_owed != 0);
  endfunction

  function automatic logic model_head_suspect();
    if (model_fifo.size() == 0) return 1'b0;
    return !model_head_late() && (model_fifo[0].repeats || model_head_oldest_weak());
  endfunction

  function automatic logic model_beat_ok();
    return model_ripe() && !model_head_late();
  endfunction

  // Joins a vector, pushing out the oldest entry of a full list. Only a firm
  // entry pushed out at an expiry is owed.
  function automatic void model_join(prior_tag_t tag, logic beatless, logic is_weak);
    if (model_late.size() == LATE_ENTRIES) begin
      late_t oldest;
      oldest = model_late.pop_back();
      if (beatless && !oldest.is_weak && (model_owed < OWED_MAX)) model_owed++;
    end
    model_late.push_front('{tag: tag, is_weak: is_weak});
  endfunction

  function automatic void model_mark_all(logic is_weak);
    foreach (model_late[i]) model_late[i].is_weak = is_weak;
  endfunction

  function automatic void model_remove_weak();
    for (int i = model_late.size() - 1; i >= 0; i--) begin
      if (model_late[i].is_weak) model_late.delete(i);
    end
  endfunction

  // The refusing vector joined firm at the refusal, and no vector joins
  // before the refused beat is taken, so its entry must be the newest
  task automatic model_keep_refuser();
    if ((model_late.size() == 0) || (model_late[0].tag != model_refuser) ||
        model_late[0].is_weak) begin
      fail("model: refusing vector's entry is not the newest firm entry");
    end
    model_late.delete();
    model_late.push_back('{tag: model_refuser, is_weak: 1'b1});
  endtask

  // The list newest first, as "ctx.tone.gen" with F or W per entry
  function automatic string model_list_text();
    string text;
    text = "";
    foreach (model_late[i]) begin
      if (i != 0) text = {text, " "};
      text = {
        text,
        $sformatf(
            "%0d.%0d.%0d%s",
            model_late[i].tag.ctx,
            model_late[i].tag.tone,
            model_late[i].tag.gen,
            model_late[i].is_weak ? "W" : "F"
        )
      };
    end
    return text;
  endfunction

  // The state moves at the edge with the values of the cycle ending: a drop
  // first, then the admitted vector, then the accepted beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fifo.delete();
      model_late.delete();
      model_refused     = 1'b0;
      model_owed        = 0;
      model_last_valid  = 1'b0;
      model_ready_known = 1'b0;
    end else begin
      logic       beat_ok;
      logic       drop;
      logic       suspect;
      logic       oldest_weak;
      logic       accepted;
      logic       repeats;
      logic       match;
      int         hit;
      prior_tag_t tag;
      beat_ok           = model_beat_ok();
      drop              = model_ripe() && model_head_late();
      suspect           = model_head_suspect();
      oldest_weak       = model_head_oldest_weak();
      hit               = model_late_hit();
      tag               = prior_tag_t'(vec_tuser[PRIOR_USER_W-1:0]);
      accepted          = prior_tvalid && prior_tready;

      // Ready in the next cycle from the beats held before this edge's takes
      model_ready_next  = (model_fifo.size() + int'(accepted)) < PRIOR_DEPTH;
      model_ready_known = 1'b1;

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

      // The list rules of the document in their order
      if (vec_tvalid && vec_tready && vec_tuser[VEC_USER_W-1]) begin
        if (!beat_ok) begin
          model_join(tag, 1'b1, 1'b0);
        end else if (oldest_weak) begin
          match = (model_fifo[0].tag == tag);
          void'(model_fifo.pop_front());
          void'(model_late.pop_back());
          model_mark_all(match);
          model_join(tag, 1'b0, match);
          model_refused = 1'b0;
        end else if (model_fifo[0].tag == tag) begin
          void'(model_fifo.pop_front());
          if (model_refused) begin
            model_keep_refuser();
            model_join(tag, 1'b0, 1'b0);
          end else begin
            model_late.delete();
          end
          model_refused = 1'b0;
        end else if (model_refused || suspect) begin
          void'(model_fifo.pop_front());
          model_refused = 1'b0;
          model_remove_weak();
          model_join(tag, 1'b0, 1'b0);
        end else begin
          model_refused = 1'b1;
          model_refuser = tag;
          model_remove_weak();
          model_join(tag, 1'b0, 1'b0);
        end
      end

      if (accepted) begin
        repeats = model_last_valid && (prior_tuser == model_last_tag) &&
            (prior_tdata == model_last_data);
        model_fifo.push_back('{tag: prior_tuser, data: prior_tdata, accepted: cycle,
                             repeats: repeats});
        model_last_valid = 1'b1;
        model_last_tag   = prior_tuser;
        model_last_data  = prior_tdata;
      end
    end
  end

  // prior_tready against the model's count, every cycle after the first
  always @(negedge clk) begin
    if (rst_n && model_ready_known && (prior_tready !== model_ready_next)) begin
      fail("prior ready differs from the model's FIFO count");
    end
  end

  // The unit's list in the format of the model's
  function automatic string unit_list_text();
    string text;
    text = "";
    for (int i = 0; i < PRIOR_LATE_DEPTH; i++) begin
      if (!u_vin.prior_late_valid[i]) continue;
      if (text != "") text = {text, " "};
      text = {
        text,
        $sformatf(
            "%0d.%0d.%0d%s",
            u_vin.prior_late_tag[i].ctx,
            u_vin.prior_late_tag[i].tone,
            u_vin.prior_late_tag[i].gen,
            u_vin.prior_late_weak[i] ? "W" : "F"
        )
      };
    end
    return text;
  endfunction

  // Refused mark, late list and owed count of the unit against the model's,
  // every cycle after the first. Reported once a sequence, as a list that
  // differs stays apart.
  always @(negedge clk) begin
    if (rst_n && model_ready_known && !state_reported) begin
      logic [PRIOR_LATE_DEPTH-1:0] valid_expected;
      valid_expected = PRIOR_LATE_DEPTH'((1 << model_late.size()) - 1);
      if ((u_vin.prior_late_valid !== valid_expected) ||
          (unit_list_text() != model_list_text()) || (int'(u_vin.prior_owed) != model_owed) ||
          (u_vin.prior_refused !== model_refused)) begin
        $display("  unit: list \"%s\" valid %b owed %0d refused %b", unit_list_text(),
                 u_vin.prior_late_valid, u_vin.prior_owed, u_vin.prior_refused);
        $display("  model: list \"%s\" owed %0d refused %b", model_list_text(), model_owed,
                 model_refused);
        fail("unit's late list, owed count or refused mark differs from the model's");
        state_reported = 1'b1;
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

  // Sets other tones on the vector in the cycle and compares vec_tready with
  // that of its own tone: the head beat's tone, which makes a beat of the
  // same context and generation match, and a neighbour, which makes it
  // mismatch. The tone is back before the edge, so the model never sees it.
  task automatic tone_probe(input int tone);
    logic ready;
    int   others[2];
    ready     = vec_tready;
    others[0] = (model_fifo.size() != 0) ? int'(model_fifo[0].tag.tone) : tone + 1;
    others[1] = tone ^ 1;
    foreach (others[i]) begin
      if (TONE_W'(others[i]) == TONE_W'(tone)) continue;
      vec_tuser[CTX_W+:TONE_W] = TONE_W'(others[i]);
      #(PROBE_STEP);
      if (vec_tready !== ready) begin
        $display("  vector tone %0d: ready %b, with tone %0d %b", tone, ready, others[i],
                 vec_tready);
        fail("vec_tready depends on the tone");
      end
    end
    vec_tuser[CTX_W+:TONE_W] = TONE_W'(tone);
    #(PROBE_STEP);
    tone_probes++;
  endtask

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
    logic       waited_unduly;
    int         count;
    out.record    = ST_OK;
    out.hold_fail = 1'b0;
    out.prior     = '0;
    out.held      = 0;
    if (skipping) return;

    tag           = '{gen: GEN_W'(g), tone: TONE_W'(tone), ctx: CTX_W'(ctx)};
    v.ctx         = CTX_W'(ctx);
    v.tone        = TONE_W'(tone);
    v.gen         = GEN_W'(g);
    v.last        = last;
    vec_tvalid    = 1'b1;
    vec_tdata     = {(VEC_DATA_W / 32) {$urandom}};
    vec_tlast     = last;
    vec_tuser     = {prior, v.gen, v.tone, v.ctx};
    count         = 0;
    waited_unduly = 1'b0;
    #(SAMPLE);
    forever begin
      logic blocked;
      logic expired;
      logic slot_block;
      tone_probe(tone);
      beat       = prior && model_beat_ok();
      blocked    = (prior && !beat) || (own == ST_HOLD);
      expired    = (hold_limit != '0) && (count >= int'(hold_limit));
      slot_block = two_due && (cycle == accept_cycle + 1);
      if (vec_tready) begin
        if (blocked && !expired) fail("vector admitted while it must wait");
        break;
      end
      // Reported once a vector, as a stuck vector would repeat it every cycle
      if (!slot_block && !(blocked && !expired) && !waited_unduly) begin
        fail("vector waited with nothing to wait for");
        waited_unduly = 1'b1;
      end
      if ((prior && !beat) ||
          ((own == ST_HOLD) && !pending_write[ctx] && (state[ctx] != CTX_WRITE))) begin
        count++;
      end
      if (out.held >= STUCK_LIMIT) begin
        give_up("vector not admitted");
        return;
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
    if (skipping) return;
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
    if (skipping) return;
    while (((expect_q.size() != 0) || (inflight != '0)) && (guard < 10 * LATENCY)) begin
      @(negedge clk);
      guard++;
    end
    if (expect_q.size() != 0) fail("records missing after drain");
    if (inflight != '0) fail("in-flight count left after drain");
  endtask

  // Waits until every queued beat is accepted and can be taken
  task automatic settle_beats();
    int guard;
    guard = 0;
    if (skipping) return;
    while ((beat_q.size() != 0) && (guard < STUCK_LIMIT)) begin
      @(negedge clk);
      guard++;
    end
    if (beat_q.size() != 0) give_up("beats not accepted");
    repeat (3) @(negedge clk);
  endtask

  // Every sequence ends with the FIFO, the mark and the list empty
  task automatic expect_clean(int drops_expected, int drops_before);
    if (skipping) return;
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

  // The model's list in the cycle after the vector just sent, newest first,
  // against the sequence's. It takes no time, so the vector stream keeps its
  // pace.
  task automatic expect_list(string expected);
    string seen;
    if (skipping) return;
    seen = model_list_text();
    if (seen != expected) begin
      $display("  late list \"%s\", expected \"%s\"", seen, expected);
      fail("model late list differs from the sequence's");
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

  // ---------------------------------------------------------------------------
  // Decisions of the pairing, each from reset
  // ---------------------------------------------------------------------------
  localparam int DECISIONS = 6;

  function automatic string decision_name(int kind);
    case (kind)
      0: return "copy at the head";
      1: return "beat of the next vector";
      2: return "refused beat";
      3: return "beat equal to the oldest weak entry";
      4: return "beat equal to a newer weak entry";
      default: return "late beat at the head";
    endcase
  endfunction

  // Brings context 2 to the decision from reset, then sends the deciding
  // vector on the tone of the beat it decides on (matching) or on another.
  // The hand-worked record and hold time of each are below.
  task automatic decision_run(input int kind, input logic on_head_tone, output int held);
    beat_t       beats         [$];
    outcome_t    out;
    int          head;
    int          tone;
    int          held_expected;
    rec_status_e expected;
    reset_unit();
    held_expected = 0;
    case (kind)
      // b1, copy of b1: v1 own, then the copy
      0: begin
        beats.push_back(make_beat(2, 1, 0, 1'b0));
        beats.push_back(beats[0]);
        head = 1;
        tone = on_head_tone ? 1 : 2;
      end
      // b1, b3: v1 own, then b3
      1: begin
        beats.push_back(make_beat(2, 1, 0, 1'b0));
        beats.push_back(make_beat(2, 3, 0, 1'b0));
        head = 1;
        tone = on_head_tone ? 3 : 2;
      end
      // b1, b3: v1 own, v2 refuses b3, then b3 refused
      2: begin
        beats.push_back(make_beat(2, 1, 0, 1'b0));
        beats.push_back(make_beat(2, 3, 0, 1'b0));
        head = 1;
        tone = on_head_tone ? 3 : 4;
      end
      // X with the tag of v4, b3: v3 refuses X, v4 takes it, then b3 equal
      // to the weak entry of v3
      3: begin
        beats.push_back(make_beat(2, 4, 0, 1'b0));
        beats.push_back(make_beat(2, 3, 0, 1'b0));
        head = 1;
        tone = on_head_tone ? 3 : 5;
      end
      // X with the tag of v4, b3, a second beat of tag 3: v3 refuses X, v4
      // takes it, v5 of tag 3 takes b3 in place of the weak entry of v3, then
      // the second beat equal to the weak entry of v5, which is not the oldest
      4: begin
        beats.push_back(make_beat(2, 4, 0, 1'b0));
        beats.push_back(make_beat(2, 3, 0, 1'b0));
        beats.push_back(make_beat(2, 3, 0, 1'b0));
        head = 2;
        tone = on_head_tone ? 3 : 5;
      end
      // b1, copy, b2, b3: v1 own, v2 consumes the copy, then b2 late. The
      // vector waits for the drop on either tone and meets b3.
      default: begin
        beats.push_back(make_beat(2, 1, 0, 1'b0));
        beats.push_back(beats[0]);
        beats.push_back(make_beat(2, 2, 0, 1'b0));
        beats.push_back(make_beat(2, 3, 0, 1'b0));
        head = 3;
        tone = on_head_tone ? 3 : 2;
        held_expected = 1;
      end
    endcase
    beat_q = beats;
    settle_beats();

    case (kind)
      0, 1: send_expect(2, 1, 0, 1'b0, 1'b1, ST_OK, ST_OK, beats[0].data, 0);
      2: begin
        send_expect(2, 1, 0, 1'b0, 1'b1, ST_OK, ST_OK, beats[0].data, 0);
        send_expect(2, 2, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
      end
      3: begin
        send_expect(2, 3, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
        send_expect(2, 4, 0, 1'b0, 1'b1, ST_OK, ST_OK, beats[0].data, 0);
      end
      4: begin
        send_expect(2, 3, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
        send_expect(2, 4, 0, 1'b0, 1'b1, ST_OK, ST_OK, beats[0].data, 0);
        send_expect(2, 3, 0, 1'b0, 1'b1, ST_OK, ST_OK, beats[1].data, 0);
        expect_list("2.3.0W 2.4.0W");
      end
      default: begin
        send_expect(2, 1, 0, 1'b0, 1'b1, ST_OK, ST_OK, beats[0].data, 0);
        send_expect(2, 2, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
      end
    endcase

    expected = on_head_tone ? ST_OK : ST_PRIOR;
    send(2, tone, 0, 1'b1, 1'b1, ST_OK, out);
    held = skipping ? -1 : out.held;
    if (skipping) return;
    if ((out.record != expected) || (out.prior != (on_head_tone ? beats[head].data : '0))) begin
      $display("  deciding vector tone %0d: status %0d, expected %0d", tone, out.record, expected);
      fail("deciding vector's record or beat differs");
    end
    if (out.held != held_expected) begin
      $display("  deciding vector held %0d cycles, expected %0d", out.held, held_expected);
      fail("hold time differs");
    end
    drain();
  endtask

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

  // Tones 0 1 2, 1 2 0 and 2 0 1 by turns, three vectors a packet, and the
  // late list after each vector when the beats of v4 and v8 are lost
  function automatic int turned_tone(int index);
    return ((index % 3) + ((index / 3) % 3)) % 3;
  endfunction

  function automatic string turned_list(int index);
    case (index)
      4: return "1.2.0F";
      5: return "1.0.0F 1.2.0W";
      6: return "1.2.0W 1.0.0W";
      7: return "1.0.0W 1.2.0W";
      8: return "1.1.0F";
      9: return "1.0.0F 1.1.0W";
      10: return "1.1.0W 1.0.0W";
      default: return "";
    endcase
  endfunction

  initial begin
    errors = 0;
    tone_probes = 0;
    section_errors = 0;
    section_name = "";
    skipping = 1'b0;
    state_reported = 1'b0;
    model_ready_known = 1'b0;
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
    // refused for the vector it belongs to. That vector joins the late list
    // and turns the refusing vector's entry weak, and the next matching beat
    // empties the list.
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
    expect_list("1.13.0F 1.14.0W");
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
    // Repeated beat: v4 consumes the copy with PRIOR, b4 dropped, v5 and v6 own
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
    expect_list("2.4.0F");
    // One drop in the cycle after, then the fifth beat
    send_expect(2, 5, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 1);
    send_expect(2, 6, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_clean(1, drops);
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
    expect_list("1.1.0F");
    send_expect(0, 2, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, -1);
    expect_list("0.2.1F 1.1.0W");
    send_expect(1, 2, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, -1);
    expect_list("");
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
    // Copy consumed with PRIOR, beat of (1, 12) dropped, the rest own
    send_expect(1, 12, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, -1);
    expect_list("1.12.0F");
    send_expect(0, 13, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[5].data, 1);
    send_expect(1, 13, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_clean(1, drops);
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
    // Beat sent twice, settled: copy consumed with PRIOR, b12 dropped in one
    // cycle, b13 and b14 own
    // -------------------------------------------------------------------------
    section("beat sent twice");
    drops = model_drops;
    beat_q.push_back(make_beat(2, 11, 0, 1'b0));
    beat_q.push_back(beat_q[0]);
    beat_q.push_back(make_beat(2, 12, 0, 1'b0));
    beat_q.push_back(make_beat(2, 13, 0, 1'b0));
    b = beat_q;
    settle_beats();
    beat_q.push_back(make_beat(2, 14, 0, 1'b1));
    b.push_back(beat_q[0]);
    send_expect(2, 11, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(2, 12, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.12.0F");
    send_expect(2, 13, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 1);
    expect_list("");
    send_expect(2, 14, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_clean(1, drops);
    drain();

    // Equal beats for two vectors of one tag: both own, list stays empty
    section("equal beats, equal neighbouring tags");
    drops = model_drops;
    beat_q.push_back(make_beat(2, 15, 0, 1'b0));
    beat_q.push_back(beat_q[0]);
    beat_q.push_back(make_beat(2, 16, 0, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(2, 15, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(2, 15, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    expect_list("");
    send_expect(2, 16, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    expect_clean(0, drops);
    drain();

    // Copy with other data: refused by v22, consumed by v23, b22 and b23
    // dropped
    section("copy with other data");
    drops = model_drops;
    beat_q.push_back(make_beat(2, 21, 0, 1'b0));
    beat_q.push_back(make_beat(2, 21, 0, 1'b0));
    beat_q.push_back(make_beat(2, 22, 0, 1'b0));
    beat_q.push_back(make_beat(2, 23, 0, 1'b0));
    b = beat_q;
    if (b[1].data == b[0].data) fail("copy with other data has equal data");
    settle_beats();
    beat_q.push_back(make_beat(2, 24, 0, 1'b1));
    b.push_back(beat_q[0]);
    send_expect(2, 21, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(2, 22, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.22.0F");
    send_expect(2, 23, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.23.0F 2.22.0F");
    send_expect(2, 24, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[4].data, 2);
    expect_clean(2, drops);
    drain();

    // -------------------------------------------------------------------------
    // Extra beat with the tag of v4 before b3: v3 refuses it, v4 takes it
    // (v3 weak), v5 consumes b3, the oldest weak entry, with PRIOR, b4 and b5
    // dropped, v6 on own
    // -------------------------------------------------------------------------
    section("extra beat with the next vector's tag");
    drops = model_drops;
    for (int i = 0; i < 3; i++) beat_q.push_back(make_beat(0, i, 1, i == 2));
    b = beat_q;
    settle_beats();
    for (int i = 0; i < 3; i++) send_expect(0, i, 1, i == 2, 1'b1, ST_OK, ST_OK, b[i].data, 0);
    beat_q.push_back(make_beat(0, 1, 1, 1'b0));
    for (int i = 3; i < 6; i++) beat_q.push_back(make_beat(0, i % 3, 1, (i % 3) == 2));
    b = beat_q;
    settle_beats();
    for (int i = 6; i < 9; i++) beat_q.push_back(make_beat(0, i % 3, 1, (i % 3) == 2));
    b = {b, beat_q};
    send_expect(0, 1, 1, 1'b0, 1'b0, ST_OK, ST_OK, '0, 0);
    send_expect(0, 0, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.0.1F");
    send_expect(0, 1, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    expect_list("0.1.1F 0.0.1W");
    send_expect(0, 2, 1, 1'b1, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.2.1F 0.1.1F");
    // Two drops, one a cycle, before b6
    send_expect(0, 0, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 2);
    expect_list("");
    send_expect(0, 1, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 0);
    send_expect(0, 2, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_clean(2, drops);
    drain();

    // -------------------------------------------------------------------------
    // Lost beat of v3 in traffic of two tags by turns: v3 refuses b4, v4
    // takes it (v3 weak), and v5 on take their own beats, each equal to the
    // oldest weak entry, which it replaces, until a third tag empties the list
    // -------------------------------------------------------------------------
    section("lost beat, two tags by turns");
    drops = model_drops;
    b.delete();
    for (int i = 0; i < 9; i++) begin
      if (i != 3) b.push_back(make_beat(1, (i == 8) ? 32 : 30 + (i % 2), 0, i == 8));
    end
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < 8; i++) beat_q.push_back(b[i]);
    send_expect(1, 30, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(1, 31, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(1, 30, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(1, 31, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.31.0F");
    send_expect(1, 30, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("1.30.0F 1.31.0W");
    // b5 equals the weak entry of v3 and matches v5: v3 leaves, and v5
    // joins weak behind v4, now weak too
    send_expect(1, 31, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("1.31.0W 1.30.0W");
    send_expect(1, 30, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 0);
    expect_list("1.30.0W 1.31.0W");
    send_expect(1, 31, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_list("1.31.0W 1.30.0W");
    send_expect(1, 32, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[7].data, 0);
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // Drops that remove weak entries
    // -------------------------------------------------------------------------
    // Second beat for v4: dropped, it takes out v4 firm and v3 weak, so b3 is
    // refused by v5 and consumed by v6, b5 and b6 dropped
    section("drop behind a weak entry");
    drops = model_drops;
    beat_q.push_back(make_beat(1, 4, 0, 1'b0));
    beat_q.push_back(make_beat(1, 4, 0, 1'b0));
    beat_q.push_back(make_beat(1, 3, 0, 1'b0));
    beat_q.push_back(make_beat(1, 5, 0, 1'b0));
    b = beat_q;
    settle_beats();
    beat_q.push_back(make_beat(1, 6, 0, 1'b0));
    beat_q.push_back(make_beat(1, 7, 0, 1'b1));
    b = {b, beat_q};
    send_expect(1, 3, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.3.0F");
    send_expect(1, 4, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    expect_list("1.4.0F 1.3.0W");
    send_expect(1, 5, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 1);
    expect_list("1.5.0F");
    send_expect(1, 6, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.6.0F 1.5.0F");
    send_expect(1, 7, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[5].data, 2);
    expect_clean(3, drops);
    drain();

    // b3 late after b5 in two tags by turns. b5 equals the oldest weak entry
    // of v3 and is taken by v5, v6 of the same tag takes b3, so v7 refuses b6
    // and v8 consumes it, and b7 and b8 are dropped.
    section("beat of v3 after that of v5");
    drops = model_drops;
    beat_q.push_back(make_beat(1, 40, 0, 1'b0));
    beat_q.push_back(make_beat(1, 41, 0, 1'b0));
    beat_q.push_back(make_beat(1, 40, 0, 1'b0));
    beat_q.push_back(make_beat(1, 40, 0, 1'b0));
    b = beat_q;
    settle_beats();
    beat_q.push_back(make_beat(1, 41, 0, 1'b0));
    beat_q.push_back(make_beat(1, 41, 0, 1'b0));
    beat_q.push_back(make_beat(1, 41, 0, 1'b0));
    beat_q.push_back(make_beat(1, 42, 0, 1'b0));
    beat_q.push_back(make_beat(1, 43, 0, 1'b0));
    beat_q.push_back(make_beat(1, 44, 0, 1'b1));
    b = {b, beat_q};
    send_expect(1, 40, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(1, 40, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.41.0F");
    send_expect(1, 40, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("1.40.0F 1.41.0W");
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("1.41.0W 1.40.0W");
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 0);
    expect_list("");
    send_expect(1, 42, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.42.0F");
    send_expect(1, 43, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.43.0F 1.42.0F");
    // Two drops before b9
    send_expect(1, 44, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[9].data, 2);
    expect_clean(2, drops);
    drain();

    // Lost beat of v3, then v5 of the same tag expires: b5 is dropped by the
    // firm entry of v5 and removes the weak entry of v3 behind it, so b6 is
    // neither late nor suspect for v6 of the same tag
    section("drop of a firm entry, weak entry of its tag behind");
    drops = model_drops;
    beat_q.push_back(make_beat(1, 40, 0, 1'b0));
    beat_q.push_back(make_beat(1, 41, 0, 1'b0));
    beat_q.push_back(make_beat(1, 40, 0, 1'b0));
    beat_q.push_back(make_beat(1, 40, 0, 1'b0));
    b = beat_q;
    settle_beats();
    send_expect(1, 40, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(1, 40, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(1, 40, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("1.40.0F 1.41.0W");
    hold_limit = HOLD_W'(3);
    send_expect(1, 41, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 3);
    hold_limit = '0;
    expect_list("1.41.0F 1.40.0F 1.41.0W");
    beat_q.push_back(make_beat(1, 41, 0, 1'b0));
    beat_q.push_back(make_beat(1, 41, 0, 1'b1));
    b = beat_q;
    send_expect(1, 41, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 4);
    expect_clean(1, drops);
    drain();

    // -------------------------------------------------------------------------
    // Expiries pushing a weak entry out of a full list: nothing owed, so the
    // expired vectors' beats are dropped by their entries, which empties the
    // list, and the next vector of the last tag takes its own beat
    // -------------------------------------------------------------------------
    section("expiry pushing out a weak entry");
    drops = model_drops;
    beat_q.push_back(make_beat(1, 45, 0, 1'b0));
    beat_q.push_back(make_beat(1, 45, 0, 1'b0));
    beat_q.push_back(make_beat(1, 46, 0, 1'b0));
    beat_q.push_back(make_beat(1, 45, 0, 1'b0));
    b = beat_q;
    settle_beats();
    send_expect(1, 45, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(1, 46, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(1, 45, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(1, 46, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(1, 45, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("1.45.0W 1.46.0W");
    hold_limit = HOLD_W'(3);
    for (int i = 47; i < 50; i++) send_expect(1, i, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 3);
    hold_limit = '0;
    expect_list("1.49.0F 1.48.0F 1.47.0F 1.45.0W");
    if (model_owed != 0) fail("weak entry pushed out at an expiry owed in the model");
    for (int i = 47; i < 50; i++) beat_q.push_back(make_beat(1, i, 0, 1'b0));
    beat_q.push_back(make_beat(1, 49, 0, 1'b1));
    b = beat_q;
    send_expect(1, 49, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[3].data, 6);
    expect_clean(3, drops);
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

    // -------------------------------------------------------------------------
    // Equal beats either side of a reset: after reset the beat is no repeat,
    // so v39 refuses it and v40 takes it. Without the reset it repeats, so
    // v39 consumes it with PRIOR and v40 refuses the next beat, keeping the
    // firm entry of v39 until v41 consumes that beat.
    // -------------------------------------------------------------------------
    section("equal beats across a reset");
    beat_q.push_back(make_beat(0, 40, 1, 1'b0));
    b = beat_q;
    settle_beats();
    send_expect(0, 40, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    drain();
    reset_unit();
    beat_q.push_back(b[0]);
    beat_q.push_back(make_beat(0, 41, 1, 1'b1));
    b = beat_q;
    settle_beats();
    drops = model_drops;
    send_expect(0, 39, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.39.1F");
    send_expect(0, 40, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    expect_list("0.40.1F 0.39.1W");
    send_expect(0, 41, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    expect_clean(0, drops);
    drain();

    section("equal beats without a reset");
    drops = model_drops;
    beat_q.push_back(make_beat(0, 40, 1, 1'b0));
    b = beat_q;
    settle_beats();
    send_expect(0, 40, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    beat_q.push_back(b[0]);
    beat_q.push_back(make_beat(0, 41, 1, 1'b0));
    beat_q.push_back(make_beat(0, 42, 1, 1'b1));
    b = beat_q;
    settle_beats();
    send_expect(0, 39, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.39.1F");
    send_expect(0, 40, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.40.1F 0.39.1F");
    send_expect(0, 41, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    expect_list("0.41.1F 0.40.1W");
    send_expect(0, 42, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // After a refused beat that the next vector consumes as its own, the weak
    // entries are the beats that the reading of a beat for no vector still
    // expects. Each sequence fails on a list that keeps, marks or compares its
    // entries otherwise.
    // -------------------------------------------------------------------------
    // Lost beat of v3, two tags by turns: v5 takes b5, equal to the oldest
    // weak entry, as its own, so v3 leaves and v5 joins weak. b6 for v6 of
    // the tag of v5 is then neither late nor suspect and empties the list.
    section("oldest weak entry replaced, then its tag again");
    drops = model_drops;
    b.delete();
    b.push_back(make_beat(0, 20, 1, 1'b0));
    b.push_back(make_beat(0, 21, 1, 1'b0));
    b.push_back(make_beat(0, 20, 1, 1'b0));
    b.push_back(make_beat(0, 20, 1, 1'b0));
    b.push_back(make_beat(0, 21, 1, 1'b0));
    b.push_back(make_beat(0, 21, 1, 1'b0));
    b.push_back(make_beat(0, 22, 1, 1'b1));
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    send_expect(0, 20, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(0, 21, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(0, 20, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(0, 21, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.21.1F");
    send_expect(0, 20, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("0.20.1F 0.21.1W");
    send_expect(0, 21, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("0.21.1W 0.20.1W");
    send_expect(0, 21, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 0);
    expect_list("");
    send_expect(0, 22, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_clean(0, drops);
    drain();

    // Extra beat X with the tag of v4 before b3, two tags by turns until v6:
    // v3 refuses X, v4 takes it, v5 takes b3, the oldest weak entry, and v6
    // of a third tag consumes b4, the oldest weak entry again, with PRIOR.
    // v4 leaves, v5 turns firm, and b5 and b6 are dropped as late.
    section("oldest weak entry consumed by another tag");
    drops = model_drops;
    b.delete();
    b.push_back(make_beat(0, 24, 1, 1'b0));
    b.push_back(make_beat(0, 25, 1, 1'b0));
    b.push_back(make_beat(0, 24, 1, 1'b0));
    b.push_back(make_beat(0, 24, 1, 1'b0));
    b.push_back(make_beat(0, 25, 1, 1'b0));
    b.push_back(make_beat(0, 24, 1, 1'b0));
    b.push_back(make_beat(0, 25, 1, 1'b0));
    b.push_back(make_beat(0, 26, 1, 1'b0));
    b.push_back(make_beat(0, 27, 1, 1'b1));
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    send_expect(0, 24, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(0, 25, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(0, 24, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(0, 25, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.25.1F");
    send_expect(0, 24, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("0.24.1F 0.25.1W");
    send_expect(0, 25, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("0.25.1W 0.24.1W");
    send_expect(0, 26, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.26.1F 0.25.1F");
    // Two drops before b7
    send_expect(0, 27, 1, 1'b1, 1'b1, ST_OK, ST_OK, b[8].data, 2);
    expect_clean(2, drops);
    drain();

    // Lost beats of v3 and v5, the beat of v3 sent after b6: v5 refuses b6
    // while the list holds v4 firm and v3 weak, and keeps only v4. v6
    // consumes b6 and keeps only v5, weak. b3 then equals no entry, so v7
    // refuses it, keeping v6, and v8 consumes it. b7 and b8 are dropped, the
    // first taking v6 out with v7.
    section("refusal of a list with firm and weak entries");
    drops = model_drops;
    b.delete();
    b.push_back(make_beat(1, 10, 0, 1'b0));
    b.push_back(make_beat(1, 11, 0, 1'b0));
    b.push_back(make_beat(1, 12, 0, 1'b0));
    b.push_back(make_beat(1, 14, 0, 1'b0));
    b.push_back(make_beat(1, 16, 0, 1'b0));
    b.push_back(make_beat(1, 13, 0, 1'b0));
    b.push_back(make_beat(1, 17, 0, 1'b0));
    b.push_back(make_beat(1, 18, 0, 1'b0));
    b.push_back(make_beat(1, 19, 0, 1'b1));
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    send_expect(1, 10, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(1, 11, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(1, 12, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(1, 13, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.13.0F");
    send_expect(1, 14, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    expect_list("1.14.0F 1.13.0W");
    send_expect(1, 15, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.15.0F 1.14.0F");
    send_expect(1, 16, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("1.16.0F 1.15.0W");
    send_expect(1, 17, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.17.0F 1.16.0F");
    send_expect(1, 18, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("1.18.0F 1.17.0F 1.16.0F");
    // Two drops before b9
    send_expect(1, 19, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[8].data, 2);
    expect_clean(2, drops);
    drain();

    // Two beats in a row for vectors with PRIOR clear, on tags of no nearby
    // vector, before b10. v10 refuses the first and v11 consumes it, v12
    // refuses the second and keeps the firm entries of v10 and v11, and v13
    // consumes it. b10 to b13 are dropped as late, one a cycle, and every
    // later vector takes its own beat.
    section("two beats for PRIOR-clear vectors in a row");
    drops = model_drops;
    b.delete();
    for (int i = 0; i < 20; i++) begin
      if (i == 10) begin
        b.push_back(make_beat(0, 40, 1, 1'b0));
        b.push_back(make_beat(0, 41, 1, 1'b0));
      end
      b.push_back(make_beat(0, i, 1, i == 19));
    end
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    for (int i = 0; i < 10; i++) begin
      send_expect(0, i, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[i].data, 0);
    end
    send_expect(0, 40, 1, 1'b0, 1'b0, ST_OK, ST_OK, '0, 0);
    send_expect(0, 41, 1, 1'b0, 1'b0, ST_OK, ST_OK, '0, 0);
    expect_list("");
    send_expect(0, 10, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.10.1F");
    send_expect(0, 11, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.11.1F 0.10.1F");
    send_expect(0, 12, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.12.1F 0.11.1F 0.10.1F");
    send_expect(0, 13, 1, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("0.13.1F 0.12.1F 0.11.1F 0.10.1F");
    // Four drops before b14
    send_expect(0, 14, 1, 1'b0, 1'b1, ST_OK, ST_OK, b[16].data, 4);
    expect_list("");
    for (int i = 15; i < 20; i++) begin
      send_expect(0, i, 1, i == 19, 1'b1, ST_OK, ST_OK, b[i+2].data, 0);
    end
    expect_clean(4, drops);
    drain();

    // v20 expires without a beat, and the prior source resumes with a beat
    // for a vector with PRIOR clear, on a tag of no nearby vector, ahead of
    // b20. v21 refuses it and keeps the firm entry of v20, v22 consumes it,
    // and b20 to b22 are dropped as late.
    section("refusal of a list holding an expired vector");
    drops = model_drops;
    hold_limit = HOLD_W'(3);
    send_expect(2, 20, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 3);
    hold_limit = '0;
    expect_list("2.20.0F");
    b.delete();
    b.push_back(make_beat(2, 29, 0, 1'b0));
    for (int i = 20; i < 26; i++) b.push_back(make_beat(2, i, 0, i == 25));
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    send_expect(2, 29, 0, 1'b0, 1'b0, ST_OK, ST_OK, '0, 0);
    send_expect(2, 21, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.21.0F 2.20.0F");
    send_expect(2, 22, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.22.0F 2.21.0F 2.20.0F");
    // Three drops before b23
    send_expect(2, 23, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 3);
    expect_list("");
    send_expect(2, 24, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 0);
    send_expect(2, 25, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_clean(3, drops);
    drain();

    // Lost beat of v3, two tags by turns, b5 sent twice: v6 consumes the copy
    // with PRIOR, which removes the weak entries of v5 and v4, and b6 is
    // dropped by the firm entry of v6
    section("repeat consumed by another tag, weak entries removed");
    drops = model_drops;
    b.delete();
    b.push_back(make_beat(2, 5, 0, 1'b0));
    b.push_back(make_beat(2, 6, 0, 1'b0));
    b.push_back(make_beat(2, 5, 0, 1'b0));
    b.push_back(make_beat(2, 5, 0, 1'b0));
    b.push_back(make_beat(2, 6, 0, 1'b0));
    b.push_back(b[4]);
    b.push_back(make_beat(2, 5, 0, 1'b0));
    b.push_back(make_beat(2, 6, 0, 1'b0));
    b.push_back(make_beat(2, 7, 0, 1'b1));
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    send_expect(2, 5, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(2, 6, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(2, 5, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(2, 6, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(2, 5, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    send_expect(2, 6, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("2.6.0W 2.5.0W");
    send_expect(2, 5, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.5.0F");
    // One drop before b7
    send_expect(2, 6, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[7].data, 1);
    expect_list("");
    send_expect(2, 7, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[8].data, 0);
    expect_clean(1, drops);
    drain();

    // Lost beats of v3 and v6, two tags by turns until v6: b7 at v6 equals
    // the weak entry of v5, not the oldest, so it is not suspect. v6 refuses
    // it and v7 takes it.
    section("head equal to a newer weak entry");
    drops = model_drops;
    b.delete();
    b.push_back(make_beat(2, 10, 0, 1'b0));
    b.push_back(make_beat(2, 11, 0, 1'b0));
    b.push_back(make_beat(2, 10, 0, 1'b0));
    b.push_back(make_beat(2, 10, 0, 1'b0));
    b.push_back(make_beat(2, 11, 0, 1'b0));
    b.push_back(make_beat(2, 11, 0, 1'b0));
    b.push_back(make_beat(2, 13, 0, 1'b1));
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    send_expect(2, 10, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[0].data, 0);
    send_expect(2, 11, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[1].data, 0);
    send_expect(2, 10, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[2].data, 0);
    send_expect(2, 11, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    send_expect(2, 10, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[3].data, 0);
    send_expect(2, 11, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[4].data, 0);
    expect_list("2.11.0W 2.10.0W");
    send_expect(2, 12, 0, 1'b0, 1'b1, ST_OK, ST_PRIOR, '0, 0);
    expect_list("2.12.0F");
    send_expect(2, 11, 0, 1'b0, 1'b1, ST_OK, ST_OK, b[5].data, 0);
    expect_list("2.11.0F 2.12.0W");
    send_expect(2, 13, 0, 1'b1, 1'b1, ST_OK, ST_OK, b[6].data, 0);
    expect_clean(0, drops);
    drain();

    // Lost beats of v4 and v8 in packets of three tones in turned orders:
    // only v4 and v8 get PRIOR records. v6 and v7 take beats equal to the
    // oldest weak entry, and b9 at v8 equals only the weak entry of v7.
    section("lost beats of v4 and v8, three tones in turned orders");
    drops = model_drops;
    b.delete();
    for (int i = 0; i < 27; i++) begin
      if ((i != 4) && (i != 8)) b.push_back(make_beat(1, turned_tone(i), 0, (i % 3) == 2));
    end
    for (int i = 0; i < 4; i++) beat_q.push_back(b[i]);
    settle_beats();
    for (int i = 4; i < b.size(); i++) beat_q.push_back(b[i]);
    count = 0;
    for (int i = 0; i < 27; i++) begin
      if ((i == 4) || (i == 8)) begin
        send_expect(1, turned_tone(i), 0, (i % 3) == 2, 1'b1, ST_OK, ST_PRIOR, '0, 0);
      end else begin
        send_expect(1, turned_tone(i), 0, (i % 3) == 2, 1'b1, ST_OK, ST_OK, b[count].data, 0);
        count++;
      end
      expect_list(turned_list(i));
    end
    expect_clean(0, drops);
    drain();

    // -------------------------------------------------------------------------
    // Each decision twice, the deciding vector on the head beat's tone and on
    // another: admitted in the same cycle
    // -------------------------------------------------------------------------
    for (int kind = 0; kind < DECISIONS; kind++) begin
      int held_match;
      int held_other;
      section($sformatf("decision %s, tone of the head beat", decision_name(kind)));
      decision_run(kind, 1'b1, held_match);
      section($sformatf("decision %s, other tone", decision_name(kind)));
      decision_run(kind, 1'b0, held_other);
      if ((held_match >= 0) && (held_other >= 0) && (held_match != held_other)) begin
        $display("  held %0d cycles on the head beat's tone, %0d on another", held_match,
                 held_other);
        fail("admission at a decision depends on the tone");
      end
    end

    repeat (10) @(negedge clk);
    if (errors != section_errors) failed_sections.push_back(section_name);
    foreach (failed_sections[i]) $display("tb_vinprior: failed sequence: %s", failed_sections[i]);
    if ((errors != 0) || (records == 0) || (slots_checked == 0) || (tone_probes == 0)) begin
      $error("tb_vinprior: FAIL, %0d errors, %0d records", errors, records);
    end else begin
      $display("tb_vinprior: PASS, %0d records, %0d slots, %0d beats, %0d dropped, %0d tone probes",
               records, slots_checked, beats_accepted, model_drops, tone_probes);
    end
    $finish;
  end

endmodule
