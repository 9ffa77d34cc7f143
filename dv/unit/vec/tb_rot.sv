// =============================================================================
// tb_rot.sv : rotation unit testbench against the model vectors
// =============================================================================

module tb_rot;
  import dmd_pkg::*;

  typedef struct {
    int                        cycle;
    slot_meta_t                meta;
    lattice_t                  lat;
    cterm_t [NSS_MAX-1:0][1:0] c;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  slot_meta_t               in_meta;
  cpx16_t     [NRX_MAX-1:0] in_y;
  entry_t                   in_entry;
  slot_meta_t               out_meta;
  lattice_t                 out_lat;
  surv_t      [    PAR-1:0] out_surv;

  dmd_rot u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .vin_rot_meta  (in_meta),
      .vin_rot_load  ({ROT_LOADS{in_meta.valid}}),
      .vin_rot_y     (in_y),
      .vin_rot_entry (in_entry),
      .rot_stage_meta(out_meta),
      .rot_stage_lat (out_lat),
      .rot_stage_surv(out_surv)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int fd;

  function automatic int next_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "tb_rot: vector file ended early");
    end
    return value;
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom();
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  int      cycle;
  expect_t expect_q[$];
  int      checked;
  int      errors;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n && out_meta.valid) begin
      if (expect_q.size() == 0) begin
        $error("tb_rot: slot with nothing expected");
        errors++;
      end else begin
        expect_t expected;
        logic    bad;
        expected = expect_q.pop_front();
        bad = (cycle != expected.cycle) || (out_meta != expected.meta) || (out_lat != expected.lat);
        for (int s = 0; s < PAR; s++) begin
          if ((s == 0) && !expected.meta.second) begin
            bad |= !out_surv[s].valid || (out_surv[s].ped != '0) ||
                (out_surv[s].sym != '0) || (out_surv[s].c != expected.c);
          end else begin
            bad |= out_surv[s].valid;
          end
        end
        if (bad) begin
          $error("tb_rot: slot %0d differs (cycle %0d, expected %0d, second %0d)", checked, cycle,
                 expected.cycle, expected.meta.second);
          for (int p = 0; p < NSS_MAX; p++) begin
            $display("  position %0d: c %0d %0d, expected %0d %0d", p, out_surv[0].c[p][0],
                     out_surv[0].c[p][1], expected.c[p][0], expected.c[p][1]);
          end
          errors++;
        end
        checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive_vector(int index);
    slot_meta_t               meta;
    entry_t                   entry;
    cpx16_t     [NRX_MAX-1:0] y;
    expect_t                  expected;
    int                       slots;

    meta = slot_meta_t'({8{random_word()}});
    entry = entry_t'({((ENTRY_W + 31) / 32) {random_word()}});
    meta.valid = 1'b1;
    meta.second = 1'b0;
    meta.two_slot = (K_MAX > 8) && (index % 3 == 1);
    for (int r = 0; r < NRX_MAX; r++) begin
      y[r].re = H_W'(next_int());
      y[r].im = H_W'(next_int());
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int r = 0; r < NRX_MAX; r++) begin
        entry.qh[p][r].re = Q_W'(next_int());
        entry.qh[p][r].im = Q_W'(next_int());
      end
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      expected.c[p][0] = cterm_t'(next_int());
      expected.c[p][1] = cterm_t'(next_int());
    end
    expected.lat = entry.lat;

    slots = meta.two_slot ? 2 : 1;
    for (int s = 0; s < slots; s++) begin
      expected.meta = meta;
      expected.meta.second = 1'(s);
      expected.cycle = cycle + LAT_ROT;
      expect_q.push_back(expected);
      in_meta = expected.meta;
      in_y = y;
      in_entry = entry;
      @(negedge clk);
    end
    in_meta = '0;
    for (int r = 0; r < NRX_MAX; r++) begin
      in_y[r] = cpx16_t'(random_word());
    end
  endtask

  initial begin
    string path;
    int    count;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_rot: +vectors=<file> is required");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_rot: cannot open %s", path);
    end
    cycle    = 0;
    checked  = 0;
    errors   = 0;
    in_meta  = '0;
    in_y     = '0;
    in_entry = '0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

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
      repeat ($urandom_range(0, 1)) @(negedge clk);
    end
    repeat (LAT_ROT + 4) @(negedge clk);

    if (expect_q.size() != 0) begin
      $error("tb_rot: %0d slots missing", expect_q.size());
      errors++;
    end
    if ((errors != 0) || (checked == 0)) begin
      $error("tb_rot: FAIL, %0d errors in %0d slots", errors, checked);
    end else begin
      $display("tb_rot: PASS, %0d slots", checked);
    end
    $finish;
  end

endmodule
