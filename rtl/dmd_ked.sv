// =============================================================================
// dmd_ked.sv : enumeration, Im gather and survivor update
// =============================================================================

module dmd_ked
  import dmd_pkg::*;
#(
    parameter int STAGE = 1,
    parameter int NODD  = 32,
    parameter int MUL_W = RO_W + 6
) (
    input logic clk,
    input logic rst_n,

    // Slot at the stage input
    // verilator lint_off UNUSEDSIGNAL
    // Tags, LLR fields and the terms of other positions only travel past.
    input slot_meta_t           ked_in_meta,
    input lattice_t             ked_in_lat,
    input surv_t      [PAR-1:0] ked_in_surv,

    // Lattice of the slot two cycles before its gather
    input lattice_t ked_in_lat_coupling,
    // verilator lint_on UNUSEDSIGNAL

    // Slice for the penalty units, cycle 3
    output logic [ PAR-1:0][      1:0][      5:0] ked_zfl_count,
    output logic [ PAR-1:0][      1:0][    C_W:0] ked_zfl_mag,
    output logic [     2:0]                       ked_zfl_bits,
    output logic [SH_W-1:0]                       ked_zfl_shift,
    output logic [NODD-1:0][MUL_W-1:0]            ked_zfl_mult,
    output logic [ PAR-1:0][      1:0][PED_W-1:0] ked_zfl_inc,

    // Penalties of every parent, cycle 9
    input logic [PAR-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] ked_in_pen,

    // Survivors and the penalties of this position
    output surv_t [PAR-1:0]                               ked_out_surv,
    output logic  [PAR-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] ked_out_pen
);

  // ---------------------------------------------------------------------------
  // Geometry and timing
  // ---------------------------------------------------------------------------
  localparam int POS = NSS_MAX - STAGE;
  localparam int NCPL = (POS > 0) ? POS : 1;
  localparam int NGEN = 1 + 2 * POS;
  localparam int CX_W = MUL_W + 2;
  localparam int PTR_W = 1 + SRC_PAR_W;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;
  localparam int LAT_RE = (STAGE == 1) ? 0 : LAT_SEL;
  localparam int T_GATHER = LAT_ENUM + LAT_RE;
  localparam int T_IM = T_GATHER + LAT_GATHER;
  localparam int T_UPDATE = T_IM + LAT_SEL;
  localparam int LAT = T_UPDATE + LAT_UPDATE;
  localparam int T_PEN = 9;
  localparam int D_PEN = T_UPDATE - T_PEN;

  // Taps of the other slot of a two-slot vector, one cycle younger or older
  localparam bit TWO_SLOTS = SLOTS_MAX > 1;
  localparam int RE_NEXT = (TWO_SLOTS && LAT_RE > 0) ? LAT_RE - 1 : LAT_RE;
  localparam int IM_NEXT = (TWO_SLOTS && LAT_SEL > 1) ? LAT_SEL - 1 : LAT_SEL;
  localparam int PEN_NEXT = (TWO_SLOTS && D_PEN > 0) ? D_PEN - 1 : D_PEN;

  typedef struct packed {
    logic            valid;
    logic            two_slot;
    logic            second;
    logic [K_W-1:0]  k;
    logic [SH_W-1:0] shift;
    logic [2:0]      bits;
    logic            re_zf;
    logic            im_zf;
    logic            bypass;
  } ctl_t;

  // Parent with both enumerated lists
  typedef struct packed {
    surv_t                       rec;
    logic [K_MAX-1:0][LVL_W-1:0] re_level;
    logic [K_MAX-1:0][KEY_W-1:0] re_key;
    logic [K_MAX-1:0][LVL_W-1:0] im_level;
    logic [K_MAX-1:0]            im_ok;
    logic [K_MAX-1:0][PED_W-1:0] im_inc;
  } parent_t;

  // Re survivor, father terms of later positions held exact
  typedef struct packed {
    surv_t                           rec;
    logic [LVL_W-1:0]                re_level;
    logic [PTR_W-1:0]                ptr;
    logic [K_MAX-1:0][LVL_W-1:0]     im_level;
    logic [K_MAX-1:0]                im_negative;
    logic [K_MAX-1:0][4:0]           im_index;
    logic [NCPL-1:0][1:0][CX_W-1:0]  cx;
    logic                            re_negative;
    logic [NCPL-1:0][1:0][MUL_W-1:0] term;
  } resurv_t;

  typedef logic [PAR-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] pen_set_t;

  // ---------------------------------------------------------------------------
  // Layer kinds of this stage
  // ---------------------------------------------------------------------------
  ctl_t ctl_in;
  // verilator lint_off UNUSEDSIGNAL
  // Every tap uses only the fields it needs.
  ctl_t ctl_d[LAT+1];
  ctl_t ctl_gather;
  ctl_t ctl_im;
  ctl_t ctl_update;
  // verilator lint_on UNUSEDSIGNAL
  logic [MOD_W-1:0] mod_code;
  logic [M_W+1:0] zf_layers;
  logic [M_W+1:0] layer_total;

  assign mod_code    = ked_in_lat.mods[POS];
  assign zf_layers   = (M_W + 2)'(ked_in_meta.dmode.m);
  assign layer_total = (M_W + 2)'(2 * ked_in_meta.dmode.nss);

  always_comb begin
    ctl_in.valid    = ked_in_meta.valid;
    ctl_in.two_slot = ked_in_meta.two_slot;
    ctl_in.second   = ked_in_meta.second;
    ctl_in.k        = ked_in_meta.dmode.k;
    ctl_in.shift    = ked_in_meta.dmode.ped_shift;
    ctl_in.bits     = (mod_code > MOD_W'(5)) ? 3'd6 : 3'(mod_code) + 3'd1;
    ctl_in.bypass   = NSS_W'(STAGE) > ked_in_meta.dmode.nss;
    ctl_in.re_zf    = !ctl_in.bypass && ((M_W + 2)'(2 * (STAGE - 1)) + zf_layers >= layer_total);
    ctl_in.im_zf    = !ctl_in.bypass && ((M_W + 2)'(2 * STAGE - 1) + zf_layers >= layer_total);
  end

  assign ctl_d[0] = ctl_in;

  for (genvar d = 1; d <= LAT; d++) begin : g_ctl
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ctl_d[d] <= '0;
      else ctl_d[d] <= ctl_d[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Parent records along the enumeration
  // ---------------------------------------------------------------------------
  surv_t [PAR-1:0] rec_d[LAT_ENUM+1];

  assign rec_d[0] = ked_in_surv;

  for (genvar d = 1; d <= LAT_ENUM; d++) begin : g_rec
    always_ff @(posedge clk) rec_d[d] <= rec_d[d-1];
  end

  // ---------------------------------------------------------------------------
  // Shared multiples: diagonal at the input, couplings before the gather
  // ---------------------------------------------------------------------------
  logic [NGEN-1:0][RO_W-1:0] gen_r;
  logic [NGEN-1:0][NODD-1:0][MUL_W-1:0] gen_mult;
  logic [NODD-1:0][MUL_W-1:0] diag_e3_q;

  always_comb begin
    gen_r[0] = RO_W'(ked_in_lat.rdiag[POS]);
    for (int i = 0; i < POS; i++) begin
      gen_r[1+2*i] = ked_in_lat_coupling.roff[POS*(POS-1)/2+i].re;
      gen_r[2+2*i] = ked_in_lat_coupling.roff[POS*(POS-1)/2+i].im;
    end
  end

  dmd_candgen #(
      .NR   (NGEN),
      .NODD (NODD),
      .MUL_W(MUL_W)
  ) u_candgen (
      .clk         (clk),
      .gen_in_r    (gen_r),
      .gen_out_mult(gen_mult)
  );

  always_ff @(posedge clk) begin
    diag_e3_q <= gen_mult[0];
  end

  // ---------------------------------------------------------------------------
  // Enumeration, cycles 2 to 7
  // ---------------------------------------------------------------------------
  parent_t [PAR-1:0] parent_e7;

  for (genvar j = 0; j < PAR; j++) begin : g_parent
    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      logic [K_MAX-1:0][LVL_W-1:0] level;
      // verilator lint_off UNUSEDSIGNAL
      // The Re axis keeps the keys, the Im axis the increments.
      logic [K_MAX-1:0]            ok;
      logic [K_MAX-1:0][PED_W-1:0] inc;
      logic [K_MAX-1:0][KEY_W-1:0] key;
      // verilator lint_on UNUSEDSIGNAL

      dmd_kenum #(
          .NODD (NODD),
          .MUL_W(MUL_W)
      ) u_kenum (
          .clk           (clk),
          .enum_in_valid (rec_d[2][j].valid),
          .enum_e1_c     (rec_d[1][j].c[POS][axis]),
          .enum_in_bits  (ctl_d[2].bits),
          .enum_in_k     (ctl_d[2].k),
          .enum_in_shift (ctl_d[2].shift),
          .enum_in_mult  (gen_mult[0]),
          .enum_e6_valid (rec_d[6][j].valid),
          .enum_e6_ped   ((axis == 0) ? rec_d[6][j].ped : '0),
          .enum_e6_bypass(ctl_d[6].bypass),
          .enum_out_count(ked_zfl_count[j][axis]),
          .enum_out_mag  (ked_zfl_mag[j][axis]),
          .enum_out_level(level),
          .enum_out_ok   (ok),
          .enum_out_inc  (inc),
          .enum_out_key  (key)
      );

      assign ked_zfl_inc[j][axis] = inc[0];

      if (axis == 0) begin : g_re
        assign parent_e7[j].re_level = level;
        assign parent_e7[j].re_key   = key;
      end else begin : g_im
        assign parent_e7[j].im_level = level;
        assign parent_e7[j].im_ok    = ok;
        assign parent_e7[j].im_inc   = inc;
      end
    end
    assign parent_e7[j].rec = rec_d[LAT_ENUM][j];
  end

  assign ked_zfl_bits  = ctl_d[3].bits;
  assign ked_zfl_shift = ctl_d[3].shift;
  assign ked_zfl_mult  = diag_e3_q;

  // ---------------------------------------------------------------------------
  // Re selection
  // ---------------------------------------------------------------------------
  parent_t [PAR-1:0] parent_d[LAT_RE+2];
  logic [PAR-1:0][KEY_W-1:0] re_key;
  logic [PAR-1:0][SRC_W-1:0] re_src;

  assign parent_d[0] = parent_e7;
  assign ctl_gather  = ctl_d[T_GATHER];

  for (genvar d = 1; d < LAT_RE + 2; d++) begin : g_parent_delay
    always_ff @(posedge clk) parent_d[d] <= parent_d[d-1];
  end

  function automatic logic [SRC_W-1:0] make_src(input logic slot, input logic [SRC_PAR_W-1:0] list,
                                                input logic [SRC_RANK_W-1:0] rank);
    make_src = {slot, list, rank};
  endfunction

  if (STAGE == 1) begin : g_root
    // The root's own Re list is the survivor list; the second slot takes its tail
    always_comb begin
      for (int n = 0; n < PAR; n++) begin
        int   rank;
        logic fits;
        rank = n + (ctl_gather.second ? PAR : 0);
        fits = rank < K_MAX;
        if (!fits) rank = 0;
        if (ctl_gather.re_zf || ctl_gather.bypass) begin
          re_key[n] = parent_d[0][n].re_key[0];
          re_src[n] = make_src(ctl_gather.second, SRC_PAR_W'(n), '0);
        end else begin
          re_key[n] = fits ? parent_d[ctl_gather.second?1 : 0][0].re_key[rank] : KEY_NONE;
          re_src[n] = make_src(1'b0, '0, SRC_RANK_W'(rank));
        end
      end
    end
  end else begin : g_re_sel
    logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] sel_key;
    logic [PAR-1:0][KEY_W-1:0] sel_out_key;
    logic [PAR-1:0][SRC_W-1:0] sel_out_src;
    // verilator lint_off UNUSEDSIGNAL
    logic sel_out_valid;
    logic sel_out_two_slot;
    logic sel_out_second;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      for (int j = 0; j < PAR; j++) sel_key[j] = parent_e7[j].re_key;
    end

    dmd_ksel u_ksel_re (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (ctl_d[LAT_ENUM].valid),
        .in_two_slot (ctl_d[LAT_ENUM].two_slot),
        .in_second   (ctl_d[LAT_ENUM].second),
        .in_zf       (ctl_d[LAT_ENUM].re_zf || ctl_d[LAT_ENUM].bypass),
        .in_k        (ctl_d[LAT_ENUM].k),
        .in_key      (sel_key),
        .out_valid   (sel_out_valid),
        .out_two_slot(sel_out_two_slot),
        .out_second  (sel_out_second),
        .out_key     (sel_out_key),
        .out_src     (sel_out_src)
    );

    // Zero-forcing keeps the slot order, so the source is forced to match it
    always_comb begin
      for (int n = 0; n < PAR; n++) begin
        re_key[n] = sel_out_key[n];
        re_src[n] = (ctl_gather.re_zf || ctl_gather.bypass) ?
            make_src(ctl_gather.second, SRC_PAR_W'(n), '0) : sel_out_src[n];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coupling multiples of the slot, from its gather to its update
  // ---------------------------------------------------------------------------
  logic [NCPL-1:0][1:0][NODD-1:0][MUL_W-1:0] cpl_d[LAT_SEL+2];

  always_comb begin
    cpl_d[0] = '0;
    for (int i = 0; i < POS; i++) begin
      cpl_d[0][i][0] = gen_mult[1+2*i];
      cpl_d[0][i][1] = gen_mult[2+2*i];
    end
  end

  for (genvar d = 1; d <= LAT_SEL + 1; d++) begin : g_cpl
    always_ff @(posedge clk) cpl_d[d] <= cpl_d[d-1];
  end

  // ---------------------------------------------------------------------------
  // Im gather
  // ---------------------------------------------------------------------------
  parent_t [1:0][PAR-1:0] gather_slot;
  resurv_t [PAR-1:0] resurv_g_q;
  logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] im_key_g_q;

  assign gather_slot[0] = ctl_gather.second ? parent_d[LAT_RE+1] : parent_d[LAT_RE];
  assign gather_slot[1] = ctl_gather.second ? parent_d[LAT_RE] : parent_d[RE_NEXT];

  always_ff @(posedge clk) begin
    for (int n = 0; n < PAR; n++) begin
      logic slot;
      int list;
      int rank;
      // verilator lint_off UNUSEDSIGNAL
      parent_t parent;
      // verilator lint_on UNUSEDSIGNAL
      logic [PED_W:0] sum;
      logic [LVL_W-1:0] re_level;
      logic [4:0] re_index;
      slot = re_src[n][SRC_W-1];
      list = int'(re_src[n][SRC_RANK_W+:SRC_PAR_W]);
      rank = int'(re_src[n][SRC_RANK_W-1:0]);
      if (list >= PAR) list = 0;
      if (rank >= K_MAX) rank = 0;
      parent = gather_slot[slot][list];
      resurv_g_q[n].rec      <= parent.rec;
      resurv_g_q[n].re_level <= parent.re_level[rank];
      resurv_g_q[n].ptr      <= {slot, SRC_PAR_W'(list)};
      resurv_g_q[n].im_level <= parent.im_level;
      for (int r = 0; r < K_MAX; r++) begin
        logic [LVL_W-1:0] level;
        level = parent.im_level[r];
        resurv_g_q[n].im_negative[r] <= level[LVL_W-1];
        resurv_g_q[n].im_index[r]    <= 5'(((level[LVL_W-1] ? -level : level) - LVL_W'(1)) >> 1);
      end
      re_level = parent.re_level[rank];
      re_index = 5'(((re_level[LVL_W-1] ? -re_level : re_level) - LVL_W'(1)) >> 1);
      resurv_g_q[n].re_negative <= re_level[LVL_W-1];
      for (int i = 0; i < NCPL; i++) begin
        resurv_g_q[n].cx[i][0]   <= CX_W'($signed(parent.rec.c[i][0]));
        resurv_g_q[n].cx[i][1]   <= CX_W'($signed(parent.rec.c[i][1]));
        resurv_g_q[n].term[i][0] <= cpl_d[0][i][0][re_index];
        resurv_g_q[n].term[i][1] <= cpl_d[0][i][1][re_index];
      end
      for (int r = 0; r < K_MAX; r++) begin
        sum = {1'b0, re_key[n][PED_W-1:0]} + {1'b0, parent.im_inc[r]};
        im_key_g_q[n][r] <= (re_key[n][KEY_W-1] || !parent.im_ok[r]) ? KEY_NONE :
            {1'b0, sum[PED_W] ? PED_MAX : sum[PED_W-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Im selection, Re interference removed meanwhile
  // ---------------------------------------------------------------------------
  logic [PAR-1:0][KEY_W-1:0] im_key;
  logic [PAR-1:0][SRC_W-1:0] im_src;
  logic [PAR-1:0][KEY_W-1:0] im_sel_key;
  logic [PAR-1:0][SRC_W-1:0] im_sel_src;
  // verilator lint_off UNUSEDSIGNAL
  // The slot fields travel in the stage's own delay line; the checker compares them.
  logic im_sel_valid;
  logic im_sel_two_slot;
  logic im_sel_second;
  // verilator lint_on UNUSEDSIGNAL

  assign ctl_im     = ctl_d[T_IM];
  assign ctl_update = ctl_d[T_UPDATE];

  dmd_ksel u_ksel_im (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (ctl_im.valid),
      .in_two_slot (ctl_im.two_slot),
      .in_second   (ctl_im.second),
      .in_zf       (ctl_im.im_zf || ctl_im.bypass),
      .in_k        (ctl_im.k),
      .in_key      (im_key_g_q),
      .out_valid   (im_sel_valid),
      .out_two_slot(im_sel_two_slot),
      .out_second  (im_sel_second),
      .out_key     (im_sel_key),
      .out_src     (im_sel_src)
  );

  always_comb begin
    for (int n = 0; n < PAR; n++) begin
      im_key[n] = im_sel_key[n];
      im_src[n] = (ctl_update.im_zf || ctl_update.bypass) ?
          make_src(ctl_update.second, SRC_PAR_W'(n), '0) : im_sel_src[n];
    end
  end

  resurv_t [PAR-1:0] resurv_d[LAT_SEL+2];

  always_comb begin
    resurv_d[0] = resurv_g_q;
  end

  always_ff @(posedge clk) begin
    resurv_d[1] <= resurv_g_q;
    if (!ctl_im.bypass) begin
      for (int n = 0; n < PAR; n++) begin
        for (int i = 0; i < POS; i++) begin
          for (int part = 0; part < 2; part++) begin
            logic signed [CX_W-1:0] term;
            term = CX_W'($signed(resurv_g_q[n].term[i][part]));
            resurv_d[1][n].cx[i][part] <= resurv_g_q[n].re_negative ?
                resurv_g_q[n].cx[i][part] + term : resurv_g_q[n].cx[i][part] - term;
          end
        end
      end
    end
  end

  for (genvar d = 2; d < LAT_SEL + 2; d++) begin : g_resurv
    always_ff @(posedge clk) resurv_d[d] <= resurv_d[d-1];
  end

  // ---------------------------------------------------------------------------
  // Penalties of every parent, held until the update
  // ---------------------------------------------------------------------------
  pen_set_t pen_d[D_PEN+2];

  assign pen_d[0] = ked_in_pen;

  for (genvar d = 1; d < D_PEN + 2; d++) begin : g_pen
    always_ff @(posedge clk) pen_d[d] <= pen_d[d-1];
  end

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  resurv_t [1:0][PAR-1:0] update_slot;
  pen_set_t [1:0] pen_slot;

  assign update_slot[0] = ctl_update.second ? resurv_d[LAT_SEL+1] : resurv_d[LAT_SEL];
  assign update_slot[1] = ctl_update.second ? resurv_d[LAT_SEL] : resurv_d[IM_NEXT];
  assign pen_slot[0]    = ctl_update.second ? pen_d[D_PEN+1] : pen_d[D_PEN];
  assign pen_slot[1]    = ctl_update.second ? pen_d[D_PEN] : pen_d[PEN_NEXT];

  // In range when the bits above the result all match its sign
  function automatic logic signed [C_W-1:0] saturate(input logic signed [CX_W-1:0] value);
    logic [CX_W-C_W:0] top;
    top = value[CX_W-1:C_W-1];
    if (top == '0 || top == '1) saturate = value[C_W-1:0];
    else saturate = value[CX_W-1] ? {1'b1, {(C_W - 1) {1'b0}}} : {1'b0, {(C_W - 1) {1'b1}}};
  endfunction

  always_ff @(posedge clk) begin
    for (int n = 0; n < PAR; n++) begin
      logic slot;
      int list;
      int rank;
      // verilator lint_off UNUSEDSIGNAL
      // The Re term was removed before the update.
      resurv_t resurv;
      // verilator lint_on UNUSEDSIGNAL
      logic [LVL_W-1:0] im_level;
      surv_t out;
      logic [1:0][BITS_MAX-1:0][PED_W-1:0] pen;
      slot = im_src[n][SRC_W-1];
      list = int'(im_src[n][SRC_RANK_W+:SRC_PAR_W]);
      rank = int'(im_src[n][SRC_RANK_W-1:0]);
      if (list >= PAR) list = 0;
      if (rank >= K_MAX) rank = 0;
      resurv   = update_slot[slot][list];
      im_level = resurv.im_level[rank];
      out      = resurv.rec;
      if (!ctl_update.bypass) begin
        out.valid       = !im_key[n][KEY_W-1];
        out.ped         = im_key[n][PED_W-1:0];
        out.sym[POS][0] = resurv.re_level;
        out.sym[POS][1] = im_level;
        for (int i = 0; i < POS; i++) begin
          logic signed [CX_W-1:0] term_re;
          logic signed [CX_W-1:0] term_im;
          term_re = CX_W'($signed(cpl_d[LAT_SEL+1][i][0][resurv.im_index[rank]]));
          term_im = CX_W'($signed(cpl_d[LAT_SEL+1][i][1][resurv.im_index[rank]]));
          if (resurv.im_negative[rank]) begin
            out.c[i][0] = saturate(resurv.cx[i][0] - term_im);
            out.c[i][1] = saturate(resurv.cx[i][1] + term_re);
          end else begin
            out.c[i][0] = saturate(resurv.cx[i][0] + term_im);
            out.c[i][1] = saturate(resurv.cx[i][1] - term_re);
          end
        end
      end
      ked_out_surv[n] <= out;

      pen = pen_slot[resurv.ptr[PTR_W-1]][(int'(resurv.ptr[SRC_PAR_W-1:0]) < PAR) ?
          int'(resurv.ptr[SRC_PAR_W-1:0]) : 0];
      ked_out_pen[n][0] <= ctl_update.re_zf ? pen[0] : '0;
      ked_out_pen[n][1] <= ctl_update.im_zf ? pen[1] : '0;
    end
  end

endmodule
