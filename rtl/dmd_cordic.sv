// =============================================================================
// dmd_cordic.sv : pipelined CORDIC channel with gain compensation
// =============================================================================

module dmd_cordic
  import dmd_qrd_pkg::*;
#(
    parameter int WIDTH  = RW_W,
    parameter bit VECTOR = 1'b0,
    parameter bit LAG    = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic signed [        WIDTH-1:0] cordic_x_in,
    input  logic signed [        WIDTH-1:0] cordic_y_in,
    input  logic                            cordic_skip_in,
    input  logic        [ CORDIC_STEPS-1:0] cordic_dir_in,
    input  logic        [CORDIC_SKIP_W-1:0] cordic_skip_stage_in,
    output logic        [ CORDIC_STEPS-1:0] cordic_dir_out,
    output logic        [CORDIC_SKIP_W-1:0] cordic_skip_stage_out,
    output logic signed [        WIDTH-1:0] cordic_x_out,
    output logic signed [        WIDTH-1:0] cordic_y_out
);

  localparam int PROD_W = WIDTH + KINV_SPLIT + 1;
  localparam int SUM_W = WIDTH + KINV_W + 2;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (KINV_W - 1);

  logic signed [WIDTH-1:0] x_q[CORDIC_STEPS+1];
  logic signed [WIDTH-1:0] y_q[CORDIC_STEPS+1];
  logic [CORDIC_SKIP_W-1:0] skip;
  logic [CORDIC_STEPS-1:0] dir;

  assign x_q[0] = cordic_x_in;
  assign y_q[0] = cordic_y_in;

  // ---------------------------------------------------------------------------
  // Direction and skip source
  // ---------------------------------------------------------------------------
  if (VECTOR) begin : g_vector
    logic [CORDIC_SKIP_W-1:1] skip_q;

    always_ff @(posedge clk) begin
      skip_q <= {skip_q[CORDIC_SKIP_W-2:1], cordic_skip_in};
    end

    assign skip = {skip_q, cordic_skip_in};

    for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_dir
      assign dir[i] = y_q[i][WIDTH-1];
    end

    // verilator lint_off UNUSEDSIGNAL
    // Directions and skips come from this channel's own pair in vectoring mode
    logic unused_rotate_in;
    assign unused_rotate_in = ^{cordic_dir_in, cordic_skip_stage_in, rst_n};
    // verilator lint_on UNUSEDSIGNAL
  end else if (LAG) begin : g_rotate_lag
    // A lagging channel runs one cycle behind its vectoring channel and takes
    // its own registered copy of the controls, which halves their load. The
    // skip copy equals the next stage of the vectoring channel's skip, so it
    // is reset to keep synthesis from joining the two.
    logic [ CORDIC_STEPS-1:0] dir_lag_q;
    logic [CORDIC_SKIP_W-1:0] skip_lag_q;

    always_ff @(posedge clk) begin
      dir_lag_q <= cordic_dir_in;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skip_lag_q <= '0;
      end else begin
        skip_lag_q <= cordic_skip_stage_in;
      end
    end

    assign skip = skip_lag_q;
    assign dir  = dir_lag_q;

    // verilator lint_off UNUSEDSIGNAL
    // The skip of a rotation channel arrives stage by stage
    logic unused_skip_in;
    assign unused_skip_in = cordic_skip_in;
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_rotate
    assign skip = cordic_skip_stage_in;
    assign dir  = cordic_dir_in;

    // verilator lint_off UNUSEDSIGNAL
    // The skip of a rotation channel arrives stage by stage
    logic unused_skip_in;
    assign unused_skip_in = ^{cordic_skip_in, rst_n};
    // verilator lint_on UNUSEDSIGNAL
  end

  assign cordic_dir_out = dir;
  assign cordic_skip_stage_out = skip;

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  // A skipped step adds zero, so the controls act before the adder and no
  // choice follows it
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    logic signed [WIDTH-1:0] x_shift;
    logic signed [WIDTH-1:0] y_shift;
    logic signed [WIDTH-1:0] x_term;
    logic signed [WIDTH-1:0] y_term;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_comb begin
      if (skip[i]) begin
        x_term = '0;
        y_term = '0;
      end else if (dir[i]) begin
        x_term = -y_shift;
        y_term = x_shift;
      end else begin
        x_term = y_shift;
        y_term = -x_shift;
      end
    end

    always_ff @(posedge clk) begin
      x_q[i+1] <= x_q[i] + x_term;
      y_q[i+1] <= y_q[i] + y_term;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain compensation, two stages
  // ---------------------------------------------------------------------------
  // Stage one forms the products by the bytes of KINV, stage two adds them
  // with the rounding half. A skipped operation passes its word unchanged.
  typedef logic signed [PROD_W-1:0] part_t;

  function automatic part_t kinv_part(input logic signed [WIDTH-1:0] word, input int k);
    logic signed [KINV_SPLIT:0] digit;
    digit = {1'b0, KINV[k*KINV_SPLIT+:KINV_SPLIT]};
    kinv_part = PROD_W'(word) * PROD_W'(digit);
  endfunction

  function automatic logic signed [WIDTH-1:0] kinv_sum(input part_t parts[KINV_PARTS]);
    logic signed [SUM_W-1:0] sum;
    sum = ROUND_HALF;
    for (int k = 0; k < KINV_PARTS; k++) begin
      sum = sum + (SUM_W'(parts[k]) <<< (k * KINV_SPLIT));
    end
    // Rounding drops the low bits, and the result is never wider than the input
    kinv_sum = sum[KINV_W+:WIDTH];
  endfunction

  logic                    skip_comp;
  part_t                   x_part_q  [KINV_PARTS];
  logic signed [WIDTH-1:0] x_keep_q;

  assign skip_comp = skip[CORDIC_SKIP_W-1];

  always_ff @(posedge clk) begin
    x_keep_q <= x_q[CORDIC_STEPS];
    for (int k = 0; k < KINV_PARTS; k++) begin
      x_part_q[k] <= kinv_part(x_q[CORDIC_STEPS], k);
    end
  end

  always_ff @(posedge clk) begin
    cordic_x_out <= skip_comp ? x_keep_q : kinv_sum(x_part_q);
  end

  if (VECTOR) begin : g_y_drop
    assign cordic_y_out = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The residual of a vectoring channel is zero by construction
    logic unused_y;
    assign unused_y = ^y_q[CORDIC_STEPS];
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_y_comp
    part_t                   y_part_q [KINV_PARTS];
    logic signed [WIDTH-1:0] y_keep_q;

    always_ff @(posedge clk) begin
      y_keep_q <= y_q[CORDIC_STEPS];
      for (int k = 0; k < KINV_PARTS; k++) begin
        y_part_q[k] <= kinv_part(y_q[CORDIC_STEPS], k);
      end
    end

    always_ff @(posedge clk) begin
      cordic_y_out <= skip_comp ? y_keep_q : kinv_sum(y_part_q);
    end
  end

endmodule
