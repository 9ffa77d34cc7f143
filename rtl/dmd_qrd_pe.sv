// =============================================================================
// dmd_qrd_pe.sv : Givens array element of one state row
// =============================================================================

module dmd_qrd_pe
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
#(
    parameter int POS  = 0,
    parameter int ELEM = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    pe_valid_in,
    input  qrd_meta_t               pe_meta_in,
    input  logic      [SIGMA_W-1:0] pe_sigma_in,
    input  rrow_t                   pe_state_r_in,
    input  zrow_t                   pe_state_z_in,
    input  rrow_t                   pe_u_in,
    input  zrow_t                   pe_v_in,
    output logic                    pe_valid_out,
    output qrd_meta_t               pe_meta_out,
    output rrow_t                   pe_u_out,
    output zrow_t                   pe_v_out,
    output rrow_t                   pe_r_out,
    output zrow_t                   pe_z_out
);

  // Z columns held here, and those the element before hands over
  localparam int ZCOLS = elem_zcols(ELEM);
  localparam int ZPREV = (ELEM > 0) ? elem_zcols(ELEM - 1) : 0;
  localparam int CORE_LAT = PE_LAT - 1;

  // ===========================================================================
  // Input registers
  // ===========================================================================
  logic      valid_in_q;
  qrd_meta_t meta_in_q;
  rrow_t     u_in_q;
  zrow_t     v_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_in_q <= 1'b0;
    end else begin
      valid_in_q <= pe_valid_in;
    end
  end

  // Words before the pivot are zero in every row that reaches this element
  always_ff @(posedge clk) begin
    meta_in_q <= pe_meta_in;
  end

  for (genvar k = 0; k < NSS_MAX; k++) begin : g_u_in
    if (k >= POS) begin : g_word
      rcpx_t word_q;

      always_ff @(posedge clk) begin
        word_q <= pe_u_in[k];
      end

      assign u_in_q[k] = word_q;
    end else begin : g_zero
      assign u_in_q[k] = '0;
    end
  end

  for (genvar c = 0; c < NRX_MAX; c++) begin : g_v_in
    if (c < ZCOLS) begin : g_word
      zcpx_t word_q;

      always_ff @(posedge clk) begin
        word_q <= pe_v_in[c];
      end

      assign v_in_q[c] = word_q;
    end else begin : g_zero
      assign v_in_q[c] = '0;
    end
  end

  // ===========================================================================
  // Phase step
  // ===========================================================================
  // Words after the pivot trail it by one cycle, so the rotation channels take
  // their directions from the vectoring channel's registers

  // ---------------------------------------------------------------------------
  // Pre-rotation
  // ---------------------------------------------------------------------------
  // A row at or above NRX takes neither step, whatever it holds
  logic  pre_negate;
  logic  pre_skip;
  logic  ph_negate_q;
  rrow_t u_trail_q;
  zrow_t v_trail_q;
  rrow_t ph_u_in;
  zrow_t ph_v_in;

  assign pre_negate = meta_in_q.live && u_in_q[POS].re[RW_W-1];
  assign pre_skip   = !meta_in_q.live || ((u_in_q[POS].im == '0) && !pre_negate);

  always_ff @(posedge clk) begin
    ph_negate_q <= pre_negate;
  end

  for (genvar k = 0; k < NSS_MAX; k++) begin : g_u_trail
    if (k > POS) begin : g_word
      rcpx_t word_q;

      always_ff @(posedge clk) begin
        word_q <= u_in_q[k];
      end

      assign u_trail_q[k] = word_q;
    end else begin : g_zero
      assign u_trail_q[k] = '0;
    end
  end

  for (genvar c = 0; c < NRX_MAX; c++) begin : g_v_trail
    if (c < ZCOLS) begin : g_word
      zcpx_t word_q;

      always_ff @(posedge clk) begin
        word_q <= v_in_q[c];
      end

      assign v_trail_q[c] = word_q;
    end else begin : g_zero
      assign v_trail_q[c] = '0;
    end
  end

  always_comb begin
    ph_u_in = '0;
    if (pre_negate) begin
      ph_u_in[POS].re = -u_in_q[POS].re;
      ph_u_in[POS].im = -u_in_q[POS].im;
    end else begin
      ph_u_in[POS] = u_in_q[POS];
    end
    for (int k = POS + 1; k < NSS_MAX; k++) begin
      if (ph_negate_q) begin
        ph_u_in[k].re = -u_trail_q[k].re;
        ph_u_in[k].im = -u_trail_q[k].im;
      end else begin
        ph_u_in[k] = u_trail_q[k];
      end
    end
    ph_v_in = '0;
    for (int c = 0; c < ZCOLS; c++) begin
      if (ph_negate_q) begin
        ph_v_in[c].re = -v_trail_q[c].re;
        ph_v_in[c].im = -v_trail_q[c].im;
      end else begin
        ph_v_in[c] = v_trail_q[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phase CORDIC channels
  // ---------------------------------------------------------------------------
  // Rotation channels take their directions from the vectoring channel and
  // leave their own direction outputs open
  // verilator lint_off PINCONNECTEMPTY
  logic  [ CORDIC_STEPS-1:0] ph_dir;
  logic  [CORDIC_SKIP_W-1:0] ph_skip;
  rrow_t                     ph_u_out;
  zrow_t                     ph_v_out;

  dmd_cordic #(
      .WIDTH (RW_W),
      .VECTOR(1'b1)
  ) u_ph_vector (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cordic_x_in          (ph_u_in[POS].re),
      .cordic_y_in          (ph_u_in[POS].im),
      .cordic_skip_in       (pre_skip),
      .cordic_dir_in        ('0),
      .cordic_skip_stage_in ('0),
      .cordic_dir_out       (ph_dir),
      .cordic_skip_stage_out(ph_skip),
      .cordic_x_out         (ph_u_out[POS].re),
      .cordic_y_out         (ph_u_out[POS].im)
  );

  for (genvar k = 0; k < POS; k++) begin : g_ph_u_zero
    assign ph_u_out[k] = '0;
  end

  for (genvar k = POS + 1; k < NSS_MAX; k++) begin : g_ph_u
    dmd_cordic #(
        .WIDTH (RW_W),
        .VECTOR(1'b0)
    ) u_ph_rotate (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cordic_x_in          (ph_u_in[k].re),
        .cordic_y_in          (ph_u_in[k].im),
        .cordic_skip_in       (1'b0),
        .cordic_dir_in        (ph_dir),
        .cordic_skip_stage_in (ph_skip),
        .cordic_dir_out       (),
        .cordic_skip_stage_out(),
        .cordic_x_out         (ph_u_out[k].re),
        .cordic_y_out         (ph_u_out[k].im)
    );
  end

  for (genvar c = 0; c < ZCOLS; c++) begin : g_ph_v
    dmd_cordic #(
        .WIDTH (ZW_W),
        .VECTOR(1'b0)
    ) u_ph_rotate (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cordic_x_in          (ph_v_in[c].re),
        .cordic_y_in          (ph_v_in[c].im),
        .cordic_skip_in       (1'b0),
        .cordic_dir_in        (ph_dir),
        .cordic_skip_stage_in (ph_skip),
        .cordic_dir_out       (),
        .cordic_skip_stage_out(),
        .cordic_x_out         (ph_v_out[c].re),
        .cordic_y_out         (ph_v_out[c].im)
    );
  end

  for (genvar c = ZCOLS; c < NRX_MAX; c++) begin : g_ph_v_zero
    assign ph_v_out[c] = '0;
  end

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Row tag through both steps
  // ---------------------------------------------------------------------------
  logic      valid_pipe_q[CORE_LAT];
  qrd_meta_t meta_pipe_q [CORE_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < CORE_LAT; s++) begin
        valid_pipe_q[s] <= 1'b0;
      end
    end else begin
      valid_pipe_q[0] <= valid_in_q;
      for (int s = 1; s < CORE_LAT; s++) begin
        valid_pipe_q[s] <= valid_pipe_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    meta_pipe_q[0] <= meta_in_q;
    for (int s = 1; s < CORE_LAT; s++) begin
      meta_pipe_q[s] <= meta_pipe_q[s-1];
    end
  end

  assign pe_valid_out = valid_pipe_q[CORE_LAT-1];
  assign pe_meta_out  = meta_pipe_q[CORE_LAT-1];

  // ===========================================================================
  // Real step
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Starting state row
  // ---------------------------------------------------------------------------
  // Sigma row or the handed over state row. The pivot is due a cycle ahead,
  // so the other words take one more register.
  rrow_t start_r;
  zrow_t start_z;
  logic signed [RW_W-1:0] start_pivot;

  if (ELEM == 0) begin : g_start_sigma
    logic [SIGMA_W-1:0] sigma_q;

    always_ff @(posedge clk) begin
      sigma_q <= pe_sigma_in;
    end

    assign start_pivot = RW_W'(sigma_q) <<< (RW_F - SIGMA_F);
    assign start_r     = '0;
    assign start_z     = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The first element of a state row starts from sigma alone
    logic unused_state_in;
    assign unused_state_in = ^{pe_state_r_in, pe_state_z_in};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_start_handover
    logic signed [RW_W-1:0] pivot_q;
    rrow_t                  state_r_skew_q;
    zrow_t                  state_z_skew_q;

    always_ff @(posedge clk) begin
      pivot_q <= pe_state_r_in[POS].re;
    end

    for (genvar k = 0; k < NSS_MAX; k++) begin : g_state_r
      if (k > POS) begin : g_word
        rcpx_t word_q;
        rcpx_t word_skew_q;

        always_ff @(posedge clk) begin
          word_q      <= pe_state_r_in[k];
          word_skew_q <= word_q;
        end

        assign state_r_skew_q[k] = word_skew_q;
      end else begin : g_zero
        assign state_r_skew_q[k] = '0;
      end
    end

    for (genvar c = 0; c < NRX_MAX; c++) begin : g_state_z
      if (c < ZPREV) begin : g_word
        zcpx_t word_q;
        zcpx_t word_skew_q;

        always_ff @(posedge clk) begin
          word_q      <= pe_state_z_in[c];
          word_skew_q <= word_q;
        end

        assign state_z_skew_q[c] = word_skew_q;
      end else begin : g_zero
        assign state_z_skew_q[c] = '0;
      end
    end

    assign start_pivot = pivot_q;
    assign start_r     = state_r_skew_q;
    assign start_z     = state_z_skew_q;

    // verilator lint_off UNUSEDSIGNAL
    // The pivot is real, and the element before holds fewer Z columns
    logic unused_state_in;
    assign unused_state_in = ^{pe_sigma_in, pe_state_r_in, pe_state_z_in};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ---------------------------------------------------------------------------
  // State select
  // ---------------------------------------------------------------------------
  // A later row takes the state its previous row leaves in this cycle
  logic  re_first;
  logic  re_first_q;
  logic  re_skip;
  rrow_t state_r;
  zrow_t state_z;
  rrow_t re_r_in;
  zrow_t re_z_in;

  assign re_first = meta_pipe_q[STEP_LAT-1].row[ELEM_ROW_W-1:0] == '0;
  assign re_skip  = !meta_pipe_q[STEP_LAT-1].live || (ph_u_out[POS].re == '0);

  always_ff @(posedge clk) begin
    re_first_q <= re_first;
  end

  always_comb begin
    re_r_in = state_r;
    if (re_first) begin
      re_r_in[POS].re = start_pivot;
      re_r_in[POS].im = '0;
    end
    if (re_first_q) begin
      for (int k = POS + 1; k < NSS_MAX; k++) begin
        re_r_in[k] = start_r[k];
      end
    end
    re_z_in = re_first_q ? start_z : state_z;
  end

  // ---------------------------------------------------------------------------
  // Real CORDIC channels
  // ---------------------------------------------------------------------------
  // verilator lint_off PINCONNECTEMPTY
  logic [ CORDIC_STEPS-1:0] re_dir;
  logic [CORDIC_SKIP_W-1:0] re_skip_stage;

  dmd_cordic #(
      .WIDTH (RW_W),
      .VECTOR(1'b1)
  ) u_re_vector (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cordic_x_in          (re_r_in[POS].re),
      .cordic_y_in          (ph_u_out[POS].re),
      .cordic_skip_in       (re_skip),
      .cordic_dir_in        ('0),
      .cordic_skip_stage_in ('0),
      .cordic_dir_out       (re_dir),
      .cordic_skip_stage_out(re_skip_stage),
      .cordic_x_out         (state_r[POS].re),
      .cordic_y_out         ()
  );

  assign state_r[POS].im = '0;

  for (genvar k = 0; k < POS + 1; k++) begin : g_u_zero
    assign pe_u_out[k] = '0;
  end

  for (genvar k = 0; k < POS; k++) begin : g_r_zero
    assign state_r[k] = '0;
  end

  for (genvar k = POS + 1; k < NSS_MAX; k++) begin : g_re_u
    dmd_cordic #(
        .WIDTH (RW_W),
        .VECTOR(1'b0)
    ) u_re_rotate_re (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cordic_x_in          (re_r_in[k].re),
        .cordic_y_in          (ph_u_out[k].re),
        .cordic_skip_in       (1'b0),
        .cordic_dir_in        (re_dir),
        .cordic_skip_stage_in (re_skip_stage),
        .cordic_dir_out       (),
        .cordic_skip_stage_out(),
        .cordic_x_out         (state_r[k].re),
        .cordic_y_out         (pe_u_out[k].re)
    );

    dmd_cordic #(
        .WIDTH (RW_W),
        .VECTOR(1'b0)
    ) u_re_rotate_im (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cordic_x_in          (re_r_in[k].im),
        .cordic_y_in          (ph_u_out[k].im),
        .cordic_skip_in       (1'b0),
        .cordic_dir_in        (re_dir),
        .cordic_skip_stage_in (re_skip_stage),
        .cordic_dir_out       (),
        .cordic_skip_stage_out(),
        .cordic_x_out         (state_r[k].im),
        .cordic_y_out         (pe_u_out[k].im)
    );
  end

  for (genvar c = 0; c < ZCOLS; c++) begin : g_re_v
    dmd_cordic #(
        .WIDTH (ZW_W),
        .VECTOR(1'b0)
    ) u_re_rotate_re (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cordic_x_in          (re_z_in[c].re),
        .cordic_y_in          (ph_v_out[c].re),
        .cordic_skip_in       (1'b0),
        .cordic_dir_in        (re_dir),
        .cordic_skip_stage_in (re_skip_stage),
        .cordic_dir_out       (),
        .cordic_skip_stage_out(),
        .cordic_x_out         (state_z[c].re),
        .cordic_y_out         (pe_v_out[c].re)
    );

    dmd_cordic #(
        .WIDTH (ZW_W),
        .VECTOR(1'b0)
    ) u_re_rotate_im (
        .clk                  (clk),
        .rst_n                (rst_n),
        .cordic_x_in          (re_z_in[c].im),
        .cordic_y_in          (ph_v_out[c].im),
        .cordic_skip_in       (1'b0),
        .cordic_dir_in        (re_dir),
        .cordic_skip_stage_in (re_skip_stage),
        .cordic_dir_out       (),
        .cordic_skip_stage_out(),
        .cordic_x_out         (state_z[c].im),
        .cordic_y_out         (pe_v_out[c].im)
    );
  end

  for (genvar c = ZCOLS; c < NRX_MAX; c++) begin : g_re_v_zero
    assign state_z[c]  = '0;
    assign pe_v_out[c] = '0;
  end

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // State row out
  // ---------------------------------------------------------------------------
  // Pivot one cycle late, in step with the rotation words
  logic signed [RW_W-1:0] r_pivot_q;

  always_ff @(posedge clk) begin
    r_pivot_q <= state_r[POS].re;
  end

  always_comb begin
    pe_r_out         = state_r;
    pe_r_out[POS].re = r_pivot_q;
  end

  assign pe_z_out = state_z;

  // verilator lint_off UNUSEDSIGNAL
  // Zero Im words of the pivot and untaken words and columns
  logic unused_ph;
  assign unused_ph = ^{ph_u_out[POS].im, re_r_in[POS].im, pe_u_in, pe_v_in, u_in_q, v_in_q,
                       u_trail_q, v_trail_q, ph_v_in, ph_v_out, re_z_in,
                       meta_pipe_q[STEP_LAT-1].row};
  // verilator lint_on UNUSEDSIGNAL

endmodule
