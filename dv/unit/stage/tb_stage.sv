// =============================================================================
// tb_stage.sv : detection stage unit testbench
// =============================================================================

// Every stage instance sees the same slot stream; each slot of the vector file
// names the stage whose output is compared with the expected record.
module tb_stage;
  import dmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits and file
  // ---------------------------------------------------------------------------
  localparam int SLOTS = 2048;
  localparam int LAT_MAX = LAT_STAGE + LAT_LEAD;

  logic                 clk;
  logic                 rst_n;

  string                vector_file;
  int                   fd;

  // ---------------------------------------------------------------------------
  // Slots read from the file
  // ---------------------------------------------------------------------------
  int                   slot_count;
  int                   slot_stage  [SLOTS];
  int                   slot_gap    [SLOTS];
  int                   slot_name   [SLOTS];
  slot_meta_t           slot_meta   [SLOTS];
  lattice_t             slot_lat    [SLOTS];
  surv_t      [PAR-1:0] slot_surv   [SLOTS];
  ped_t       [PAR-1:0] slot_prior  [SLOTS];
  apri_pos_t            slot_pair   [SLOTS];
  zfpen_t     [PAR-1:0] slot_pen    [SLOTS];
  surv_t      [PAR-1:0] exp_surv    [SLOTS];
  ped_t       [PAR-1:0] exp_prior   [SLOTS];
  zfpen_t     [PAR-1:0] exp_pen     [SLOTS];

  function automatic int get_int();
    int value;
    int got;
    got = $fscanf(fd, "%d", value);
    if (got != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  task automatic read_surv(output surv_t rec, output ped_t prior);
    rec = '0;
    rec.valid = 1'(get_int());
    rec.ped = PED_W'(get_int());
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) rec.sym[p][a] = LVL_W'(get_int());
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      for (int a = 0; a < 2; a++) rec.c[p][a] = C_W'(get_int());
    end
    prior = PED_W'(get_int());
  endtask

  task automatic read_pen(output band_t [1:0][BITS_MAX-1:0] pen);
    for (int a = 0; a < 2; a++) begin
      for (int j = 0; j < BITS_MAX; j++) pen[a][j] = BAND_W'(get_int());
    end
  endtask

  task automatic read_pair(output apri_pos_t pair);
    for (int a = 0; a < 2; a++) begin
      for (int j = 0; j < BITS_MAX; j++) pair[a][j].h = 1'(get_int());
      for (int j = 0; j < BITS_MAX; j++) pair[a][j].cost = PCOST_W'(get_int());
    end
  endtask

  task automatic read_file();
    string tag;
    int    got;
    int    n;
    int    p;
    slot_count = 0;
    forever begin
      got = $fscanf(fd, "%s", tag);
      if (got != 1) break;
      case (tag)
        "S": begin
          if (slot_count >= SLOTS) $fatal(1, "too many slots");
          slot_meta[slot_count]                 = '0;
          slot_lat[slot_count]                  = '0;
          slot_surv[slot_count]                 = '0;
          slot_prior[slot_count]                = '0;
          slot_pair[slot_count]                 = '0;
          slot_pen[slot_count]                  = '0;
          exp_surv[slot_count]                  = '0;
          exp_prior[slot_count]                 = '0;
          exp_pen[slot_count]                   = '0;
          slot_name[slot_count]                 = get_int();
          slot_stage[slot_count]                = get_int();
          slot_gap[slot_count]                  = get_int();
          slot_meta[slot_count].valid           = 1'b1;
          slot_meta[slot_count].two_slot        = 1'(get_int());
          slot_meta[slot_count].second          = 1'(get_int());
          slot_meta[slot_count].dmode.nss       = NSS_W'(get_int());
          slot_meta[slot_count].dmode.k         = K_W'(get_int());
          slot_meta[slot_count].dmode.m         = M_W'(get_int());
          slot_meta[slot_count].dmode.ped_shift = SH_W'(get_int());
          slot_count++;
        end
        "L": begin
          for (int i = 0; i < NSS_MAX; i++) slot_lat[slot_count-1].mods[i] = MOD_W'(get_int());
          for (int i = 0; i < NSS_MAX; i++) slot_lat[slot_count-1].rdiag[i] = RD_W'(get_int());
          for (int i = 0; i < NOFF; i++) begin
            slot_lat[slot_count-1].roff[i].re = RO_W'(get_int());
            slot_lat[slot_count-1].roff[i].im = RO_W'(get_int());
          end
        end
        "R": read_pair(slot_pair[slot_count-1]);
        "I": begin
          n = get_int();
          read_surv(slot_surv[slot_count-1][n], slot_prior[slot_count-1][n]);
        end
        "P": begin
          n = get_int();
          p = get_int();
          read_pen(slot_pen[slot_count-1][n][p]);
        end
        "E": begin
          n = get_int();
          read_surv(exp_surv[slot_count-1][n], exp_prior[slot_count-1][n]);
        end
        "Q": begin
          n = get_int();
          p = get_int();
          read_pen(exp_pen[slot_count-1][n][p]);
        end
        default: $fatal(1, "unknown record %s", tag);
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stages under test
  // ---------------------------------------------------------------------------
  slot_meta_t           in_meta;
  lattice_t             in_lat;
  surv_t      [PAR-1:0] in_surv;
  ped_t       [PAR-1:0] in_prior;
  apri_pos_t            in_pair;
  slot_meta_t           out_meta [NSS_MAX+1];
  lattice_t             out_lat  [NSS_MAX+1];
  surv_t      [PAR-1:0] out_surv [NSS_MAX+1];
  ped_t       [PAR-1:0] out_prior[NSS_MAX+1];
  pen_band_t            out_pen  [NSS_MAX+1];

  // Later stages take the survivors LAT_LEAD cycles after the slot fields,
  // and every stage its prior sums LAT_PRIOR cycles after its survivors
  localparam int PRIOR_MAX = LAT_LEAD + LAT_PRIOR;

  surv_t     [ LAT_LEAD:0][   PAR-1:0] in_surv_d;
  apri_pos_t [ LAT_LEAD:0]             in_pair_d;
  ped_t      [PRIOR_MAX:0][   PAR-1:0] in_prior_d;
  logic      [  NSS_MAX:1][LAT_LEAD:0] out_valid_d;

  assign in_surv_d[0]  = in_surv;
  assign in_pair_d[0]  = in_pair;
  assign in_prior_d[0] = in_prior;

  always_ff @(posedge clk) begin
    in_surv_d[LAT_LEAD:1]   <= in_surv_d[LAT_LEAD-1:0];
    in_pair_d[LAT_LEAD:1]   <= in_pair_d[LAT_LEAD-1:0];
    in_prior_d[PRIOR_MAX:1] <= in_prior_d[PRIOR_MAX-1:0];
  end

  for (genvar s = 1; s <= NSS_MAX; s++) begin : g_lead
    assign out_valid_d[s][0] = out_meta[s].valid;

    always_ff @(posedge clk) begin
      if (!rst_n) out_valid_d[s][LAT_LEAD:1] <= '0;
      else out_valid_d[s][LAT_LEAD:1] <= out_valid_d[s][LAT_LEAD-1:0];
    end
  end

  for (genvar s = 1; s <= NSS_MAX; s++) begin : g_stage
    dmd_stage #(
        .STAGE(s)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .stage_in_meta  (in_meta),
        .stage_in_lat   (in_lat),
        .stage_in_surv  (in_surv_d[(s==1)?0 : LAT_LEAD]),
        .stage_in_prior (in_prior_d[((s==1)?0 : LAT_LEAD)+LAT_PRIOR]),
        .stage_in_pair  (in_pair_d[(s==1)?0 : LAT_LEAD]),
        .stage_out_meta (out_meta[s]),
        .stage_out_lat  (out_lat[s]),
        .stage_out_surv (out_surv[s]),
        .stage_out_prior(out_prior[s]),
        .stage_out_pen  (out_pen[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Clock, drive and compare
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle = 0;
  int in_cycle[SLOTS];
  int pending[NSS_MAX+1][$];
  int errors;
  int checked;
  int checked_valid;
  int checked_prior;

  // Prior sums of a compared slot, read LAT_PRIOR cycles after its survivors
  int prior_slot[NSS_MAX+1][$];
  int prior_due[NSS_MAX+1][$];

  // Cycles from the slot fields in to the survivors out
  function automatic int stage_latency(input int s);
    return (s == 1) ? LAT_STAGE1 : LAT_STAGE + LAT_LEAD;
  endfunction

  // The stage keeps the father terms of positions still to come and the
  // symbols of positions detected, and only its own penalties.
  task automatic compare(input int i, input int s);
    int pos;
    pos = NSS_MAX - s;
    checked++;
    // The slot is driven after one edge and its output sampled at another, one apart
    if (cycle - in_cycle[i] != stage_latency(s) + 1) begin
      $error("slot %0d case %0d: stage %0d latency %0d, expected %0d", i, slot_name[i], s,
             cycle - in_cycle[i] - 1, stage_latency(s));
      errors++;
    end
    for (int n = 0; n < PAR; n++) begin
      surv_t got;
      surv_t want;
      got  = out_surv[s][n];
      want = exp_surv[i][n];
      for (int p = 0; p < NSS_MAX; p++) begin
        if (p < pos) begin
          got.sym[p]  = '0;
          want.sym[p] = '0;
        end else begin
          got.c[p]  = '0;
          want.c[p] = '0;
        end
      end
      if (got.valid !== want.valid) begin
        $error("slot %0d case %0d stage %0d survivor %0d: valid %0d, expected %0d", i,
               slot_name[i], s, n, got.valid, want.valid);
        errors++;
      end else if (want.valid) begin
        checked_valid++;
        if (got.ped !== want.ped || got.sym !== want.sym || got.c !== want.c) begin
          $error(
              "slot %0d case %0d stage %0d survivor %0d: ped %0d sym %h c %h, expected ped %0d sym %h c %h",
              i, slot_name[i], s, n, got.ped, got.sym, got.c, want.ped, want.sym, want.c);
          errors++;
        end
        for (int a = 0; a < 2; a++) begin
          if (out_pen[s][n][a] !== exp_pen[i][n][pos][a]) begin
            $error("slot %0d case %0d stage %0d survivor %0d axis %0d: pen %p, expected %p", i,
                   slot_name[i], s, n, a, out_pen[s][n][a], exp_pen[i][n][pos][a]);
            errors++;
          end
        end
      end
    end
    prior_slot[s].push_back(i);
    prior_due[s].push_back(cycle + LAT_PRIOR);
  endtask

  // Prior sums of the valid survivors of slot i out of stage s
  task automatic compare_prior(input int i, input int s);
    for (int n = 0; n < PAR; n++) begin
      if (exp_surv[i][n].valid) begin
        checked_prior++;
        if (out_prior[s][n] !== exp_prior[i][n]) begin
          $error("slot %0d case %0d stage %0d survivor %0d: prior sum %0d, expected %0d", i,
                 slot_name[i], s, n, out_prior[s][n], exp_prior[i][n]);
          errors++;
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("VECTORS=%s", vector_file)) $fatal(1, "no +VECTORS=file");
    fd = $fopen(vector_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_file);
    read_file();
    $fclose(fd);
    if (slot_count == 0) $fatal(1, "no slots in %s", vector_file);

    errors = 0;
    checked = 0;
    checked_valid = 0;
    checked_prior = 0;
    in_meta = '0;
    in_lat = '0;
    in_surv = '0;
    in_prior = '0;
    in_pair = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int i = 0; i < slot_count; i++) begin
      in_cycle[i] = cycle;
      in_meta  <= slot_meta[i];
      in_lat   <= slot_lat[i];
      in_surv  <= slot_surv[i];
      in_pair  <= slot_pair[i];
      in_prior <= slot_prior[i];
      for (int s = 1; s <= NSS_MAX; s++) pending[s].push_back(i);
      @(posedge clk);
      for (int g = 0; g < slot_gap[i]; g++) begin
        in_meta <= '0;
        @(posedge clk);
      end
    end
    in_meta <= '0;
    repeat (LAT_MAX + 4) @(posedge clk);

    if (checked != slot_count) begin
      $error("compared %0d of %0d slots", checked, slot_count);
      errors++;
    end
    for (int s = 1; s <= NSS_MAX; s++) begin
      if (prior_slot[s].size() != 0) begin
        $error("stage %0d: %0d prior sums never compared", s, prior_slot[s].size());
        errors++;
      end
    end
    $display("tb_stage: %0d slots, %0d valid survivors and %0d prior sums compared, %0d errors",
             checked, checked_valid, checked_prior, errors);
    if (errors != 0) $fatal(1, "tb_stage FAILED");
    $display("tb_stage PASSED");
    $finish;
  end

  // Slots leave every stage in the order they entered
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int s = 1; s <= NSS_MAX; s++) begin
        while (prior_due[s].size() != 0 && prior_due[s][0] == cycle) begin
          void'(prior_due[s].pop_front());
          compare_prior(prior_slot[s].pop_front(), s);
        end
        if (out_valid_d[s][LAT_LEAD]) begin
          int i;
          if (pending[s].size() == 0) begin
            $error("stage %0d: output slot with none pending", s);
            errors++;
          end else begin
            i = pending[s].pop_front();
            if (slot_stage[i] == s) compare(i, s);
          end
        end
      end
    end
  end

endmodule
