// =============================================================================
// dmd_stage_chk.sv : detection stage assertions
// =============================================================================

// Every property is one clocked expression, so the formal flow reads them
// unchanged.
module dmd_stage_chk
  import dmd_pkg::*;
#(
    parameter int STAGE = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input slot_meta_t           stage_in_meta,
    input lattice_t             stage_in_lat,
    input surv_t      [PAR-1:0] stage_in_surv,
    input ped_t       [PAR-1:0] stage_in_prior,
    input apri_pos_t            stage_in_pair,
    input slot_meta_t           stage_out_meta,
    input lattice_t             stage_out_lat,
    input surv_t      [PAR-1:0] stage_out_surv,
    input ped_t       [PAR-1:0] stage_out_prior,
    input pen_band_t            stage_out_pen
);

  // Survivors enter LEAD_IN and leave LAT_LEAD cycles after the slot fields
  localparam int POS = NSS_MAX - STAGE;
  localparam int LEAD_IN = (STAGE == 1) ? 0 : LAT_LEAD;
  localparam int LAT = ((STAGE == 1) ? LAT_STAGE1 : LAT_STAGE + LAT_LEAD) - LAT_LEAD;
  localparam int DEPTH = LAT + LAT_LEAD;
  localparam int SURV_AGE = DEPTH - LEAD_IN;
  localparam int LANES = (K_MAX > BITS_MAX + 1) ? K_MAX : BITS_MAX + 1;
  localparam logic signed [BAND_W:0] BAND_FLOOR = -(BAND_W + 1)'(BITS_MAX * ((1 << PCOST_W) - 1));

  // ---------------------------------------------------------------------------
  // Fields that the stage carries
  // ---------------------------------------------------------------------------
  function automatic slot_meta_t kept_meta(input slot_meta_t meta);
    kept_meta          = '0;
    kept_meta.valid    = meta.valid;
    kept_meta.two_slot = meta.two_slot;
    kept_meta.second   = meta.second;
    kept_meta.dmode    = meta.dmode;
  endfunction

  // Columns of the positions after this one
  function automatic lattice_t kept_lat(input lattice_t lat);
    kept_lat = '0;
    for (int p = 0; p < POS; p++) begin
      kept_lat.mods[p]  = lat.mods[p];
      kept_lat.rdiag[p] = lat.rdiag[p];
    end
    for (int i = 0; i < POS * (POS - 1) / 2; i++) kept_lat.roff[i] = lat.roff[i];
  endfunction

  // Father terms of positions still to come, symbols of positions detected,
  // and nothing of an invalid survivor
  function automatic surv_t kept_surv(input surv_t rec, input int first_done);
    kept_surv       = '0;
    kept_surv.valid = rec.valid;
    if (!rec.valid) return kept_surv;
    kept_surv.ped = rec.ped;
    for (int p = 0; p < NSS_MAX; p++) begin
      if (p < POS) kept_surv.c[p] = rec.c[p];
      if (p >= first_done) kept_surv.sym[p] = rec.sym[p];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input history
  // ---------------------------------------------------------------------------
  logic       [DEPTH-1:0]          hist_valid_q;
  slot_meta_t [DEPTH-1:0]          hist_meta_q;
  lattice_t   [DEPTH-1:0]          hist_lat_q;
  surv_t      [DEPTH-1:0][PAR-1:0] hist_surv_q;
  ped_t       [DEPTH-1:0][PAR-1:0] hist_prior_q;
  apri_pos_t  [DEPTH-1:0]          hist_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hist_valid_q <= '0;
    else hist_valid_q <= {hist_valid_q[DEPTH-2:0], stage_in_meta.valid};
  end

  always_ff @(posedge clk) begin
    hist_meta_q  <= {hist_meta_q[DEPTH-2:0], stage_in_meta};
    hist_lat_q   <= {hist_lat_q[DEPTH-2:0], stage_in_lat};
    hist_surv_q  <= {hist_surv_q[DEPTH-2:0], stage_in_surv};
    hist_prior_q <= {hist_prior_q[DEPTH-2:0], stage_in_prior};
    hist_pair_q  <= {hist_pair_q[DEPTH-2:0], stage_in_pair};
  end

  // ---------------------------------------------------------------------------
  // Facts of the slot whose survivors are now leaving
  // ---------------------------------------------------------------------------
  logic                           own_valid;
  slot_meta_t                     own_meta;
  logic                           own_active;
  logic       [              6:0] own_levels;
  logic       [          PAR-1:0] sym_ok;
  logic       [          PAR-1:0] pen_ok;
  logic       [          PAR-1:0] shed_ok;
  logic       [          PAR-1:0] pass_ok;
  logic       [$clog2(PAR+1)-1:0] valid_count;
  logic       [        MOD_W-1:0] own_mod;
  logic                           own_bare;
  logic       [          PAR-1:0] band_ok;
  logic       [          PAR-1:0] bare_ok;

  assign own_valid  = hist_valid_q[DEPTH-1];
  assign own_meta   = hist_meta_q[DEPTH-1];
  assign own_active = NSS_W'(STAGE) <= own_meta.dmode.nss;
  assign own_mod    = hist_lat_q[DEPTH-1].mods[POS];
  assign own_levels = (own_mod > MOD_W'(5)) ? 7'd64 : 7'd2 << own_mod;

  // A vector without prior costs on this position
  always_comb begin
    own_bare = 1'b1;
    for (int axis = 0; axis < 2; axis++) begin
      for (int j = 0; j < BITS_MAX; j++) begin
        if (hist_pair_q[SURV_AGE-1][axis][j].cost != '0) own_bare = 1'b0;
      end
    end
  end

  always_comb begin
    valid_count = '0;
    for (int n = 0; n < PAR; n++) begin
      logic signed [LVL_W:0] re;
      logic signed [LVL_W:0] im;
      logic signed [LVL_W:0] top;
      re = (LVL_W + 1)'(stage_out_surv[n].sym[POS][0]);
      im = (LVL_W + 1)'(stage_out_surv[n].sym[POS][1]);
      top = (LVL_W + 1)'(own_levels) - (LVL_W + 1)'(1);
      sym_ok[n] = !stage_out_surv[n].valid || (re[0] && im[0] && re <= top && re >= -top
                                               && im <= top && im >= -top);
      pen_ok[n] = 1'b1;
      band_ok[n] = 1'b1;
      bare_ok[n] = 1'b1;
      for (int axis = 0; axis < 2; axis++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          logic signed [BAND_W:0] band;
          band = (BAND_W + 1)'(stage_out_pen[n][axis][j]);
          if ((7'd1 << j) >= own_levels && stage_out_pen[n][axis][j] != '0) pen_ok[n] = 1'b0;
          if (band > $signed((BAND_W + 1)'(PED_MAX)) || band < BAND_FLOOR) band_ok[n] = 1'b0;
          if (band < 0) bare_ok[n] = 1'b0;
        end
      end
      shed_ok[n] = !stage_out_surv[n].valid ||
          stage_out_surv[n] == kept_surv(stage_out_surv[n], POS);
      pass_ok[n] = kept_surv(stage_out_surv[n], POS) ==
          kept_surv(hist_surv_q[SURV_AGE-1][n], POS + 1);
      valid_count = valid_count + ($clog2(PAR + 1))'(stage_out_surv[n].valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Side band timing
  // ---------------------------------------------------------------------------
  out_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) stage_out_meta.valid == hist_valid_q[LAT-1]);

  out_meta_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_out_meta.valid || stage_out_meta == kept_meta(
      hist_meta_q[LAT-1]
  ));

  out_lat_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_out_meta.valid || stage_out_lat == kept_lat(
      hist_lat_q[LAT-1]
  ));

  // ---------------------------------------------------------------------------
  // Survivors
  // ---------------------------------------------------------------------------
  out_fields_shed :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || (&shed_ok));

  out_pass_surv :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || own_active || (&pass_ok));

  out_pass_pen :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_valid || own_active || stage_out_pen == '0);

  out_symbols_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || !own_active || (&sym_ok));

  out_pen_bits :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || !own_active || (&pen_ok));

  out_at_most_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      !own_valid || !own_active || 32'(valid_count) <= 32'(own_meta.dmode.k));

  // ---------------------------------------------------------------------------
  // Penalty band and prior sums
  // ---------------------------------------------------------------------------
  // A band lies between the ceiling and minus every cost of a label, and
  // without costs it is a penalty, never negative.
  out_band_range :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || (&band_ok));

  out_band_bare :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || !own_bare || (&bare_ok));

  // A stage that is passed through leaves every prior sum as it came
  logic           prior_pass_q;
  logic [PAR-1:0] prior_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prior_pass_q <= 1'b0;
    else prior_pass_q <= own_valid && !own_active;
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < PAR; n++) prior_valid_q[n] <= stage_out_surv[n].valid;
  end

  for (genvar n = 0; n < PAR; n++) begin : g_prior_pass
    out_pass_prior :
    assert property (@(posedge clk) disable iff (!rst_n)
        !prior_pass_q || !prior_valid_q[n] || stage_out_prior[n] == hist_prior_q[SURV_AGE-1][n]);
  end

  // ---------------------------------------------------------------------------
  // Enumeration and selections
  // ---------------------------------------------------------------------------
  // The merge network needs every child list sorted, invalid keys last
  for (genvar j = 0; j < PAR; j++) begin : g_sorted_parent
    for (genvar axis = 0; axis < 2; axis++) begin : g_sorted_axis
      for (genvar k = 0; k + 1 < LANES; k++) begin : g_sorted_lane
        enum_list_sorted :
        assert property (@(posedge clk) disable iff (!rst_n)
            !u_ked.enum_valid || u_ked.enum_key[j][axis][k] <= u_ked.enum_key[j][axis][k+1]);
      end
    end
  end

  // The selections keep their own copy of the slot fields, which must agree
  im_sel_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_ked.im_sel_valid || (u_ked.im_sel_second == u_ked.ctl_update.second
                              && u_ked.im_sel_two_slot == u_ked.ctl_update.two_slot));

endmodule

bind dmd_stage dmd_stage_chk #(.STAGE(STAGE)) u_dmd_stage_chk (.*);
