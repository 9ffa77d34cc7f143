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
  localparam logic signed [KINV_SPLIT:0] KINV_HI = {1'b0, KINV[KINV_W-1:KINV_SPLIT]};
  localparam logic signed [KINV_SPLIT:0] KINV_LO = {1'b0, KINV[KINV_SPLIT-1:0]};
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
    assign unused_rotate_in = ^{cordic_dir_in, cordic_skip_stage_in};
    // verilator lint_on UNUSEDSIGNAL
  end else if (LAG) begin : g_rotate_lag
    // A lagging channel runs one cycle behind its vectoring channel and takes
    // its own registered copy of the controls, which halves their load
    logic [ CORDIC_STEPS-1:0] dir_lag_q;
    logic [CORDIC_SKIP_W-1:0] skip_lag_q;

    always_ff @(posedge clk) begin
      dir_lag_q  <= cordic_dir_in;
      skip_lag_q <= cordic_skip_stage_in;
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
    assign unused_skip_in = cordic_skip_in;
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
  // A skipped operation multiplies by 2^24 so the word passes unchanged
  logic signed [PROD_W-1:0] x_hi_q;
  logic signed [PROD_W-1:0] x_lo_q;
  // verilator lint_off UNUSEDSIGNAL
  // Rounding drops the low bits, and the result is never wider than the input
  logic signed [ SUM_W-1:0] x_sum;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (skip[CORDIC_STEPS]) begin
      x_hi_q <= PROD_W'(x_q[CORDIC_STEPS]) <<< KINV_SPLIT;
      x_lo_q <= '0;
    end else begin
      x_hi_q <= PROD_W'(x_q[CORDIC_STEPS]) * PROD_W'(KINV_HI);
      x_lo_q <= PROD_W'(x_q[CORDIC_STEPS]) * PROD_W'(KINV_LO);
    end
  end

  assign x_sum = (SUM_W'(x_hi_q) <<< KINV_SPLIT) + SUM_W'(x_lo_q) + ROUND_HALF;

  always_ff @(posedge clk) begin
    cordic_x_out <= x_sum[KINV_W+:WIDTH];
  end

  if (VECTOR) begin : g_y_drop
    assign cordic_y_out = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The residual of a vectoring channel is zero by construction
    logic unused_y;
    assign unused_y = ^y_q[CORDIC_STEPS];
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_y_comp
    logic signed [PROD_W-1:0] y_hi_q;
    logic signed [PROD_W-1:0] y_lo_q;
    // verilator lint_off UNUSEDSIGNAL
    logic signed [ SUM_W-1:0] y_sum;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      if (skip[CORDIC_STEPS]) begin
        y_hi_q <= PROD_W'(y_q[CORDIC_STEPS]) <<< KINV_SPLIT;
        y_lo_q <= '0;
      end else begin
        y_hi_q <= PROD_W'(y_q[CORDIC_STEPS]) * PROD_W'(KINV_HI);
        y_lo_q <= PROD_W'(y_q[CORDIC_STEPS]) * PROD_W'(KINV_LO);
      end
    end

    assign y_sum = (SUM_W'(y_hi_q) <<< KINV_SPLIT) + SUM_W'(y_lo_q) + ROUND_HALF;

    always_ff @(posedge clk) begin
      cordic_y_out <= y_sum[KINV_W+:WIDTH];
    end
  end

endmodule
