// =============================================================================
// tb_apri.sv : a priori unit testbench against the reference pairs
// =============================================================================

module tb_apri;
  import dmd_pkg::*;

  typedef struct {
    int                      cycle;
    int                      index;
    logic                    second;
    apri_pos_t [NSS_MAX-1:0] pos;
  } expect_t;

  typedef logic [NSS_MAX-1:0][LABEL_BITS-1:0][LLR_W-1:0] prior_beat_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  slot_meta_t                    in_meta;
  entry_t                        in_entry;
  logic       [PRIOR_DATA_W-1:0] in_prior;
  logic       [      GAIN_W-1:0] in_gain;
  apri_pos_t  [     NSS_MAX-1:0] out_pos;

  dmd_apri u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .vin_apri_meta (in_meta),
      .vin_apri_entry(in_entry),
      .vin_apri_prior(in_prior),
      .vin_apri_gain (in_gain),
      .apri_out_pos  (out_pos)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int fd;

  function automatic int next_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "tb_apri: vector file ended early");
    end
    return value;
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor: every slot's pairs in the cycle of the rotation's output
  // ---------------------------------------------------------------------------
  int      cycle;
  expect_t expect_q[$];
  int      checked;
  int      errors;
  int      nonzero;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n && (expect_q.size() != 0)) begin
      if (expect_q[0].cycle < cycle) begin
        $error("tb_apri: slot of vector %0d never checked", expect_q[0].index);
        errors++;
        void'(expect_q.pop_front());
      end else if (expect_q[0].cycle == cycle) begin
        expect_t expected;
        expected = expect_q.pop_front();
        if (out_pos != expected.pos) begin
          $error("tb_apri: vector %0d (second slot %0d) differs in cycle %0d", expected.index,
                 expected.second, cycle);
          for (int p = 0; p < NSS_MAX; p++) begin
            for (int a = 0; a < 2; a++) begin
              for (int j = 0; j < BITS_MAX; j++) begin
                if (out_pos[p][a][j] != expected.pos[p][a][j]) begin
                  $display("  position %0d axis %0d bit %0d: h %0d P %0d, expected h %0d P %0d", p,
                           a, j, out_pos[p][a][j].h, out_pos[p][a][j].cost,
                           expected.pos[p][a][j].h, expected.pos[p][a][j].cost);
                end
              end
            end
          end
          errors++;
        end
        if (expected.pos != '0) nonzero++;
        checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive_junk(logic valid, logic two_slot, logic second);
    in_meta = slot_meta_t'({8{random_word()}});
    in_entry = entry_t'({((ENTRY_W + 31) / 32) {random_word()}});
    in_prior = PRIOR_DATA_W'({((PRIOR_DATA_W + 31) / 32) {random_word()}});
    in_gain = GAIN_W'(random_word());
    in_meta.valid = valid;
    in_meta.two_slot = two_slot;
    in_meta.second = second;
  endtask

  task automatic drive_vector(int index);
    slot_meta_t               meta;
    entry_t                   entry;
    prior_beat_t              beat;
    logic        [GAIN_W-1:0] gain;
    expect_t                  expected;
    logic                     two_slot;
    logic                     second_junk;

    meta = slot_meta_t'({8{random_word()}});
    entry = entry_t'({((ENTRY_W + 31) / 32) {random_word()}});
    meta.valid = 1'b1;
    meta.second = 1'b0;
    meta.tag.status = rec_status_e'(next_int());
    two_slot = next_int() != 0;
    two_slot = two_slot && (K_MAX > 8);
    second_junk = next_int() != 0;
    meta.two_slot = two_slot;
    meta.dmode.nss = NSS_W'(next_int());
    gain = GAIN_W'(next_int());
    for (int p = 0; p < NSS_MAX; p++) entry.lat.perm[p] = 2'(next_int());
    for (int p = 0; p < NSS_MAX; p++) entry.lat.mods[p] = MOD_W'(next_int());
    for (int k = 0; k < LABEL_BITS; k++) meta.lmode.label_map[k] = MAP_W'(next_int());
    for (int k = 0; k < LABEL_BITS; k++) meta.lmode.label_inv[k] = 1'(next_int());
    for (int s = 0; s < NSS_MAX; s++) begin
      for (int k = 0; k < LABEL_BITS; k++) beat[s][k] = LLR_W'(next_int());
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          expected.pos[p][a][j].h = 1'(next_int());
          expected.pos[p][a][j].cost = PCOST_W'(next_int());
        end
      end
    end
    expected.index = index;

    // The second slot repeats the first, or carries other data on every
    // input: the vector's pairs are due in both
    for (int s = 0; s < (two_slot ? 2 : 1); s++) begin
      expected.second = 1'(s);
      expected.cycle  = cycle + LAT_ROT;
      expect_q.push_back(expected);
      if (s == 1 && second_junk) begin
        drive_junk(1'b1, 1'b1, 1'b1);
      end else begin
        in_meta = meta;
        in_meta.second = 1'(s);
        in_entry = entry;
        in_prior = PRIOR_DATA_W'(beat);
        in_gain = gain;
      end
      @(negedge clk);
    end
    drive_junk(1'b0, 1'b0, 1'b0);
  endtask

  initial begin
    string path;
    int    count;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_apri: +vectors=<file> is required");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_apri: cannot open %s", path);
    end
    cycle   = 0;
    checked = 0;
    errors  = 0;
    nonzero = 0;
    drive_junk(1'b0, 1'b0, 1'b0);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Mostly back to back, so pairs a cycle early or late meet a neighbour's
    count = 0;
    while (!$feof(
        fd
    )) begin
      int peek;
      peek = $fgetc(fd);
      if (peek < 0) break;
      if (peek == "\n") continue;
      void'($ungetc(peek, fd));
      drive_vector(count);
      count++;
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    repeat (LAT_ROT + 4) @(negedge clk);

    if (expect_q.size() != 0) begin
      $error("tb_apri: %0d slots missing", expect_q.size());
      errors++;
    end
    if ((errors != 0) || (checked == 0) || (nonzero == 0)) begin
      $error("tb_apri: FAIL, %0d errors in %0d slots (%0d with priors)", errors, checked, nonzero);
    end else begin
      $display("tb_apri: PASS, %0d slots (%0d with priors)", checked, nonzero);
    end
    $finish;
  end

endmodule
