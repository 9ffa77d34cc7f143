// =============================================================================
// dmd_kupd.sv : coupling terms and survivor update
// =============================================================================

module dmd_kupd
  import dmd_pkg::*;
#(
    parameter int STAGE    = 1,
    parameter int T_GATHER = LAT_ENUM
) (
    input logic clk,
    input logic rst_n,

    // Slot mode along the stage and the lattice, timed from the stage input
    // verilator lint_off UNUSEDSIGNAL
    // Each tap and the column of this position use only the fields they need.
    input stage_ctl_t [T_GATHER+LAT_GATHER+LAT_SEL+LAT_UPDATE:0] kupd_in_ctl,
    input lattice_t                                              kupd_in_lat,

    // Re survivors at the gather: parent record, both slices and the source
    input surv_t [PAR-1:0]                 kupd_gather_parent,
    // verilator lint_on UNUSEDSIGNAL
    input logic  [PAR-1:0][      1:0][6:0] kupd_gather_slice,
    input logic  [PAR-1:0][SRC_W-1:0]      kupd_gather_src,
    input ped_t  [PAR-1:0]                 kupd_gather_prior,

    // Priors of this position, costs cleared past the axis, for the Re level
    // a cycle after the gather and for the Im level a cycle after the update
    input apri_pair_t [BITS_MAX-1:0] kupd_re_pair,
    input apri_pair_t [BITS_MAX-1:0] kupd_im_pair,

    // Penalties of every parent as enumerated, and the Im selection
    input band_t [PAR-1:0][      1:0][BITS_MAX-1:0] kupd_enum_pen,
    input logic  [PAR-1:0][KEY_W-1:0]               kupd_im_key,
    input logic  [PAR-1:0][SRC_W-1:0]               kupd_im_src,

    // Survivors and the penalty band of this position, prior sums a cycle later
    output surv_t     [PAR-1:0] kupd_out_surv,
    output pen_band_t           kupd_out_pen,
    output ped_t      [PAR-1:0] kupd_out_prior
);

  // ---------------------------------------------------------------------------
  // Geometry and timing
  // ---------------------------------------------------------------------------
  localparam int POS = NSS_MAX - STAGE;
  localparam int NCPL = (POS > 0) ? POS : 1;
  localparam int CPL_ROWS = 2 * NCPL;
  localparam int NDONE = (STAGE > 1) ? STAGE - 1 : 1;
  localparam int CPL_BASE = POS * (POS - 1) / 2;
  localparam int NODD = 32;
  localparam int MUL_W = RO_W + 6;
  localparam int CX_W = MUL_W + 2;
  localparam int PTR_W = 1 + SRC_PAR_W;

  localparam int LAT_RE = (STAGE == 1) ? 0 : LAT_SEL;
  localparam int T_ENUM = T_GATHER - LAT_RE;
  localparam int T_IM = T_GATHER + LAT_GATHER;
  localparam int T_UPDATE = T_IM + LAT_SEL;
  localparam int T_TERM = T_GATHER + 1;

  // Taps of the other slot of a two-slot vector, one cycle younger or older
  localparam bit TWO_SLOTS = SLOTS_MAX > 1;
  localparam int IM_NEXT = (TWO_SLOTS && LAT_SEL > 1) ? LAT_SEL - 1 : LAT_SEL;

  // The Re term is selected and subtracted in two cycles when the Im
  // selection leaves room for it
  localparam int SUB_DEPTH = (LAT_SEL > 1) ? 2 : 1;

  // Re survivor on its way through the Im selection
  typedef struct packed {
    level_t [NDONE-1:0][1:0]        sym;
    logic [NCPL-1:0][1:0][CX_W-1:0] cx;
    level_t                         re_level;
    logic [6:0]                     im_slice;
    logic [PTR_W-1:0]               ptr;
    ped_t                           prior;
  } resurv_t;

  // Survivor between the two update cycles
  typedef struct packed {
    logic                           valid;
    ped_t                           ped;
    level_t [NDONE-1:0][1:0]        sym;
    level_t [1:0]                   own_sym;
    logic [NCPL-1:0][1:0][CX_W-1:0] cx;
    logic [NCPL-1:0][1:0][CX_W-1:0] im_term;
    band_t [1:0][BITS_MAX-1:0]      pen;
    ped_t                           prior;
  } upd_t;

  // Index of an odd level in the table of odd multiples
  function automatic logic [4:0] level_index(input level_t level);
    logic [LVL_W-1:0] magnitude;
    magnitude   = level[LVL_W-1] ? -level : level;
    level_index = 5'((magnitude - LVL_W'(1)) >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot mode at the gather and the update
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Each tap uses only the fields it needs.
  stage_ctl_t ctl_gather;
  stage_ctl_t ctl_update;
  // verilator lint_on UNUSEDSIGNAL

  assign ctl_gather = kupd_in_ctl[T_GATHER];
  assign ctl_update = kupd_in_ctl[T_UPDATE];

  // ---------------------------------------------------------------------------
  // Column of this position, for both coupling generators
  // ---------------------------------------------------------------------------
  // The Re generator feeds the Re term and the first Im child's term, both
  // selected in the gather's second cycle. The Im generator feeds the rest of
  // the Im term, selected in the first update cycle.
  localparam int LAT_GEN = 3;
  localparam int T_RE_GEN = T_TERM - LAT_GEN;
  localparam int T_IM_GEN = T_UPDATE - LAT_GEN;
  localparam int NODD_STEP = (K_MAX > 1) ? K_MAX / 2 : 1;

  logic [CPL_ROWS-1:0][     NODD-1:0][MUL_W-1:0] re_mult;
  logic [CPL_ROWS-1:0][NODD_STEP-1:0][MUL_W-1:0] im_mult;

  if (POS > 0) begin : g_coupling
    logic [CPL_ROWS-1:0][RO_W-1:0] column_in;
    logic [CPL_ROWS-1:0][RO_W-1:0] column_re;
    logic [CPL_ROWS-1:0][RO_W-1:0] column_im;

    always_comb begin
      for (int i = 0; i < POS; i++) begin
        column_in[2*i]   = kupd_in_lat.roff[CPL_BASE+i].re;
        column_in[2*i+1] = kupd_in_lat.roff[CPL_BASE+i].im;
      end
    end

    dmd_delay #(
        .WIDTH($bits(column_in)),
        .DEPTH(T_RE_GEN - 1)
    ) u_column_re (
        .clk           (clk),
        .rst_n         (rst_n),
        .delay_in_data (column_in),
        .delay_out_data(column_re)
    );

    dmd_delay #(
        .WIDTH($bits(column_in)),
        .DEPTH(T_IM_GEN - T_RE_GEN)
    ) u_column_im (
        .clk           (clk),
        .rst_n         (rst_n),
        .delay_in_data (column_re),
        .delay_out_data(column_im)
    );

    // A stage that is passed through gets zero multiples, so its father
    // terms come out unchanged with no bypass select on the update adders.
    // The flag is applied a cycle ahead, because it loads every column bit.
    logic [CPL_ROWS-1:0][RO_W-1:0] column_re_gen;
    logic [CPL_ROWS-1:0][RO_W-1:0] column_im_gen;

    always_ff @(posedge clk) begin
      column_re_gen <= kupd_in_ctl[T_RE_GEN-1].bypass ? '0 : column_re;
      column_im_gen <= kupd_in_ctl[T_IM_GEN-1].bypass ? '0 : column_im;
    end

    // Every odd multiple, for the Re term and the first Im child
    dmd_candgen #(
        .NR   (CPL_ROWS),
        .NODD (NODD),
        .MUL_W(MUL_W)
    ) u_candgen_re (
        .clk         (clk),
        .gen_in_r    (column_re_gen),
        .gen_out_mult(re_mult)
    );

    // Regenerated for the step from the first Im child rather than held
    // across the Im selection
    dmd_candgen #(
        .NR   (CPL_ROWS),
        .NODD (NODD_STEP),
        .MUL_W(MUL_W)
    ) u_candgen_im (
        .clk         (clk),
        .gen_in_r    (column_im_gen),
        .gen_out_mult(im_mult)
    );
  end else begin : g_no_coupling
    assign re_mult = '0;
    assign im_mult = '0;
  end

  // Term of one coupling row, inverted for a subtraction whose carry is added
  // with it
  function automatic logic [CX_W-1:0] signed_term(input logic [MUL_W-1:0] multiple,
                                                  input logic subtract);
    logic [CX_W-1:0] term;
    term        = CX_W'($signed(multiple));
    signed_term = subtract ? ~term : term;
  endfunction

  // ---------------------------------------------------------------------------
  // Gathered Re survivors and their coupling terms
  // ---------------------------------------------------------------------------
  level_t  [PAR-1:0]                         gather_re_level;
  resurv_t [PAR-1:0]                         resurv_g_q;
  // Terms of the Re level and of the first Im child, per coupling row
  logic    [PAR-1:0][CPL_ROWS-1:0][CX_W-1:0] re_term_g_q;
  logic    [PAR-1:0][CPL_ROWS-1:0]           re_carry_g_q;
  logic    [PAR-1:0][CPL_ROWS-1:0][CX_W-1:0] first_term_g_q;
  logic    [PAR-1:0][CPL_ROWS-1:0]           first_carry_g_q;
  // Prior sum after the Re level, two cycles after the gather
  ped_t    [PAR-1:0]                         re_prior;

  for (genvar n = 0; n < PAR; n++) begin : g_gather
    logic [SRC_RANK_W-1:0] rank;
    logic [6:0] re_slice;
    logic [6:0] im_slice;
    level_t [NDONE-1:0][1:0] parent_sym;
    logic [NCPL-1:0][1:0][CX_W-1:0] parent_cx;

    always_comb begin
      rank       = kupd_gather_src[n][SRC_RANK_W-1:0];
      re_slice   = kupd_gather_slice[n][0];
      im_slice   = kupd_gather_slice[n][1];
      parent_sym = '0;
      parent_cx  = '0;
      for (int i = 0; i < STAGE - 1; i++) begin
        parent_sym[i] = kupd_gather_parent[n].sym[POS+1+i];
      end
      for (int i = 0; i < POS; i++) begin
        for (int part = 0; part < 2; part++) begin
          parent_cx[i][part] = CX_W'($signed(kupd_gather_parent[n].c[i][part]));
        end
      end
    end

    dmd_klevel #(
        .RANK_W(SRC_RANK_W)
    ) u_klevel_re (
        .klevel_in_bits  (ctl_gather.bits),
        .klevel_in_slice (re_slice),
        .klevel_in_rank  (rank),
        .klevel_out_level(gather_re_level[n])
    );

    // First cycle: the gathered parent, the Re survivor's level and the
    // first Im child, whose level is the odd level at the slice
    resurv_t gather_q;
    // Each coupling row takes its own copy of both level indices and
    // directions, kept apart because one copy would load every bit of the
    // row selects.
    (* keep *) logic [CPL_ROWS-1:0][4:0] re_index_q;
    (* keep *) logic [CPL_ROWS-1:0] re_subtract_q;
    (* keep *) logic [CPL_ROWS-1:0][4:0] first_index_q;
    (* keep *) logic [CPL_ROWS-1:0] first_subtract_q;

    always_ff @(posedge clk) begin
      gather_q.sym      <= parent_sym;
      gather_q.re_level <= gather_re_level[n];
      gather_q.im_slice <= im_slice;
      gather_q.ptr      <= kupd_gather_src[n][SRC_W-1:SRC_RANK_W];
      gather_q.cx       <= parent_cx;
      gather_q.prior    <= kupd_gather_prior[n];
      for (int row = 0; row < CPL_ROWS; row++) begin
        re_index_q[row]       <= level_index(gather_re_level[n]);
        re_subtract_q[row]    <= !gather_re_level[n][LVL_W-1];
        first_index_q[row]    <= im_slice[5:1];
        first_subtract_q[row] <= im_slice[6] ^ row[0];
      end
    end

    // Second cycle: both coupling terms. The Re level takes r a off each row,
    // and the first Im child adds r_im a to the Re part and takes r_re a off
    // the Im part.
    always_ff @(posedge clk) begin
      resurv_g_q[n] <= gather_q;
      for (int row = 0; row < CPL_ROWS; row++) begin
        re_term_g_q[n][row] <= signed_term(re_mult[row][re_index_q[row]], re_subtract_q[row]);
        re_carry_g_q[n][row] <= re_subtract_q[row];
        first_term_g_q[n][row] <= signed_term(
            re_mult[row^1][first_index_q[row]], first_subtract_q[row]
        );
        first_carry_g_q[n][row] <= first_subtract_q[row];
      end
    end

    dmd_psum u_psum_re (
        .clk          (clk),
        .psum_in_level(gather_q.re_level),
        .psum_in_bits (kupd_in_ctl[T_GATHER+1].bits),
        .psum_in_pair (kupd_re_pair),
        .psum_in_base (gather_q.prior),
        .psum_e1_sum  (re_prior[n])
    );
  end

  // ---------------------------------------------------------------------------
  // Re level and first Im child removed during the Im selection
  // ---------------------------------------------------------------------------
  resurv_t [PAR-1:0] resurv_sub_q;

  if (SUB_DEPTH == 2) begin : g_sub_two
    // One add a cycle: the Re term, then the first Im child's term
    resurv_t [PAR-1:0] resurv_mid_q;
    logic [PAR-1:0][CPL_ROWS-1:0][CX_W-1:0] first_term_q;
    logic [PAR-1:0][CPL_ROWS-1:0] first_carry_q;

    always_ff @(posedge clk) begin
      resurv_mid_q  <= resurv_g_q;
      first_term_q  <= first_term_g_q;
      first_carry_q <= first_carry_g_q;
      for (int n = 0; n < PAR; n++) begin
        resurv_mid_q[n].prior <= re_prior[n];
        for (int i = 0; i < POS; i++) begin
          for (int part = 0; part < 2; part++) begin
            resurv_mid_q[n].cx[i][part] <= resurv_g_q[n].cx[i][part]
                + re_term_g_q[n][2*i+part] + CX_W'(re_carry_g_q[n][2*i+part]);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      resurv_sub_q <= resurv_mid_q;
      for (int n = 0; n < PAR; n++) begin
        for (int i = 0; i < POS; i++) begin
          for (int part = 0; part < 2; part++) begin
            resurv_sub_q[n].cx[i][part] <= resurv_mid_q[n].cx[i][part]
                + first_term_q[n][2*i+part] + CX_W'(first_carry_q[n][2*i+part]);
          end
        end
      end
    end
  end else begin : g_sub_one
    always_ff @(posedge clk) begin
      resurv_sub_q <= resurv_g_q;
      for (int n = 0; n < PAR; n++) begin
        resurv_sub_q[n].prior <= re_prior[n];
        for (int i = 0; i < POS; i++) begin
          for (int part = 0; part < 2; part++) begin
            resurv_sub_q[n].cx[i][part] <= resurv_g_q[n].cx[i][part]
                + re_term_g_q[n][2*i+part] + CX_W'(re_carry_g_q[n][2*i+part])
                + first_term_g_q[n][2*i+part] + CX_W'(first_carry_g_q[n][2*i+part]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Re survivors of both slots at the update
  // ---------------------------------------------------------------------------
  resurv_t [1:0][PAR-1:0] update_slot;

  if (TWO_SLOTS) begin : g_update_early
    dmd_slot_pair #(
        .WIDTH($bits(resurv_sub_q)),
        .DEPTH(IM_NEXT - 1 - SUB_DEPTH),
        .SPLIT(IM_NEXT < LAT_SEL)
    ) u_update_pair (
        .clk           (clk),
        .rst_n         (rst_n),
        .pair_in_second(kupd_in_ctl[T_UPDATE-1].second),
        .pair_in_data  (resurv_sub_q),
        .pair_out_data (update_slot)
    );
  end else begin : g_update_one
    // A one-slot build never gathers from a second slot
    dmd_delay #(
        .WIDTH($bits(resurv_sub_q)),
        .DEPTH(LAT_SEL - SUB_DEPTH)
    ) u_resurv_delay (
        .clk           (clk),
        .rst_n         (rst_n),
        .delay_in_data (resurv_sub_q),
        .delay_out_data(update_slot[0])
    );

    assign update_slot[1] = update_slot[0];
  end

  // ---------------------------------------------------------------------------
  // Penalties of every parent, in slot order
  // ---------------------------------------------------------------------------
  // Penalties count only in zero-forcing layers, where the Im selection keeps
  // the slot order. The Re penalties then belong to the survivor's own
  // parent, and the Im penalties to the parent its Re survivor came from.
  localparam int D_PEN = T_UPDATE - T_ENUM - 1;
  localparam int PEN_NEXT = TWO_SLOTS ? D_PEN - 1 : D_PEN;

  typedef band_t [PAR-1:0][1:0][BITS_MAX-1:0] pen_set_t;

  pen_set_t [1:0] pen_slot;

  dmd_slot_pair #(
      .WIDTH($bits(pen_set_t)),
      .DEPTH(PEN_NEXT - 1),
      .SPLIT(PEN_NEXT < D_PEN)
  ) u_pen_pair (
      .clk           (clk),
      .rst_n         (rst_n),
      .pair_in_second(kupd_in_ctl[T_UPDATE-1].second),
      .pair_in_data  (kupd_enum_pen),
      .pair_out_data (pen_slot)
  );

  band_t [PAR-1:0][BITS_MAX-1:0] pen_gather;

  always_comb begin
    for (int n = 0; n < PAR; n++) begin
      logic [PTR_W-1:0] ptr;
      int list;
      ptr  = update_slot[ctl_update.second][n].ptr;
      list = int'(ptr[SRC_PAR_W-1:0]);
      if (list >= PAR) begin
        list = 0;
      end
      pen_gather[n] = pen_slot[ptr[PTR_W-1]][list][1];
    end
  end

  // ---------------------------------------------------------------------------
  // Update, first cycle: survivor record, Im level and the rest of its term
  // ---------------------------------------------------------------------------
  // Step of the Im child from the first child of its list, in units of two
  // levels, as the level logic counts it. The child lies above the first one
  // when the zig-zag goes up on an unmirrored list or down on a mirrored one.
  typedef struct packed {
    logic [SRC_RANK_W-1:0] step;
    logic                  above_first;
  } im_step_t;

  function automatic im_step_t im_step(input logic [6:0] slice, input logic [2:0] bits,
                                       input logic [SRC_RANK_W-1:0] rank);
    logic [4:0] upper_mask;
    logic [4:0] above;
    logic [5:0] outer;
    logic       up;
    upper_mask = 5'((6'd1 << (bits - 3'd1)) - 6'd1);
    above      = ~slice[5:1] & upper_mask;
    outer      = (6'(rank) + 6'd1) >> 1;
    if (6'(above) >= outer) begin
      im_step.step = SRC_RANK_W'(outer);
      up           = rank[0] == slice[0];
    end else begin
      im_step.step = SRC_RANK_W'(6'(rank) - 6'(above));
      up           = 1'b0;
    end
    im_step.above_first = up ^ slice[6];
  endfunction

  // Multiple 2 s r of a step s, an odd multiple shifted
  localparam int STEPS = 1 << SRC_RANK_W;

  function automatic logic [MUL_W-1:0] step_multiple(input logic [NODD_STEP-1:0][MUL_W-1:0] odd,
                                                     input logic [SRC_RANK_W-1:0] step);
    logic [STEPS-1:0][MUL_W-1:0] table_mult;
    table_mult = '0;
    for (int s = 1; s < K_MAX; s++) begin
      int shift;
      int value;
      shift = 1;
      value = s;
      for (int b = 0; b < SRC_RANK_W; b++) begin
        if (value[0] == 1'b0) begin
          value = value >> 1;
          shift = shift + 1;
        end
      end
      table_mult[s] = odd[(value-1)>>1] << shift;
    end
    step_multiple = table_mult[step];
  endfunction

  upd_t [PAR-1:0] upd_q;
  logic [PAR-1:0][NCPL-1:0][1:0] im_carry_q;

  for (genvar n = 0; n < PAR; n++) begin : g_update
    logic slot;
    int list;
    logic [SRC_RANK_W-1:0] rank;
    // verilator lint_off UNUSEDSIGNAL
    // The parent pointer is read by the penalty gather.
    resurv_t resurv;
    // verilator lint_on UNUSEDSIGNAL
    level_t im_level;
    im_step_t step;

    always_comb begin
      slot = kupd_im_src[n][SRC_W-1];
      list = int'(kupd_im_src[n][SRC_RANK_W+:SRC_PAR_W]);
      rank = kupd_im_src[n][SRC_RANK_W-1:0];
      if (list >= PAR) begin
        list = 0;
      end
      resurv = update_slot[slot][list];
      step   = im_step(resurv.im_slice, ctl_update.bits, rank);
    end

    dmd_klevel #(
        .RANK_W(SRC_RANK_W)
    ) u_klevel_im (
        .klevel_in_bits  (ctl_update.bits),
        .klevel_in_slice (resurv.im_slice),
        .klevel_in_rank  (rank),
        .klevel_out_level(im_level)
    );

    always_ff @(posedge clk) begin
      upd_q[n].valid      <= !kupd_im_key[n][KEY_W-1];
      upd_q[n].ped        <= kupd_im_key[n][PED_W-1:0];
      upd_q[n].sym        <= resurv.sym;
      upd_q[n].own_sym[0] <= ctl_update.bypass ? '0 : resurv.re_level;
      upd_q[n].own_sym[1] <= ctl_update.bypass ? '0 : im_level;
      upd_q[n].cx         <= resurv.cx;
      upd_q[n].pen[0]     <= ctl_update.re_zf ? pen_slot[ctl_update.second][n][0] : '0;
      upd_q[n].pen[1]     <= ctl_update.im_zf ? pen_gather[n] : '0;
      upd_q[n].prior      <= resurv.prior;
      // A step above the first child adds r_im to the Re part and takes r_re
      // off the Im part
      for (int i = 0; i < NCPL; i++) begin
        for (int part = 0; part < 2; part++) begin
          logic subtract;
          subtract = step.above_first ^ (part == 0);
          upd_q[n].im_term[i][part] <= signed_term(
              step_multiple(im_mult[2*i+1-part], step.step), subtract
          );
          im_carry_q[n][i][part] <= subtract;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update, second cycle: rest of the Im term
  // ---------------------------------------------------------------------------
  // In range when the bits above the result all match its sign
  function automatic logic signed [C_W-1:0] saturate(input logic signed [CX_W-1:0] value);
    logic [CX_W-C_W:0] top;
    top = value[CX_W-1:C_W-1];
    if (top == '0 || top == '1) begin
      saturate = value[C_W-1:0];
    end else begin
      saturate = value[CX_W-1] ? {1'b1, {(C_W - 1) {1'b0}}} : {1'b0, {(C_W - 1) {1'b1}}};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Prior sums after the Im level, a cycle behind the survivors
  // ---------------------------------------------------------------------------
  for (genvar n = 0; n < PAR; n++) begin : g_prior
    ped_t sum;

    dmd_psum u_psum_im (
        .clk          (clk),
        .psum_in_level(upd_q[n].own_sym[1]),
        .psum_in_bits (kupd_in_ctl[T_UPDATE+1].bits),
        .psum_in_pair (kupd_im_pair),
        .psum_in_base (upd_q[n].prior),
        .psum_e1_sum  (sum)
    );

    always_ff @(posedge clk) begin
      kupd_out_prior[n] <= sum;
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < PAR; n++) begin
      surv_t out;
      out          = '0;
      out.valid    = upd_q[n].valid;
      out.ped      = upd_q[n].ped;
      out.sym[POS] = upd_q[n].own_sym;
      for (int i = 0; i < STAGE - 1; i++) begin
        out.sym[POS+1+i] = upd_q[n].sym[i];
      end
      for (int i = 0; i < POS; i++) begin
        for (int part = 0; part < 2; part++) begin
          out.c[i][part] = saturate(
              upd_q[n].cx[i][part] + upd_q[n].im_term[i][part] + CX_W'(im_carry_q[n][i][part]));
        end
      end
      kupd_out_surv[n] <= out;
      kupd_out_pen[n]  <= upd_q[n].pen;
    end
  end

endmodule
