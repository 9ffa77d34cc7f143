// =============================================================================
// tb_qrd.sv : QR unit testbench against model and float QR
// =============================================================================

module tb_qrd;

  import dmd_pkg::*;

  localparam int NOFF_T = NOFF;
  localparam int NQ = NSS_MAX * NRX_MAX;
  // Latency of the QR Arithmetic Specification, section 7.4, before the frame wait
  localparam int NELEM_T = (NRX_MAX + 3) / 4;
  localparam int LAT_BASE = 19 * NRX_MAX + 2 * NELEM_T + 40 * NSS_MAX - 7;
  localparam int FRAME_WAIT_MAX = 3;
  localparam int SHOW_MAX = 12;
  // bin, K, M, slot tone, two slots
  localparam int TMODE_FIELDS = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset and unit
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   chin_qrd_valid;
  qrd_tone_t              chin_qrd_tone;
  logic                   qrd_chst_wr_valid;
  logic      [ CTX_W-1:0] qrd_chst_wr_ctx;
  logic      [ADDR_W-1:0] qrd_chst_wr_addr;
  logic                   qrd_chst_wr_last;
  entry_t                 qrd_chst_wr_entry;
  qrd_mode_t [  NCTX-1:0] regs_qrd_mode;
  logic                   qrd_vin_slot_valid;
  logic      [ CTX_W-1:0] qrd_vin_slot_ctx;
  logic      [TONE_W-1:0] qrd_vin_slot_tone;
  logic                   qrd_vin_slot_two;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dmd_qrd u_qrd (
      .clk               (clk),
      .rst_n             (rst_n),
      .chin_qrd_valid    (chin_qrd_valid),
      .chin_qrd_tone     (chin_qrd_tone),
      .regs_qrd_mode     (regs_qrd_mode),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr  (qrd_chst_wr_addr),
      .qrd_chst_wr_last  (qrd_chst_wr_last),
      .qrd_chst_wr_entry (qrd_chst_wr_entry),
      .qrd_vin_slot_valid(qrd_vin_slot_valid),
      .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
      .qrd_vin_slot_tone (qrd_vin_slot_tone),
      .qrd_vin_slot_two  (qrd_vin_slot_two)
  );

  dmd_qrd_mode_chk u_mode_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .chin_qrd_valid    (chin_qrd_valid),
      .chin_qrd_tone     (chin_qrd_tone),
      .regs_qrd_mode     (regs_qrd_mode),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr  (qrd_chst_wr_addr),
      .qrd_chst_wr_entry (qrd_chst_wr_entry),
      .qrd_vin_slot_valid(qrd_vin_slot_valid),
      .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
      .qrd_vin_slot_tone (qrd_vin_slot_tone),
      .qrd_vin_slot_two  (qrd_vin_slot_two)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and expected values
  // ---------------------------------------------------------------------------
  int        ntones;
  int        burst_first;
  int        gap         [$];
  int        phase_of    [$];
  int        nphases;
  qrd_mode_t phase_mode  [$];
  int        exp_tmode   [$];
  qrd_tone_t tone        [$];
  int        exp_perm    [$];
  int        exp_mod     [$];
  real       exp_rd      [$];
  real       tol_rd      [$];
  real       exp_ro      [$];
  real       tol_ro      [$];
  real       exp_q       [$];
  real       tol_q       [$];
  bit        exact;
  int        ex_field    [$];
  string     dir;
  bit        files_read;

  // Diagonal words to force, by tone and position
  bit        force_diag;
  bit        force_on    [$];
  int        force_word  [$];
  int        force_lines;

  task automatic read_files();
    int fd;
    int code;
    int value;
    real fvalue;
    real ftol;
    qrd_tone_t t;

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stim.txt", dir);
    code = $fscanf(fd, "%d %d", ntones, burst_first);
    for (int n = 0; n < ntones; n++) begin
      t = '0;
      code = $fscanf(fd, "%d", value);
      gap.push_back(value);
      code = $fscanf(fd, "%d", value);
      phase_of.push_back(value);
      code   = $fscanf(fd, "%d", value);
      t.ctx  = CTX_W'(value);
      code   = $fscanf(fd, "%d", value);
      t.addr = ADDR_W'(value);
      code   = $fscanf(fd, "%d", value);
      t.last = value[0];
      code   = $fscanf(fd, "%d", value);
      t.nss  = NSS_W'(value);
      code   = $fscanf(fd, "%d", value);
      t.nrx  = NRX_W'(value);
      for (int s = 0; s < 4; s++) begin
        code = $fscanf(fd, "%d", value);
        t.mods[s] = MOD_W'(value);
      end
      code = $fscanf(fd, "%d", value);
      t.sigma = SIGMA_W'(value);
      for (int j = 0; j < NSS_MAX; j++) begin
        for (int r = 0; r < NRX_MAX; r++) begin
          code = $fscanf(fd, "%d", value);
          t.h[j][r].re = H_W'(value);
          code = $fscanf(fd, "%d", value);
          t.h[j][r].im = H_W'(value);
        end
      end
      if (code != 1) $fatal(1, "stim.txt ends early at tone %0d", n);
      tone.push_back(t);
    end
    $fclose(fd);

    fd = $fopen({dir, "/exp_float.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/exp_float.txt", dir);
    for (int n = 0; n < ntones; n++) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        code = $fscanf(fd, "%d", value);
        exp_perm.push_back(value);
      end
      for (int p = 0; p < NSS_MAX; p++) begin
        code = $fscanf(fd, "%d", value);
        exp_mod.push_back(value);
      end
      for (int p = 0; p < NSS_MAX; p++) begin
        code = $fscanf(fd, "%f %f", fvalue, ftol);
        exp_rd.push_back(fvalue);
        tol_rd.push_back(ftol);
      end
      for (int k = 0; k < NOFF_T; k++) begin
        code = $fscanf(fd, "%f", fvalue);
        exp_ro.push_back(fvalue);
        code = $fscanf(fd, "%f %f", fvalue, ftol);
        exp_ro.push_back(fvalue);
        tol_ro.push_back(ftol);
      end
      for (int k = 0; k < 2 * NQ; k++) begin
        code = $fscanf(fd, "%f", fvalue);
        exp_q.push_back(fvalue);
      end
      for (int p = 0; p < NSS_MAX; p++) begin
        code = $fscanf(fd, "%f", ftol);
        tol_q.push_back(ftol);
      end
      if (code != 1) $fatal(1, "exp_float.txt ends early at tone %0d", n);
    end
    $fclose(fd);

    // Active fields of every context in each phase
    fd = $fopen({dir, "/modes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/modes.txt", dir);
    code = $fscanf(fd, "%d", nphases);
    for (int n = 0; n < nphases * NCTX; n++) begin
      qrd_mode_t mode;
      mode = '0;
      code = $fscanf(fd, "%d", value);
      mode.adapt.on = value[0];
      for (int b = 0; b < NBIN - 1; b++) begin
        code = $fscanf(fd, "%d", value);
        mode.adapt.thresh[b] = THRESH_W'(value);
      end
      for (int b = 0; b < NBIN - 1; b++) begin
        code = $fscanf(fd, "%d", value);
        mode.adapt.k[b] = K_W'(value);
        code = $fscanf(fd, "%d", value);
        mode.adapt.m[b] = M_W'(value);
      end
      code = $fscanf(fd, "%d", value);
      mode.k = K_W'(value);
      code = $fscanf(fd, "%d", value);
      mode.m = M_W'(value);
      code = $fscanf(fd, "%d", value);
      mode.base = ADDR_W'(value);
      if (code != 1) $fatal(1, "modes.txt ends early at line %0d", n);
      phase_mode.push_back(mode);
    end
    $fclose(fd);
    foreach (phase_of[n]) begin
      if (phase_of[n] < 0 || phase_of[n] >= nphases) $fatal(1, "tone %0d has no phase mode", n);
    end

    // Bin, K, M and the slot table write of every tone, from the model
    fd = $fopen({dir, "/exp_mode.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/exp_mode.txt", dir);
    while ($fscanf(fd, "%d", value) == 1) exp_tmode.push_back(value);
    $fclose(fd);
    if (exp_tmode.size() != ntones * TMODE_FIELDS) begin
      $fatal(1, "exp_mode.txt holds %0d fields", exp_tmode.size());
    end

    fd = $fopen({dir, "/exp_exact.txt"}, "r");
    exact = fd != 0;
    if (exact) begin
      while ($fscanf(fd, "%d", value) == 1) ex_field.push_back(value);
      $fclose(fd);
      if (ex_field.size() != ntones * (3 * NSS_MAX + 2 * NOFF_T + 2 * NQ)) begin
        $fatal(1, "exp_exact.txt holds %0d fields", ex_field.size());
      end
    end

    // Diagonal words to force, as tone, position and word
    for (int k = 0; k < ntones * NSS_MAX; k++) begin
      force_on.push_back(1'b0);
      force_word.push_back(0);
    end
    fd = $fopen({dir, "/force.txt"}, "r");
    force_diag = fd != 0;
    force_lines = 0;
    if (force_diag) begin
      int n;
      int p;
      code = $fscanf(fd, "%d %d %d", n, p, value);
      while (code == 3) begin
        if (n < 0 || n >= ntones || p < 0 || p >= NSS_MAX) begin
          $fatal(1, "force.txt names tone %0d position %0d", n, p);
        end
        force_on[n*NSS_MAX+p]   = 1'b1;
        force_word[n*NSS_MAX+p] = value;
        force_lines++;
        code = $fscanf(fd, "%d %d %d", n, p, value);
      end
      $fclose(fd);
    end
    files_read = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Drive: the first tones every four cycles, then with gaps
  // ---------------------------------------------------------------------------
  // A tone with gap 0 starts a new phase of modes, and waits until every
  // earlier tone is written
  longint cycle;
  longint sent_at    [$];
  bit     drive_done;
  int     got;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    drive_done = 1'b0;
    chin_qrd_valid = 1'b0;
    chin_qrd_tone = '0;
    rst_n = 1'b0;
    read_files();
    set_phase(phase_of[0]);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int n = 0; n < ntones; n++) begin
      chin_qrd_valid <= 1'b1;
      chin_qrd_tone  <= tone[n];
      sent_at.push_back(cycle + 1);
      @(posedge clk);
      chin_qrd_valid <= 1'b0;
      chin_qrd_tone  <= 'x;
      if (n + 1 < ntones && gap[n+1] == 0) begin
        wait (got == n + 1);
        @(posedge clk);
        set_phase(phase_of[n+1]);
      end else if (n + 1 < ntones) begin
        repeat (gap[n+1] - 1) @(posedge clk);
      end
    end
    drive_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Active modes
  // ---------------------------------------------------------------------------
  // A context keeps its phase mode from the cycle a tone of it enters to the
  // cycle its last tone is written. Outside that window it takes a new random
  // mode every cycle, which no entry may depend on (+mode_break scrambles it
  // inside the window too, to show that the checker fails).
  qrd_mode_t [NCTX-1:0] mode_now;
  qrd_mode_t [NCTX-1:0] mode_random_q;
  int                   ctx_inside_q  [NCTX];
  bit                   mode_break;

  task automatic set_phase(input int phase);
    for (int c = 0; c < NCTX; c++) mode_now[c] = phase_mode[phase*NCTX+c];
  endtask

  always @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      logic [4*32-1:0] bits;
      bits = {$urandom, $urandom, $urandom, $urandom};
      mode_random_q[c] <= qrd_mode_t'(bits[$bits(qrd_mode_t)-1:0]);
      if (!rst_n) begin
        ctx_inside_q[c] <= 0;
      end else begin
        ctx_inside_q[c] <= ctx_inside_q[c]
                         + int'(chin_qrd_valid && chin_qrd_tone.ctx == CTX_W'(c))
                         - int'(qrd_chst_wr_valid && qrd_chst_wr_ctx == CTX_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      if (!mode_break && (ctx_inside_q[c] != 0
          || (chin_qrd_valid && chin_qrd_tone.ctx == CTX_W'(c)))) begin
        regs_qrd_mode[c] = mode_now[c];
      end else begin
        regs_qrd_mode[c] = mode_random_q[c];
      end
    end
  end

  initial begin
    mode_break = $test$plusargs("mode_break");
    foreach (ctx_inside_q[c]) ctx_inside_q[c] = 0;
  end

  // ---------------------------------------------------------------------------
  // Unused rows forced into the array (+force_unused_rows)
  // ---------------------------------------------------------------------------
  // The front's rows at or above the tone's NRX are overridden with the tone's
  // own input words there, which the generator fills at random. Only the skip
  // in the elements then keeps them out of the entry, and the expected entries
  // stay those of the model at the tone's NRX.
  bit                  force_unused;
  int                  launched;
  dmd_qrd_pkg::hrows_t launched_rows;
  dmd_qrd_pkg::hrows_t front_rows;
  int                  forced_tones;
  int                  forced_words;
  int                  forced_nonzero;
  int                  forced_by_nrx  [NRX_MAX+1];
  int                  unused_pivots  [  NELEM_T] [NSS_MAX];
  int                  errors_force;

  // Input rows of the tone that the zeroing stage takes
  always @(posedge clk) begin
    if (rst_n && u_qrd.u_front.in_launch_q[0] && launched < ntones) begin
      for (int r = 0; r < NRX_MAX; r++) begin
        for (int j = 0; j < NSS_MAX; j++) begin
          launched_rows[r][j] <= tone[launched].h[j][r];
        end
      end
      launched <= launched + 1;
    end
  end

  always_comb begin
    front_rows = u_qrd.u_front.s1_h_q;
    for (int r = 0; r < NRX_MAX; r++) begin
      if (!u_qrd.front_h_live[r]) front_rows[r] = launched_rows[r];
    end
  end

  initial begin
    launched = 0;
    force_unused = $test$plusargs("force_unused_rows");
    if (force_unused) force u_qrd.front_h = front_rows;
  end

  // Forced rows as the front presents them
  always @(posedge clk) begin
    if (rst_n && force_unused && u_qrd.front_h_valid && !(&u_qrd.front_h_live)) begin
      forced_tones++;
      forced_by_nrx[$countones(u_qrd.front_h_live)]++;
      for (int r = 0; r < NRX_MAX; r++) begin
        for (int j = 0; j < NSS_MAX; j++) begin
          if (!u_qrd.front_h_live[r]) begin
            forced_words++;
            if (u_qrd.front_h[r][j] != '0) forced_nonzero++;
          end
        end
      end
    end
  end

  // Unused rows that reach an element with a nonzero pivot word
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NELEM_T; e++) begin
        for (int p = 0; p < NSS_MAX; p++) begin
          if (u_qrd.pe_valid[e][p] && !u_qrd.pe_meta[e][p].live && u_qrd.pe_u[e][p][p] != '0) begin
            unused_pivots[e][p]++;
          end
        end
      end
    end
  end

  // Every tone with unused rows had them forced, every NRX below NRX_MAX was
  // among them, and every element saw a nonzero pivot in an unused row
  task automatic check_forced();
    int want_tones;
    string line;
    want_tones = 0;
    foreach (tone[n]) if (int'(tone[n].nrx) < NRX_MAX) want_tones++;
    line = "";
    for (int nrx = 1; nrx < NRX_MAX; nrx++) begin
      line = {line, $sformatf(" %0d:%0d", nrx, forced_by_nrx[nrx])};
      if (forced_by_nrx[nrx] == 0) begin
        errors_force++;
        $display("tb_qrd: no tone at NRX %0d had its unused rows forced", nrx);
      end
    end
    $display("tb_qrd: unused rows forced in %0d of %0d tones with NRX below %0d", forced_tones,
             want_tones, NRX_MAX);
    $display("tb_qrd: %0d forced words, %0d of them nonzero", forced_words, forced_nonzero);
    $display("tb_qrd: forced tones by NRX:%s", line);
    if (forced_tones != want_tones) errors_force++;
    for (int e = 0; e < NELEM_T; e++) begin
      line = "";
      for (int p = 0; p < NSS_MAX; p++) begin
        line = {line, $sformatf(" %0d", unused_pivots[e][p])};
        if (unused_pivots[e][p] == 0) errors_force++;
      end
      $display("tb_qrd: unused rows with a nonzero pivot, element column %0d, positions 0 up:%s",
               e, line);
    end
    $display("tb_qrd: %0d forcing errors", errors_force);
  endtask

  // ---------------------------------------------------------------------------
  // Diagonal words forced at the output stage (force.txt)
  // ---------------------------------------------------------------------------
  // The array never hands over a negative or saturating diagonal, so the
  // listed words replace the stage's registered diagonal in the cycle its
  // tone is there. Every other word passes through a copy of that register.
  typedef logic signed [dmd_qrd_pkg::RW_W-1:0] rword_t;

  rword_t [NSS_MAX-1:0] diag_pass_q;
  rword_t [NSS_MAX-1:0] diag_word;
  int                   stage_tones;
  int                   forced_diag;
  int                   errors_diag;

  always @(posedge clk) begin
    for (int p = 0; p < NSS_MAX; p++) diag_pass_q[p] <= u_qrd.done_r[p][p].re;
    if (rst_n && u_qrd.u_out.valid_in_q) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        if (stage_tones < ntones && force_on[stage_tones*NSS_MAX+p]) forced_diag++;
      end
      stage_tones <= stage_tones + 1;
    end
  end

  always @* begin
    diag_word = diag_pass_q;
    if (files_read && u_qrd.u_out.valid_in_q && stage_tones < ntones) begin
      for (int p = 0; p < NSS_MAX; p++) begin
        if (force_on[stage_tones*NSS_MAX+p])
          diag_word[p] = rword_t'(force_word[stage_tones*NSS_MAX+p]);
      end
    end
  end

  for (genvar p = 0; p < NSS_MAX; p++) begin : g_force
    initial begin
      wait (files_read);
      if (force_diag) force u_qrd.u_out.g_r_row[p].g_r_word[p].g_diag.diag_q = diag_word[p];
    end
  end

  task automatic check_diag_forced();
    $display("tb_qrd: %0d diagonal words forced at the output stage, %0d listed", forced_diag,
             force_lines);
    if (forced_diag != force_lines) errors_diag++;
  endtask

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------
  int errors_exact;
  int errors_float;
  int errors_frame;
  int errors_mode;
  int bins_seen[NBIN];
  int two_seen;
  int shown;
  int lat_min;
  int lat_max;
  int lat_prev;
  int rate_breaks;
  longint burst_start;
  int burst_span;
  real worst_rd;
  real worst_ro;
  real worst_q;

  function automatic void report(input string what, input int n, input string detail);
    if (shown < SHOW_MAX) $display("tb_qrd: tone %0d %s %s", n, what, detail);
    shown++;
  endfunction

  // A channel is written within four cycles a tone plus the latency
  function automatic int burst_span_max();
    return 4 * (ntones - burst_first) + LAT_BASE + FRAME_WAIT_MAX;
  endfunction

  function automatic real error_ratio(input real value, input real want, input real tol);
    real diff;
    diff = value - want;
    if (diff < 0.0) diff = -diff;
    return diff / tol;
  endfunction

  task automatic check_float(input int n);
    real ratio;
    for (int p = 0; p < NSS_MAX; p++) begin
      if (qrd_chst_wr_entry.lat.perm[p] != 2'(exp_perm[n*NSS_MAX+p])
          || qrd_chst_wr_entry.lat.mods[p] != MOD_W'(exp_mod[n*NSS_MAX+p])) begin
        errors_float++;
        report("ordering", n, $sformatf(
               "position %0d perm %0d mod %0d, expected %0d %0d",
               p,
               qrd_chst_wr_entry.lat.perm[p],
               qrd_chst_wr_entry.lat.mods[p],
               exp_perm[n*NSS_MAX+p],
               exp_mod[n*NSS_MAX+p]
               ));
      end
      ratio = error_ratio(real'(qrd_chst_wr_entry.lat.rdiag[p]), exp_rd[n*NSS_MAX+p],
                          tol_rd[n*NSS_MAX+p]);
      if (ratio > worst_rd) worst_rd = ratio;
      if (ratio > 1.0) begin
        errors_float++;
        report("rdiag", n, $sformatf(
               "p %0d got %0d float %f tol %f",
               p,
               qrd_chst_wr_entry.lat.rdiag[p],
               exp_rd[n*NSS_MAX+p],
               tol_rd[n*NSS_MAX+p]
               ));
      end
    end
    for (int k = 0; k < NOFF_T; k++) begin
      for (int a = 0; a < 2; a++) begin
        real value;
        value = (a == 0) ? real'(qrd_chst_wr_entry.lat.roff[k].re)
                         : real'(qrd_chst_wr_entry.lat.roff[k].im);
        ratio = error_ratio(value, exp_ro[(n*NOFF_T+k)*2+a], tol_ro[n*NOFF_T+k]);
        if (ratio > worst_ro) worst_ro = ratio;
        if (ratio > 1.0) begin
          errors_float++;
          report("roff", n, $sformatf(
                 "index %0d part %0d got %f float %f tol %f",
                 k,
                 a,
                 value,
                 exp_ro[(n*NOFF_T+k)*2+a],
                 tol_ro[n*NOFF_T+k]
                 ));
        end
      end
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int c = 0; c < NRX_MAX; c++) begin
        for (int a = 0; a < 2; a++) begin
          real value;
          value = (a == 0) ? real'(qrd_chst_wr_entry.qh[p][c].re)
                           : real'(qrd_chst_wr_entry.qh[p][c].im);
          ratio = error_ratio(value, exp_q[((n*NSS_MAX+p)*NRX_MAX+c)*2+a], tol_q[n*NSS_MAX+p]);
          if (ratio > worst_q) worst_q = ratio;
          if (ratio > 1.0) begin
            errors_float++;
            report("qh", n, $sformatf(
                   "p %0d c %0d part %0d got %f float %f tol %f",
                   p,
                   c,
                   a,
                   value,
                   exp_q[((n*NSS_MAX+p)*NRX_MAX+c)*2+a],
                   tol_q[n*NSS_MAX+p]
                   ));
          end
        end
      end
    end
  endtask

  task automatic check_exact(input int n);
    int base;
    int f;
    entry_t want;
    base = n * (3 * NSS_MAX + 2 * NOFF_T + 2 * NQ);
    f = base;
    want = '0;
    want.tmode.bin = BIN_W'(exp_tmode[n*TMODE_FIELDS]);
    want.tmode.k = K_W'(exp_tmode[n*TMODE_FIELDS+1]);
    want.tmode.m = M_W'(exp_tmode[n*TMODE_FIELDS+2]);
    for (int p = 0; p < NSS_MAX; p++) want.lat.perm[p] = 2'(ex_field[f++]);
    for (int p = 0; p < NSS_MAX; p++) want.lat.mods[p] = MOD_W'(ex_field[f++]);
    for (int p = 0; p < NSS_MAX; p++) want.lat.rdiag[p] = RD_W'(ex_field[f++]);
    for (int k = 0; k < NOFF_T; k++) begin
      want.lat.roff[k].re = RO_W'(ex_field[f++]);
      want.lat.roff[k].im = RO_W'(ex_field[f++]);
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int c = 0; c < NRX_MAX; c++) begin
        want.qh[p][c].re = Q_W'(ex_field[f++]);
        want.qh[p][c].im = Q_W'(ex_field[f++]);
      end
    end
    if (qrd_chst_wr_entry != want) begin
      errors_exact++;
      for (int p = 0; p < NSS_MAX; p++) begin
        if (qrd_chst_wr_entry.lat.rdiag[p] != want.lat.rdiag[p]) begin
          report("exact rdiag", n, $sformatf(
                 "p %0d got %0d model %0d", p, qrd_chst_wr_entry.lat.rdiag[p], want.lat.rdiag[p]));
        end
      end
      for (int k = 0; k < NOFF_T; k++) begin
        if (qrd_chst_wr_entry.lat.roff[k] != want.lat.roff[k]) begin
          report("exact roff", n, $sformatf(
                 "index %0d got %0d %0d model %0d %0d",
                 k,
                 qrd_chst_wr_entry.lat.roff[k].re,
                 qrd_chst_wr_entry.lat.roff[k].im,
                 want.lat.roff[k].re,
                 want.lat.roff[k].im
                 ));
        end
      end
      for (int p = 0; p < NSS_MAX; p++) begin
        for (int c = 0; c < NRX_MAX; c++) begin
          if (qrd_chst_wr_entry.qh[p][c] != want.qh[p][c]) begin
            report("exact qh", n, $sformatf(
                   "p %0d c %0d got %0d %0d model %0d %0d",
                   p,
                   c,
                   qrd_chst_wr_entry.qh[p][c].re,
                   qrd_chst_wr_entry.qh[p][c].im,
                   want.qh[p][c].re,
                   want.qh[p][c].im
                   ));
          end
        end
      end
      if (qrd_chst_wr_entry.lat.perm != want.lat.perm
          || qrd_chst_wr_entry.lat.mods != want.lat.mods) begin
        report("exact ordering", n, "perm or mods differ");
      end
      if (qrd_chst_wr_entry.tmode != want.tmode) begin
        report("exact tmode", n, $sformatf(
               "bin %0d K %0d M %0d, model %0d %0d %0d",
               qrd_chst_wr_entry.tmode.bin,
               qrd_chst_wr_entry.tmode.k,
               qrd_chst_wr_entry.tmode.m,
               want.tmode.bin,
               want.tmode.k,
               want.tmode.m
               ));
      end
    end
  endtask

  // Bin, K and M, and the slot table write beside the store write
  task automatic check_mode(input int n);
    int f;
    f = n * TMODE_FIELDS;
    bins_seen[qrd_chst_wr_entry.tmode.bin]++;
    if (qrd_vin_slot_two) two_seen++;
    if (qrd_chst_wr_entry.tmode.bin != BIN_W'(exp_tmode[f])
        || qrd_chst_wr_entry.tmode.k != K_W'(exp_tmode[f+1])
        || qrd_chst_wr_entry.tmode.m != M_W'(exp_tmode[f+2])) begin
      errors_mode++;
      report("tmode", n, $sformatf(
             "bin %0d K %0d M %0d, model %0d %0d %0d",
             qrd_chst_wr_entry.tmode.bin,
             qrd_chst_wr_entry.tmode.k,
             qrd_chst_wr_entry.tmode.m,
             exp_tmode[f],
             exp_tmode[f+1],
             exp_tmode[f+2]
             ));
    end
    if (qrd_vin_slot_ctx != tone[n].ctx || qrd_vin_slot_tone != TONE_W'(exp_tmode[f+3])
        || qrd_vin_slot_two != exp_tmode[f+4][0]) begin
      errors_mode++;
      report("slot write", n, $sformatf(
             "ctx %0d tone %0d two %0d, expected %0d %0d %0d",
             qrd_vin_slot_ctx,
             qrd_vin_slot_tone,
             qrd_vin_slot_two,
             tone[n].ctx,
             exp_tmode[f+3],
             exp_tmode[f+4]
             ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && qrd_vin_slot_valid != qrd_chst_wr_valid) begin
      errors_mode++;
      report("slot valid", got, "differs from the store write valid");
    end
  end

  always @(posedge clk) begin
    if (rst_n && qrd_chst_wr_valid) begin
      int lat;
      if (got >= ntones) begin
        errors_frame++;
        report("extra", got, "entry write without a tone");
      end else begin
        lat = int'(cycle - sent_at[got]);
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        if (lat < LAT_BASE || lat > LAT_BASE + FRAME_WAIT_MAX) begin
          errors_frame++;
          report("latency", got, $sformatf("%0d cycles", lat));
        end
        if (got > 0 && gap[got] == 4 && lat != lat_prev) rate_breaks++;
        lat_prev = lat;
        if (qrd_chst_wr_ctx != tone[got].ctx || qrd_chst_wr_addr != tone[got].addr
            || qrd_chst_wr_last != tone[got].last) begin
          errors_frame++;
          report("tag", got, $sformatf(
                 "ctx %0d addr %0d last %0d", qrd_chst_wr_ctx, qrd_chst_wr_addr, qrd_chst_wr_last));
        end
        check_float(got);
        if (exact) check_exact(got);
        check_mode(got);
        for (int p = 0; p < NSS_MAX; p++) begin
          for (int c = int'(tone[got].nrx); c < NRX_MAX; c++) begin
            if (qrd_chst_wr_entry.qh[p][c] != '0) begin
              errors_frame++;
              report("unused antenna", got, $sformatf("Q1^H(%0d, %0d) is not zero", p, c));
            end
          end
        end
        if (got == burst_first) burst_start = sent_at[got];
        if (got == ntones - 1 && burst_first < ntones) begin
          burst_span = int'(cycle - burst_start) + 1;
          if (burst_span > burst_span_max()) begin
            errors_frame++;
            report("burst", got, $sformatf("written over %0d cycles", burst_span));
          end
        end
      end
      got++;
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  initial begin
    got = 0;
    errors_exact = 0;
    errors_float = 0;
    errors_frame = 0;
    errors_mode = 0;
    two_seen = 0;
    foreach (bins_seen[b]) bins_seen[b] = 0;
    shown = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    lat_prev = 0;
    rate_breaks = 0;
    burst_span = 0;
    worst_rd = 0.0;
    worst_ro = 0.0;
    worst_q = 0.0;
    forced_tones = 0;
    forced_words = 0;
    forced_nonzero = 0;
    errors_force = 0;
    stage_tones = 0;
    forced_diag = 0;
    errors_diag = 0;
    foreach (forced_by_nrx[nrx]) forced_by_nrx[nrx] = 0;
    foreach (unused_pivots[e, p]) unused_pivots[e][p] = 0;
    wait (drive_done);
    repeat (LAT_BASE + 2 * FRAME_WAIT_MAX + 20) @(posedge clk);
    $display("tb_qrd: NSS_MAX %0d NRX_MAX %0d, %0d tones, %0d entries, latency %0d to %0d cycles",
             NSS_MAX, NRX_MAX, ntones, got, lat_min, lat_max);
    if (burst_first < ntones) begin
      $display("tb_qrd: burst of %0d tones four cycles apart written over %0d cycles (limit %0d)",
               ntones - burst_first, burst_span, burst_span_max());
    end
    $display("tb_qrd: worst error over tolerance: rdiag %f roff %f qh %f", worst_rd, worst_ro,
             worst_q);
    if (exact) begin
      $display("tb_qrd: exact check run, %0d exact mismatches, %0d float mismatches", errors_exact,
               errors_float);
    end else begin
      $display("tb_qrd: exact check NOT RUN, no exp_exact.txt from the model");
      errors_exact++;
    end
    $display("tb_qrd: %0d order/latency/tag errors, %0d rate breaks at four-cycle spacing",
             errors_frame, rate_breaks);
    $display(
        "tb_qrd: %0d phases, tones by bin %0d %0d %0d %0d, %0d two-slot, %0d bin or slot errors",
        nphases, bins_seen[0], bins_seen[1], bins_seen[2], bins_seen[3], two_seen, errors_mode);
    if (force_unused) check_forced();
    if (force_diag) check_diag_forced();
    if (got != ntones) begin
      $error("tb_qrd: %0d entries for %0d tones", got, ntones);
      errors_frame++;
    end
    if (errors_exact + errors_float + errors_frame + rate_breaks + errors_force + errors_mode
        + errors_diag != 0) begin
      $error("tb_qrd: FAIL");
    end else begin
      $display("tb_qrd: PASS");
    end
    $finish;
  end

endmodule
