// =============================================================================
// dmd_ked.sv : enumeration, selections and Im gather
// =============================================================================

module dmd_ked
  import dmd_pkg::*;
#(
    parameter int STAGE = 1
) (
    input logic clk,
    input logic rst_n,

    // Slot at the stage input, survivors LEAD_IN cycles after the slot fields
    // verilator lint_off UNUSEDSIGNAL
    // Only this position's terms and the fields of later readers are taken.
    input slot_meta_t           ked_in_meta,
    input lattice_t             ked_in_lat,
    input surv_t      [PAR-1:0] ked_in_surv,
    // verilator lint_on UNUSEDSIGNAL

    // Priors of this position with the survivors, prior sums a cycle later
    input apri_pos_t           ked_in_pair,
    input ped_t      [PAR-1:0] ked_in_prior,

    // Survivors and the penalty band of this position, prior sums a cycle later
    output surv_t     [PAR-1:0] ked_out_surv,
    output pen_band_t           ked_out_pen,
    output ped_t      [PAR-1:0] ked_out_prior
);

  // ---------------------------------------------------------------------------
  // Geometry and timing
  // ---------------------------------------------------------------------------
  localparam int POS = NSS_MAX - STAGE;
  localparam int NCPL = (POS > 0) ? POS : 1;
  localparam int NDONE = (STAGE > 1) ? STAGE - 1 : 1;
  localparam int NSTEP = 17;
  localparam int STEP_W = RD_W + 5;
  localparam int LANES = (K_MAX > BITS_MAX + 1) ? K_MAX : BITS_MAX + 1;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  // Stage 1 slices one cycle after the root. Later stages take the diagonal
  // LAT_LEAD cycles ahead, register it and slice as the survivors arrive.
  localparam int LAT_RE = (STAGE == 1) ? 0 : LAT_SEL;
  localparam int LEAD_IN = (STAGE == 1) ? 0 : LAT_LEAD;
  localparam int T_FATHER = (STAGE == 1) ? 1 : LEAD_IN;
  localparam int T_PARENT = T_FATHER + 5;
  localparam int T_ENUM = T_FATHER + LAT_ENUM - 1;
  localparam int T_GATHER = T_ENUM + LAT_RE;
  localparam int T_IM = T_GATHER + LAT_GATHER;
  localparam int T_UPDATE = T_IM + LAT_SEL;
  localparam int LAT = T_UPDATE + LAT_UPDATE;

  // Taps of the other slot of a two-slot vector, one cycle younger or older
  localparam bit TWO_SLOTS = SLOTS_MAX > 1;
  localparam int RE_NEXT = (TWO_SLOTS && LAT_RE > 0) ? LAT_RE - 1 : LAT_RE;

  // Fields of a parent that only the gather and the update read
  typedef struct packed {
    cterm_t [NCPL-1:0][1:0]  c;
    level_t [NDONE-1:0][1:0] sym;
  } carry_t;

  typedef struct packed {
    logic valid;
    ped_t ped;
  } head_t;

  // Parent after enumeration, as the gather reads it
  typedef struct packed {
    carry_t                      carry;
    ped_t                        prior;
    logic [SLICE_W-1:0]          re_slice;
    logic [SLICE_W-1:0]          im_slice;
    logic [K_MAX-1:0][KEY_W-1:0] im_key;
  } parent_t;

  function automatic logic [SRC_W-1:0] make_src(input logic slot, input logic [SRC_PAR_W-1:0] list,
                                                input logic [SRC_RANK_W-1:0] rank);
    make_src = {slot, list, rank};
  endfunction

  // ---------------------------------------------------------------------------
  // Layer kinds of this stage
  // ---------------------------------------------------------------------------
  stage_ctl_t ctl_in;
  // verilator lint_off UNUSEDSIGNAL
  // Every tap uses only the fields it needs, and the checker reads the update tap.
  stage_ctl_t [LAT:0] ctl_d;
  stage_ctl_t ctl_gather;
  stage_ctl_t ctl_im;
  stage_ctl_t ctl_update;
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
    ctl_in.bits     = BITS_W'(axis_bits(mod_code));
    ctl_in.bypass   = NSS_W'(STAGE) > ked_in_meta.dmode.nss;
    ctl_in.re_zf    = !ctl_in.bypass && ((M_W + 2)'(2 * (STAGE - 1)) + zf_layers >= layer_total);
    ctl_in.im_zf    = !ctl_in.bypass && ((M_W + 2)'(2 * STAGE - 1) + zf_layers >= layer_total);
  end

  assign ctl_d[0] = ctl_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_d[LAT:1] <= '0;
    end else begin
      ctl_d[LAT:1] <= ctl_d[LAT-1:0];
    end
  end

  assign ctl_gather = ctl_d[T_GATHER];
  assign ctl_im     = ctl_d[T_IM];
  assign ctl_update = ctl_d[T_UPDATE];

  // ---------------------------------------------------------------------------
  // Parent fields along the enumeration
  // ---------------------------------------------------------------------------
  logic   [PAR-1:0][1:0][C_W-1:0] father_in;
  logic   [PAR-1:0][1:0][C_W-1:0] father_e0;
  head_t  [PAR-1:0]               head_in;
  head_t  [PAR-1:0]               head_e5;
  carry_t [PAR-1:0]               carry_in;
  carry_t [PAR-1:0]               carry_e7;

  always_comb begin
    for (int j = 0; j < PAR; j++) begin
      head_in[j].valid = ked_in_surv[j].valid;
      head_in[j].ped   = ked_in_surv[j].ped;
      carry_in[j]      = '0;
      for (int i = 0; i < POS; i++) begin
        carry_in[j].c[i] = ked_in_surv[j].c[i];
      end
      for (int i = 0; i < STAGE - 1; i++) begin
        carry_in[j].sym[i] = ked_in_surv[j].sym[POS+1+i];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < PAR; j++) begin
      father_in[j] = ked_in_surv[j].c[POS];
    end
  end

  dmd_delay #(
      .WIDTH($bits(father_in)),
      .DEPTH(T_FATHER - LEAD_IN)
  ) u_father_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (father_in),
      .delay_out_data(father_e0)
  );

  dmd_delay #(
      .WIDTH($bits(head_in)),
      .DEPTH(T_PARENT - LEAD_IN)
  ) u_head_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (head_in),
      .delay_out_data(head_e5)
  );

  dmd_delay #(
      .WIDTH($bits(carry_in)),
      .DEPTH(T_ENUM - LEAD_IN)
  ) u_carry_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (carry_in),
      .delay_out_data(carry_e7)
  );

  // Prior sums, a cycle behind the survivors
  ped_t [PAR-1:0] prior_e7;

  dmd_delay #(
      .WIDTH($bits(ked_in_prior)),
      .DEPTH(T_ENUM - LEAD_IN - LAT_PRIOR)
  ) u_prior_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (ked_in_prior),
      .delay_out_data(prior_e7)
  );

  // ---------------------------------------------------------------------------
  // Priors of this position
  // ---------------------------------------------------------------------------
  // Costs past the axis, and every cost of a stage that is passed through,
  // are cleared once here, so later sums need no mask.
  localparam int T_PAIR = LEAD_IN;
  localparam int T_FLIP = T_FATHER + 5;
  localparam int SUM_W = PCOST_W + 3;

  apri_pos_t pair_in;
  apri_pos_t pair_e4;
  apri_pos_t pair_e5;

  always_comb begin
    pair_in = ked_in_pair;
    for (int axis = 0; axis < 2; axis++) begin
      for (int j = 0; j < BITS_MAX; j++) begin
        if (ctl_d[T_PAIR].bypass || BITS_W'(j) >= ctl_d[T_PAIR].bits) begin
          pair_in[axis][j].cost = '0;
        end
      end
    end
  end

  dmd_delay #(
      .WIDTH($bits(apri_pos_t)),
      .DEPTH(T_FLIP - 1 - T_PAIR)
  ) u_pair_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (pair_in),
      .delay_out_data(pair_e4)
  );

  always_ff @(posedge clk) begin
    pair_e5 <= pair_e4;
  end

  // A flipped level has bit j inverted and 1, 0, 0, ... below it, so the
  // cost of its bits from j down is P_j when the best child agrees with h_j,
  // plus the cost of that fixed tail. The tail takes P_(j+1) where h is 0
  // and P_i below where h is 1.
  logic  [1:0][BITS_MAX-1:2][SUM_W-1:0] tail_ones_e5_q;
  band_t [1:0][BITS_MAX-1:0]            agree_e6_q;
  band_t [1:0][BITS_MAX-1:0]            differ_e6_q;

  always_ff @(posedge clk) begin
    for (int axis = 0; axis < 2; axis++) begin
      logic [BITS_MAX-1:2][SUM_W-1:0] ones;
      for (int j = 2; j < BITS_MAX; j++) begin
        ones[j] = pair_e4[axis][j].h ? SUM_W'(pair_e4[axis][j].cost) : '0;
      end
      tail_ones_e5_q[axis][5] <= ones[5];
      tail_ones_e5_q[axis][4] <= ones[4] + ones[5];
      tail_ones_e5_q[axis][3] <= ones[3] + (ones[4] + ones[5]);
      tail_ones_e5_q[axis][2] <= (ones[2] + ones[3]) + (ones[4] + ones[5]);
    end
  end

  always_ff @(posedge clk) begin
    for (int axis = 0; axis < 2; axis++) begin
      for (int j = 0; j < BITS_MAX; j++) begin
        logic [SUM_W-1:0] tail;
        tail = '0;
        if (j + 1 < BITS_MAX && !pair_e5[axis][j+1].h) begin
          tail = SUM_W'(pair_e5[axis][j+1].cost);
        end
        if (j + 2 < BITS_MAX) begin
          tail = tail + tail_ones_e5_q[axis][j+2];
        end
        agree_e6_q[axis][j]  <= $signed(BAND_W'(tail)) + $signed(BAND_W'(pair_e5[axis][j].cost));
        differ_e6_q[axis][j] <= $signed(BAND_W'(tail)) - $signed(BAND_W'(pair_e5[axis][j].cost));
      end
    end
  end

  // Each axis for the prior sums of its level
  apri_pair_t [BITS_MAX-1:0] re_pair;
  apri_pair_t [BITS_MAX-1:0] im_pair;

  dmd_delay #(
      .WIDTH($bits(re_pair)),
      .DEPTH(T_GATHER + 1 - T_FLIP)
  ) u_re_pair_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (pair_e5[0]),
      .delay_out_data(re_pair)
  );

  dmd_delay #(
      .WIDTH($bits(im_pair)),
      .DEPTH(T_UPDATE + 1 - T_FLIP)
  ) u_im_pair_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (pair_e5[1]),
      .delay_out_data(im_pair)
  );

  // ---------------------------------------------------------------------------
  // Diagonal multiples, ready for the slice
  // ---------------------------------------------------------------------------
  // Both axes of a parent share one copy of the multiples
  logic       [PAR-1:0][      6:0][ ODD_W-1:0] diag_thr;
  odd_table_t [PAR-1:0]                        diag_mult;
  logic       [PAR-1:0][NSTEP-1:0][STEP_W-1:0] diag_step;

  dmd_kmult #(
      .REG_IN(T_FATHER > 1),
      .COPIES(PAR),
      .NSTEP (NSTEP),
      .STEP_W(STEP_W)
  ) u_kmult (
      .clk          (clk),
      .kmult_in_r   (ked_in_lat.rdiag[POS]),
      .kmult_e0_thr (diag_thr),
      .kmult_e1_mult(diag_mult),
      .kmult_e2_step(diag_step)
  );

  // ---------------------------------------------------------------------------
  // Enumeration of every parent axis
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  // Lanes past K_MAX only carry zero-forcing flips, which leave as penalties.
  // The valid flag is for the checker's sorted-list property.
  logic [PAR-1:0][1:0][LANES-1:0][KEY_W-1:0] enum_key;
  logic enum_valid;
  // verilator lint_on UNUSEDSIGNAL
  band_t [PAR-1:0][1:0][BITS_MAX-1:0] enum_pen;
  logic [PAR-1:0][1:0][SLICE_W-1:0] enum_slice;
  parent_t [PAR-1:0] parent_e7;
  logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] re_key_e7;

  assign enum_valid = ctl_d[T_ENUM].valid;

  for (genvar j = 0; j < PAR; j++) begin : g_parent
    for (genvar axis = 0; axis < 2; axis++) begin : g_axis
      dmd_kenum #(
          .LANES (LANES),
          .NSTEP (NSTEP),
          .STEP_W(STEP_W)
      ) u_kenum (
          .clk           (clk),
          .enum_e0_c     (father_e0[j][axis]),
          .enum_e0_bits  (ctl_d[T_FATHER].bits),
          .enum_e0_shift (ctl_d[T_FATHER].shift),
          .enum_e0_zf    ((axis == 0) ? ctl_d[T_FATHER].re_zf : ctl_d[T_FATHER].im_zf),
          .enum_e0_thr   (diag_thr[j]),
          .enum_e1_mult  (diag_mult[j]),
          .enum_e2_step  (diag_step[j]),
          .enum_e5_valid (head_e5[j].valid),
          .enum_e5_k     (ctl_d[T_PARENT].k),
          .enum_e5_ped   ((axis == 0) ? head_e5[j].ped : '0),
          .enum_e5_bypass(ctl_d[T_PARENT].bypass),
          .enum_e5_pair  (pair_e5[axis]),
          .enum_e6_agree (agree_e6_q[axis]),
          .enum_e6_differ(differ_e6_q[axis]),
          .enum_out_key  (enum_key[j][axis]),
          .enum_out_pen  (enum_pen[j][axis]),
          .enum_out_slice(enum_slice[j][axis])
      );
    end

    always_comb begin
      parent_e7[j].carry    = carry_e7[j];
      parent_e7[j].prior    = prior_e7[j];
      parent_e7[j].re_slice = enum_slice[j][0];
      parent_e7[j].im_slice = enum_slice[j][1];
      for (int r = 0; r < K_MAX; r++) begin
        parent_e7[j].im_key[r] = enum_key[j][1][r];
        re_key_e7[j][r]        = enum_key[j][0][r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Re selection
  // ---------------------------------------------------------------------------
  logic [PAR-1:0][KEY_W-1:0] re_key;
  logic [PAR-1:0][SRC_W-1:0] re_src;

  if (STAGE == 1) begin : g_root
    // The root's own Re list is the survivor list; the second slot takes its tail
    logic [K_MAX-1:0][KEY_W-1:0] root_key_q;

    always_ff @(posedge clk) begin
      root_key_q <= re_key_e7[0];
    end

    always_comb begin
      for (int n = 0; n < PAR; n++) begin
        int                    rank;
        logic                  fits;
        logic [SRC_RANK_W-1:0] rank_index;
        rank = n + (ctl_gather.second ? PAR : 0);
        fits = rank < K_MAX;
        if (!fits) begin
          rank = 0;
        end
        rank_index = SRC_RANK_W'(rank);
        if (ctl_gather.re_zf || ctl_gather.bypass) begin
          re_key[n] = re_key_e7[n][0];
          re_src[n] = make_src(ctl_gather.second, SRC_PAR_W'(n), '0);
        end else begin
          re_key[n] = !fits ? KEY_NONE :
              ctl_gather.second ? root_key_q[rank_index] : re_key_e7[0][rank_index];
          re_src[n] = make_src(1'b0, '0, rank_index);
        end
      end
    end
  end else begin : g_re_sel
    logic [PAR-1:0][KEY_W-1:0] sel_out_key;
    logic [PAR-1:0][SRC_W-1:0] sel_out_src;
    // verilator lint_off UNUSEDSIGNAL
    logic sel_out_valid;
    logic sel_out_two_slot;
    logic sel_out_second;
    // verilator lint_on UNUSEDSIGNAL

    dmd_ksel u_ksel_re (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (ctl_d[T_ENUM].valid),
        .in_two_slot (ctl_d[T_ENUM].two_slot),
        .in_second   (ctl_d[T_ENUM].second),
        .in_zf       (ctl_d[T_ENUM].re_zf || ctl_d[T_ENUM].bypass),
        .in_k        (ctl_d[T_ENUM].k),
        .in_key      (re_key_e7),
        .out_valid   (sel_out_valid),
        .out_two_slot(sel_out_two_slot),
        .out_second  (sel_out_second),
        .out_key     (sel_out_key),
        .out_src     (sel_out_src)
    );

    // A zero-forcing selection names each survivor's own parent
    assign re_key = sel_out_key;
    assign re_src = sel_out_src;
  end

  // ---------------------------------------------------------------------------
  // Im gather
  // ---------------------------------------------------------------------------
  parent_t [1:0][PAR-1:0] gather_slot;
  parent_t [  PAR-1:0]    gather_parent;

  if (RE_NEXT > 0) begin : g_gather_early
    dmd_slot_pair #(
        .WIDTH($bits(parent_e7)),
        .DEPTH(RE_NEXT - 1),
        .SPLIT(RE_NEXT < LAT_RE)
    ) u_gather_pair (
        .clk           (clk),
        .rst_n         (rst_n),
        .pair_in_second(ctl_d[T_GATHER-1].second),
        .pair_in_data  (parent_e7),
        .pair_out_data (gather_slot)
    );
  end else begin : g_gather_late
    parent_t [PAR-1:0] parent_old;

    always_ff @(posedge clk) begin
      parent_old <= parent_e7;
    end

    assign gather_slot[0] = ctl_gather.second ? parent_old : parent_e7;
    assign gather_slot[1] = parent_e7;
  end

  surv_t [PAR-1:0]                       gather_record;
  ped_t  [PAR-1:0]                       gather_prior;
  logic  [PAR-1:0][      1:0][      6:0] gather_slice;
  logic  [PAR-1:0][K_MAX-1:0][KEY_W-1:0] im_key_g_q;

  for (genvar n = 0; n < PAR; n++) begin : g_gather
    logic slot;
    int   list;

    always_comb begin
      slot = re_src[n][SRC_W-1];
      list = int'(re_src[n][SRC_RANK_W+:SRC_PAR_W]);
      if (list >= PAR) begin
        list = 0;
      end
      gather_parent[n] = gather_slot[slot][list];
    end

    // Record fields for the update, in the survivor's own layout
    always_comb begin
      gather_record[n] = '0;
      for (int i = 0; i < POS; i++) begin
        gather_record[n].c[i] = gather_parent[n].carry.c[i];
      end
      for (int i = 0; i < STAGE - 1; i++) begin
        gather_record[n].sym[POS+1+i] = gather_parent[n].carry.sym[i];
      end
      gather_prior[n]    = gather_parent[n].prior;
      gather_slice[n][0] = gather_parent[n].re_slice;
      gather_slice[n][1] = gather_parent[n].im_slice;
    end

    // First cycle: the Re survivor's key and its parent's Im list
    logic [KEY_W-1:0] re_key_q;
    logic [K_MAX-1:0][KEY_W-1:0] im_list_q;

    always_ff @(posedge clk) begin
      re_key_q  <= re_key[n];
      im_list_q <= gather_parent[n].im_key;
    end

    // Second cycle: keys of the Im list
    always_ff @(posedge clk) begin
      for (int r = 0; r < K_MAX; r++) begin
        logic [PED_W:0] sum;
        sum = {1'b0, re_key_q[PED_W-1:0]} + {1'b0, im_list_q[r][PED_W-1:0]};
        im_key_g_q[n][r] <= (re_key_q[KEY_W-1] || im_list_q[r][KEY_W-1]) ?
            KEY_NONE : {1'b0, sum[PED_W] ? PED_MAX : sum[PED_W-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Im selection
  // ---------------------------------------------------------------------------
  logic [PAR-1:0][KEY_W-1:0] im_sel_key;
  logic [PAR-1:0][SRC_W-1:0] im_sel_src;
  // verilator lint_off UNUSEDSIGNAL
  // The slot fields travel in the stage's own delay line; the checker compares them.
  logic im_sel_valid;
  logic im_sel_two_slot;
  logic im_sel_second;
  // verilator lint_on UNUSEDSIGNAL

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

  // ---------------------------------------------------------------------------
  // Coupling terms and update
  // ---------------------------------------------------------------------------
  dmd_kupd #(
      .STAGE   (STAGE),
      .T_GATHER(T_GATHER)
  ) u_kupd (
      .clk               (clk),
      .rst_n             (rst_n),
      .kupd_in_ctl       (ctl_d),
      .kupd_in_lat       (ked_in_lat),
      .kupd_gather_parent(gather_record),
      .kupd_gather_slice (gather_slice),
      .kupd_gather_src   (re_src),
      .kupd_gather_prior (gather_prior),
      .kupd_re_pair      (re_pair),
      .kupd_im_pair      (im_pair),
      .kupd_enum_pen     (enum_pen),
      .kupd_im_key       (im_sel_key),
      .kupd_im_src       (im_sel_src),
      .kupd_out_surv     (ked_out_surv),
      .kupd_out_pen      (ked_out_pen),
      .kupd_out_prior    (ked_out_prior)
  );

endmodule
