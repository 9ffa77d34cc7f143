// =============================================================================
// tb_llr.sv : LLR unit testbench against the model vectors
// =============================================================================

module tb_llr;
  import dmd_pkg::*;

  localparam int MAX_VECTORS = 100000;

  typedef struct {
    int        cycle;
    vtag_t     tag;
    rec_data_t data;
    int        sat_count;
    int        clip_count;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  slot_meta_t               in_meta;
  lattice_t                 in_lat;
  surv_t      [    PAR-1:0] in_surv;
  zfpen_t     [    PAR-1:0] in_pen;
  ped_t       [    PAR-1:0] in_prior;
  apri_pos_t  [NSS_MAX-1:0] in_pair;
  logic                     out_valid;
  llr_rec_t                 out_rec;

  dmd_llr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_llr_meta (in_meta),
      .stage_llr_lat  (in_lat),
      .stage_llr_surv (in_surv),
      .stage_llr_pen  (in_pen),
      .stage_llr_prior(in_prior),
      .stage_llr_pair (in_pair),
      .llr_out_valid  (out_valid),
      .llr_out_rec    (out_rec)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Vector file
  // ---------------------------------------------------------------------------
  int fd;

  function automatic int next_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "tb_llr: vector file ended early");
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and monitor share one negative-edge cycle count
  // ---------------------------------------------------------------------------
  int      cycle;
  expect_t expect_q[$];
  int      checked;
  int      errors;

  always @(posedge clk) cycle <= cycle + 1;

  // The lattice fields lead their slot by a cycle, so every other input is
  // driven a cycle late, and the prior sums trail the survivors of their slot
  // by LAT_PRIOR cycles more
  slot_meta_t                 drive_meta;
  surv_t      [    PAR-1:0]   drive_surv;
  zfpen_t     [    PAR-1:0]   drive_pen;
  apri_pos_t  [NSS_MAX-1:0]   drive_pair;
  ped_t       [    PAR-1:0]   drive_prior;
  ped_t       [    PAR-1:0]   prior_line  [LAT_PRIOR+1];

  always @(posedge clk) begin
    in_meta <= drive_meta;
    in_surv <= drive_surv;
    in_pen  <= drive_pen;
    in_pair <= drive_pair;
    prior_line[0] <= drive_prior;
    for (int d = 1; d <= LAT_PRIOR; d++) prior_line[d] <= prior_line[d-1];
  end

  assign in_prior = prior_line[LAT_PRIOR];

  // Between vectors every input but the valid carries noise
  task automatic drive_idle();
    drive_meta = slot_meta_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    drive_meta.valid = 1'b0;
    in_lat = lattice_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    for (int c = 0; c < PAR; c++) begin
      drive_surv[c] = surv_t'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a = 0; a < 2; a++) begin
          for (int j = 0; j < BITS_MAX; j++) drive_pen[c][p][a][j] = band_t'($urandom());
        end
      end
      drive_prior[c] = ped_t'($urandom());
    end
    for (int p = 0; p < NSS_MAX; p++)
      drive_pair[p] = apri_pos_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
  endtask

  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      if (expect_q.size() == 0) begin
        $error("tb_llr: record with nothing expected");
        errors++;
      end else begin
        expect_t expected;
        expected = expect_q.pop_front();
        if (cycle != expected.cycle) begin
          $error("tb_llr: record %0d at cycle %0d, expected cycle %0d", checked, cycle,
                 expected.cycle);
          errors++;
        end
        if ((out_rec.tag != expected.tag) || (out_rec.data != expected.data) ||
            (int'(out_rec.sat_count) != expected.sat_count) ||
            (int'(out_rec.clip_count) != expected.clip_count)) begin
          $error("tb_llr: record %0d differs: status %0d sat %0d/%0d clip %0d/%0d", checked,
                 expected.tag.status, out_rec.sat_count, expected.sat_count, out_rec.clip_count,
                 expected.clip_count);
          for (int s = 0; s < NSS_MAX; s++) begin
            for (int k = 0; k < LABEL_BITS; k++) begin
              if ((out_rec.data.llr[s][k] != expected.data.llr[s][k]) ||
                  (out_rec.data.hard[s][k] != expected.data.hard[s][k])) begin
                $display("  stream %0d bit %0d: llr %0d hard %0d, expected llr %0d hard %0d", s, k,
                         $signed(out_rec.data.llr[s][k]), out_rec.data.hard[s][k],
                         $signed(expected.data.llr[s][k]), expected.data.hard[s][k]);
              end
            end
          end
          errors++;
        end
        checked++;
      end
    end
  end

  task automatic drive_vector(int index);
    slot_meta_t                     meta;
    lattice_t                       lat;
    surv_t      [SLOTS_MAX*PAR-1:0] surv;
    zfpen_t     [SLOTS_MAX*PAR-1:0] pen;
    ped_t       [SLOTS_MAX*PAR-1:0] prior;
    apri_pos_t  [      NSS_MAX-1:0] pair;
    expect_t                        expected;
    int                             slots;

    meta = '0;
    lat = lattice_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    meta.valid = 1'b1;
    meta.tag.ctx = CTX_W'($urandom());
    meta.tag.tone = TONE_W'(index);
    meta.tag.gen = GEN_W'($urandom());
    meta.tag.last = 1'($urandom());
    meta.tag.status = rec_status_e'(next_int());
    meta.two_slot = 1'(next_int());
    meta.dmode.nss = NSS_W'(next_int());
    meta.dmode.m = M_W'(next_int());
    meta.dmode.k = K_W'(next_int());
    meta.dmode.ped_shift = SH_W'($urandom());
    meta.lmode.llr_factor = FACTOR_W'(next_int());
    meta.lmode.clip = CLIP_W'(next_int());
    meta.lmode.ext = 1'(next_int());
    for (int k = 0; k < LABEL_BITS; k++) meta.lmode.label_map[k] = MAP_W'(next_int());
    for (int k = 0; k < LABEL_BITS; k++) meta.lmode.label_inv[k] = 1'(next_int());
    for (int p = 0; p < NSS_MAX; p++) lat.perm[p] = 2'(next_int());
    for (int p = 0; p < NSS_MAX; p++) lat.mods[p] = MOD_W'(next_int());

    // candidate records: father terms carry noise the unit must ignore
    for (int c = 0; c < 2 * PAR; c++) begin
      surv_t  one;
      zfpen_t one_pen;
      ped_t   one_prior;
      one = '0;
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a = 0; a < 2; a++) one.c[p][a] = cterm_t'($urandom());
      end
      one.valid = 1'(next_int());
      one.ped   = ped_t'(next_int());
      one_prior = ped_t'(next_int());
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a = 0; a < 2; a++) one.sym[p][a] = level_t'(next_int());
      end
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int a = 0; a < 2; a++) begin
          for (int j = 0; j < BITS_MAX; j++) one_pen[p][a][j] = band_t'(next_int());
        end
      end
      if (c < SLOTS_MAX * PAR) begin
        surv[c]  = one;
        pen[c]   = one_pen;
        prior[c] = one_prior;
      end
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          pair[p][a][j].cost = PCOST_W'(next_int());
          pair[p][a][j].h    = 1'(next_int());
        end
      end
    end

    expected.tag  = meta.tag;
    expected.data = '0;
    for (int s = 0; s < NSS_MAX; s++) begin
      for (int k = 0; k < LABEL_BITS; k++) expected.data.llr[s][k] = LLR_W'(next_int());
    end
    for (int s = 0; s < NSS_MAX; s++) begin
      for (int k = 0; k < LABEL_BITS; k++) expected.data.hard[s][k] = 1'(next_int());
    end
    expected.sat_count = next_int();
    expected.clip_count = next_int();
    expected.cycle = cycle + 1 + LAT_LLR;
    expect_q.push_back(expected);

    slots = meta.two_slot ? 2 : 1;
    for (int s = 0; s < slots; s++) begin
      meta.second = 1'(s);
      drive_meta = meta;
      in_lat = lat;
      drive_pair = pair;
      for (int c = 0; c < PAR; c++) begin
        drive_surv[c]     = surv[s*PAR+c];
        drive_pen[c]      = pen[s*PAR+c];
        drive_prior[c] = prior[s*PAR+c];
      end
      @(negedge clk);
    end
    drive_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int    count;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_llr: +vectors=<file> is required");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_llr: cannot open %s", path);
    end
    cycle   = 0;
    checked = 0;
    errors  = 0;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    count = 0;
    while (!$feof(
        fd
    ) && (count < MAX_VECTORS)) begin
      int peek;
      peek = $fgetc(fd);
      if (peek < 0) break;
      if (peek == "\n") continue;
      void'($ungetc(peek, fd));
      drive_vector(count);
      count++;
      // gaps of zero to two idle slots
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    repeat (LAT_LLR + 4) @(negedge clk);

    if (expect_q.size() != 0) begin
      $error("tb_llr: %0d records missing", expect_q.size());
      errors++;
    end
    if ((errors != 0) || (checked == 0)) begin
      $error("tb_llr: FAIL, %0d errors in %0d records", errors, checked);
    end else begin
      $display("tb_llr: PASS, %0d records", checked);
    end
    $finish;
  end

endmodule
