// =============================================================================
// dmd_qrd_pe.sv : one state row of the Givens array
// =============================================================================

module dmd_qrd_pe
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
#(
    parameter int POS = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    pe_valid_in,
    input  qrd_meta_t               pe_meta_in,
    input  logic      [SIGMA_W-1:0] pe_sigma_in,
    input  rrow_t                   pe_u_in,
    input  zrow_t                   pe_v_in,
    output logic                    pe_valid_out,
    output qrd_meta_t               pe_meta_out,
    output rrow_t                   pe_u_out,
    output zrow_t                   pe_v_out,
    output rrow_t                   pe_r_out,
    output zrow_t                   pe_z_out
);

  // Every word but the pivot of each step trails it by one cycle, so the
  // rotation channels load their control copies from the vectoring channel's
  // registers rather than from the sign bits of its adders
  // ===========================================================================
  // Phase step
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Pre-rotation
  // ---------------------------------------------------------------------------
  logic  pre_negate;
  logic  pre_skip;
  logic  ph_negate_q;
  rrow_t u_trail_q;
  zrow_t v_trail_q;
  rrow_t ph_u_in;
  zrow_t ph_v_in;

  assign pre_negate = pe_u_in[POS].re[RW_W-1];
  assign pre_skip   = (pe_u_in[POS].im == '0) && !pre_negate;

  always_ff @(posedge clk) begin
    ph_negate_q <= pre_negate;
    u_trail_q   <= pe_u_in;
    v_trail_q   <= pe_v_in;
  end

  always_comb begin
    ph_u_in = '0;
    if (pre_negate) begin
      ph_u_in[POS].re = -pe_u_in[POS].re;
      ph_u_in[POS].im = -pe_u_in[POS].im;
    end else begin
      ph_u_in[POS] = pe_u_in[POS];
    end
    for (int k = POS + 1; k < NSS_MAX; k++) begin
      if (ph_negate_q) begin
        ph_u_in[k].re = -u_trail_q[k].re;
        ph_u_in[k].im = -u_trail_q[k].im;
      end else begin
        ph_u_in[k] = u_trail_q[k];
      end
    end
    for (int c = 0; c < NRX_MAX; c++) begin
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

  for (genvar c = 0; c < NRX_MAX; c++) begin : g_ph_v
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

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Row tag through both steps
  // ---------------------------------------------------------------------------
  logic      valid_pipe_q[PE_LAT];
  qrd_meta_t meta_pipe_q [PE_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < PE_LAT; s++) begin
        valid_pipe_q[s] <= 1'b0;
      end
    end else begin
      valid_pipe_q[0] <= pe_valid_in;
      for (int s = 1; s < PE_LAT; s++) begin
        valid_pipe_q[s] <= valid_pipe_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    meta_pipe_q[0] <= pe_meta_in;
    for (int s = 1; s < PE_LAT; s++) begin
      meta_pipe_q[s] <= meta_pipe_q[s-1];
    end
  end

  assign pe_valid_out = valid_pipe_q[PE_LAT-1];
  assign pe_meta_out  = meta_pipe_q[PE_LAT-1];

  // ===========================================================================
  // Real step
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // State select
  // ---------------------------------------------------------------------------
  // Row 0 of a tone starts from the sigma row, every later row takes the state
  // that the previous row of the same tone leaves in this very cycle
  logic  re_first;
  logic  re_first_q;
  logic  re_skip;
  rrow_t state_r;
  rrow_t re_r_in;
  zrow_t re_z_in;

  assign re_first = meta_pipe_q[STEP_LAT-1].row == 2'd0;
  assign re_skip  = ph_u_out[POS].re == '0;

  always_ff @(posedge clk) begin
    re_first_q <= re_first;
  end

  always_comb begin
    re_r_in = state_r;
    if (re_first) begin
      re_r_in[POS].re = RW_W'(pe_sigma_in) <<< (RW_F - SIGMA_F);
      re_r_in[POS].im = '0;
    end
    if (re_first_q) begin
      for (int k = POS + 1; k < NSS_MAX; k++) begin
        re_r_in[k] = '0;
      end
    end
    re_z_in = re_first_q ? '0 : pe_z_out;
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

  for (genvar c = 0; c < NRX_MAX; c++) begin : g_re_v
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
        .cordic_x_out         (pe_z_out[c].re),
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
        .cordic_x_out         (pe_z_out[c].im),
        .cordic_y_out         (pe_v_out[c].im)
    );
  end

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // State row out
  // ---------------------------------------------------------------------------
  // The pivot word leaves one cycle after its vectoring channel, in step with
  // the rotation words
  logic signed [RW_W-1:0] r_pivot_q;

  always_ff @(posedge clk) begin
    r_pivot_q <= state_r[POS].re;
  end

  always_comb begin
    pe_r_out         = state_r;
    pe_r_out[POS].re = r_pivot_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  // The phase step leaves Im of the pivot at zero, the state row keeps no Im
  // word on its diagonal, and only the words after the pivot trail it
  logic unused_ph;
  assign unused_ph = ^{ph_u_out[POS].im, re_r_in[POS].im, u_trail_q[POS:0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
