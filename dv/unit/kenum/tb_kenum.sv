// =============================================================================
// tb_kenum.sv : parent-axis enumeration unit testbench
// =============================================================================

module tb_kenum;
  import dmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int LANES = (K_MAX > BITS_MAX + 1) ? K_MAX : BITS_MAX + 1;
  localparam int NSTEP = 17;
  localparam int STEP_W = RD_W + 5;
  localparam int CASES_MAX = 20000;
  localparam int LEAD = 1;
  localparam int DEPTH = LEAD + 7;
  localparam int RANK_W = $clog2(LANES);

  typedef struct {
    int r;
    int c;
    int bits;
    int shift;
    int zf;
    int k;
    int ped;
    int valid;
    int bypass;
    int key[LANES];
    int pen[BITS_MAX];
    int level[LANES];
    int ok[LANES];
  } case_t;

  case_t cases[CASES_MAX];
  int    case_count;

  logic  clk;
  int    cycle;
  int    errors;
  int    checked;

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  task automatic read_cases(input string name);
    int    fd;
    string tag;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    case_count = 0;
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag != "C") $fatal(1, "unexpected record %s", tag);
      if (case_count >= CASES_MAX) $fatal(1, "too many cases");
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d",
              cases[case_count].r,
              cases[case_count].c,
              cases[case_count].bits,
              cases[case_count].shift,
              cases[case_count].zf,
              cases[case_count].k,
              cases[case_count].ped,
              cases[case_count].valid,
              cases[case_count].bypass
          ) != 9)
        $fatal(1, "short case line");
      if ($fscanf(fd, "%s", tag) != 1 || tag != "X") $fatal(1, "missing expected line");
      for (int i = 0; i < LANES; i++) void'($fscanf(fd, "%d", cases[case_count].key[i]));
      for (int j = 0; j < BITS_MAX; j++) void'($fscanf(fd, "%d", cases[case_count].pen[j]));
      for (int i = 0; i < LANES; i++) void'($fscanf(fd, "%d", cases[case_count].level[i]));
      if ($fscanf(fd, "%d", cases[case_count].ok[0]) != 1) $fatal(1, "short expected line");
      for (int i = 1; i < LANES; i++) void'($fscanf(fd, "%d", cases[case_count].ok[i]));
      case_count++;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic       [    RD_W-1:0]                        kmult_r;
  logic       [         0:0][      6:0][ ODD_W-1:0] thr;
  odd_table_t [         0:0]                        mult;
  logic       [         0:0][NSTEP-1:0][STEP_W-1:0] step;

  logic       [     C_W-1:0]                        enum_c;
  logic       [         2:0]                        enum_bits;
  logic       [    SH_W-1:0]                        enum_shift;
  logic                                             enum_zf;
  logic                                             enum_valid;
  logic       [     K_W-1:0]                        enum_k;
  logic       [   PED_W-1:0]                        enum_ped;
  logic                                             enum_bypass;
  logic       [   LANES-1:0][KEY_W-1:0]             out_key;
  band_t      [BITS_MAX-1:0]                        out_pen;
  logic       [         6:0]                        out_slice;
  logic       [   LANES-1:0][LVL_W-1:0]             out_level;

  dmd_kmult u_kmult (
      .clk          (clk),
      .kmult_in_r   (kmult_r),
      .kmult_e0_thr (thr),
      .kmult_e1_mult(mult),
      .kmult_e2_step(step)
  );

  dmd_kenum u_kenum (
      .clk           (clk),
      .enum_e0_c     (enum_c),
      .enum_e0_bits  (enum_bits),
      .enum_e0_shift (enum_shift),
      .enum_e0_zf    (enum_zf),
      .enum_e0_thr   (thr[0]),
      .enum_e1_mult  (mult[0]),
      .enum_e2_step  (step[0]),
      .enum_e5_valid (enum_valid),
      .enum_e5_k     (enum_k),
      .enum_e5_ped   (enum_ped),
      .enum_e5_bypass(enum_bypass),
      .enum_e5_pair  ('0),
      .enum_e6_agree ('0),
      .enum_e6_differ('0),
      .enum_out_key  (out_key),
      .enum_out_pen  (out_pen),
      .enum_out_slice(out_slice)
  );

  // Bits of the case now leaving, for the level check
  logic [2:0] out_bits;

  for (genvar i = 0; i < LANES; i++) begin : g_level
    dmd_klevel #(
        .RANK_W(RANK_W)
    ) u_klevel (
        .klevel_in_bits  (out_bits),
        .klevel_in_slice (out_slice),
        .klevel_in_rank  (RANK_W'(i)),
        .klevel_out_level(out_level[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus, each case entering one cycle after the last
  // ---------------------------------------------------------------------------
  function automatic bit in_range(input int index);
    return index >= 0 && index < case_count;
  endfunction

  always_comb begin
    int at;
    kmult_r     = '0;
    enum_c      = '0;
    enum_bits   = 3'd1;
    enum_shift  = '0;
    enum_zf     = 1'b0;
    enum_valid  = 1'b0;
    enum_k      = '0;
    enum_ped    = '0;
    enum_bypass = 1'b0;
    out_bits    = 3'd1;
    at          = cycle;
    if (in_range(at)) begin
      kmult_r = RD_W'(cases[at].r);
    end
    at = cycle - LEAD;
    if (in_range(at)) begin
      enum_c     = C_W'(cases[at].c);
      enum_bits  = 3'(cases[at].bits);
      enum_shift = SH_W'(cases[at].shift);
      enum_zf    = 1'(cases[at].zf);
    end
    at = cycle - LEAD - 5;
    if (in_range(at)) begin
      enum_valid  = 1'(cases[at].valid);
      enum_k      = K_W'(cases[at].k);
      enum_ped    = PED_W'(cases[at].ped);
      enum_bypass = 1'(cases[at].bypass);
    end
    at = cycle - DEPTH;
    if (in_range(at)) out_bits = 3'(cases[at].bits);
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    int at;
    at = cycle - DEPTH;
    if (in_range(at)) begin
      checked++;
      for (int i = 0; i < LANES; i++) begin
        if (out_key[i] != KEY_W'(cases[at].key[i])) begin
          errors++;
          if (errors < 20)
            $display(
                "case %0d lane %0d: key %0d, expected %0d", at, i, out_key[i], cases[at].key[i]
            );
        end
        if (cases[at].bypass == 0 && cases[at].ok[i] != 0 && out_level[i] != LVL_W'(cases[at].level[i])) begin
          errors++;
          if (errors < 20)
            $display(
                "case %0d lane %0d: level %0d, expected %0d",
                at,
                i,
                $signed(
                    out_level[i]
                ),
                cases[at].level[i]
            );
        end
      end
    end

    // Penalties leave one cycle after the keys
    at = cycle - DEPTH - 1;
    if (in_range(at) && cases[at].zf != 0 && cases[at].bypass == 0) begin
      for (int j = 0; j < BITS_MAX; j++) begin
        if (out_pen[j] != BAND_W'(cases[at].pen[j])) begin
          errors++;
          if (errors < 20)
            $display(
                "case %0d bit %0d: penalty %0d, expected %0d", at, j, out_pen[j], cases[at].pen[j]
            );
        end
      end
    end
  end

  // Keys of one parent axis never decrease along the lanes
  for (genvar i = 0; i + 1 < LANES; i++) begin : g_sorted
    assert property (@(posedge clk) in_range(cycle - DEPTH) |-> out_key[i] <= out_key[i+1])
    else $error("lane %0d key above lane %0d", i, i + 1);
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    if (!$value$plusargs("VECTORS=%s", name)) $fatal(1, "no +VECTORS file");
    read_cases(name);
    errors  = 0;
    checked = 0;
    cycle   = -2;
    clk     = 1'b0;
    repeat (2 * (case_count + DEPTH + 5)) #1 clk = ~clk;
    if (checked != case_count) $fatal(1, "checked %0d of %0d cases", checked, case_count);
    if (errors != 0) $fatal(1, "FAIL %0d mismatches in %0d cases", errors, case_count);
    $display("PASS %0d cases, %0d lanes", case_count, LANES);
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
