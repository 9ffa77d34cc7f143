// =============================================================================
// dmd_cordic.sv : pipelined CORDIC channel with gain compensation
// =============================================================================

module dmd_cordic
  import dmd_qrd_pkg::*;
#(
    parameter int WIDTH  = RW_W,
    parameter bit VECTOR = 1'b0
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
    output logic        [ CORDIC_STEPS-1:0] cordic_dir_next_out,
    output logic        [CORDIC_SKIP_W-1:0] cordic_skip_next_out,
    output logic signed [        WIDTH-1:0] cordic_x_out,
    output logic signed [        WIDTH-1:0] cordic_y_out
);

  localparam int PROD_W = WIDTH + KINV_SPLIT + 1;
  localparam int SUM_W = WIDTH + KINV_W + 2;
  localparam int TOP_PART = KINV_PARTS - 1;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (KINV_W - 1);

  typedef logic signed [PROD_W-1:0] part_t;

  logic signed [        WIDTH-1:0] x_q   [CORDIC_STEPS+1];
  logic signed [        WIDTH-1:0] y_q   [CORDIC_STEPS+1];
  logic signed [        WIDTH-1:0] y_next[  CORDIC_STEPS];
  logic        [CORDIC_SKIP_W-1:0] skip;
  logic        [ CORDIC_STEPS-1:0] dir;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    x_q[0] <= cordic_x_in;
    y_q[0] <= cordic_y_in;
  end

  // ---------------------------------------------------------------------------
  // Direction and skip source
  // ---------------------------------------------------------------------------
  if (VECTOR) begin : g_vector
    // The directions are registered apart from the sign bits of y, which load
    // only the adders. They equal those sign bits, so they are kept.
    logic [CORDIC_SKIP_W-1:0] skip_q;
    (* keep *)logic [ CORDIC_STEPS-1:0] dir_q;

    always_ff @(posedge clk) begin
      skip_q <= cordic_skip_next_out;
      dir_q  <= cordic_dir_next_out;
    end

    assign skip = skip_q;
    assign dir = dir_q;

    // Controls of the next cycle, for channels that register their own copy
    assign cordic_dir_next_out[0] = cordic_y_in[WIDTH-1];
    for (genvar i = 1; i < CORDIC_STEPS; i++) begin : g_dir_next
      assign cordic_dir_next_out[i] = y_next[i-1][WIDTH-1];
    end
    assign cordic_skip_next_out  = {skip_q[CORDIC_SKIP_W-2:0], cordic_skip_in};

    assign cordic_dir_out        = dir;
    assign cordic_skip_stage_out = skip;

    // verilator lint_off UNUSEDSIGNAL
    // Directions and skips come from this channel's own pair in vectoring mode
    logic unused_rotate_in;
    assign unused_rotate_in = ^{cordic_dir_in, cordic_skip_stage_in, rst_n};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_rotate
    // Every rotation channel registers its own copy of the controls in the
    // cycle before use, so each copy drives only this channel's selects. The
    // copies equal each other and the vectoring channel's own registers, so
    // they are kept to stop synthesis from joining them into one net with
    // hundreds of loads.
    (* keep *)logic [ CORDIC_STEPS-1:0] dir_copy_q;
    (* keep *)logic [CORDIC_SKIP_W-1:0] skip_copy_q;

    always_ff @(posedge clk) begin
      dir_copy_q  <= cordic_dir_in;
      skip_copy_q <= cordic_skip_stage_in;
    end

    assign skip                  = skip_copy_q;
    assign dir                   = dir_copy_q;

    assign cordic_dir_out        = '0;
    assign cordic_skip_stage_out = '0;
    assign cordic_dir_next_out   = '0;
    assign cordic_skip_next_out  = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The skip of a rotation channel arrives stage by stage
    logic unused_skip_in;
    assign unused_skip_in = ^{cordic_skip_in, rst_n};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  // Both sums of each word are formed, and the direction only picks one
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    logic signed [WIDTH-1:0] x_shift;
    logic signed [WIDTH-1:0] y_shift;
    logic signed [WIDTH-1:0] x_plus;
    logic signed [WIDTH-1:0] x_minus;
    logic signed [WIDTH-1:0] y_plus;
    logic signed [WIDTH-1:0] y_minus;
    logic signed [WIDTH-1:0] x_next;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    assign x_plus  = x_q[i] + y_shift;
    assign x_minus = x_q[i] - y_shift;
    assign y_plus  = y_q[i] + x_shift;
    assign y_minus = y_q[i] - x_shift;

    always_comb begin
      if (skip[i]) begin
        x_next    = x_q[i];
        y_next[i] = y_q[i];
      end else if (dir[i]) begin
        x_next    = x_minus;
        y_next[i] = y_plus;
      end else begin
        x_next    = x_plus;
        y_next[i] = y_minus;
      end
    end

    always_ff @(posedge clk) begin
      x_q[i+1] <= x_next;
      y_q[i+1] <= y_next[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Gain compensation, two stages
  // ---------------------------------------------------------------------------
  // A skipped operation loads its word into the top part and zeroes the
  // others, so the rounded sum of stage two returns the word unchanged and no
  // choice follows the adders.
  logic  skip_comp;
  part_t x_part_q  [KINV_PARTS];

  assign skip_comp = skip[CORDIC_STEPS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < KINV_PARTS; k++) begin
      if (!skip_comp) begin
        x_part_q[k] <= PROD_W'(x_q[CORDIC_STEPS]) * PROD_W'({1'b0, KINV[k*KINV_SPLIT+:KINV_SPLIT]});
      end else if (k == TOP_PART) begin
        x_part_q[k] <= PROD_W'(x_q[CORDIC_STEPS]) <<< KINV_SPLIT;
      end else begin
        x_part_q[k] <= '0;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Rounding drops the low bits, and the result is never wider than the input
  logic signed [SUM_W-1:0] x_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign x_sum = (SUM_W'(x_part_q[0]) + (SUM_W'(x_part_q[1]) <<< KINV_SPLIT))
               + ((SUM_W'(x_part_q[2]) <<< (2 * KINV_SPLIT)) + ROUND_HALF);

  always_ff @(posedge clk) begin
    cordic_x_out <= x_sum[KINV_W+:WIDTH];
  end

  if (VECTOR) begin : g_y_drop
    assign cordic_y_out = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The residual of a vectoring channel is zero by construction
    logic unused_y;
    assign unused_y = ^{y_q[CORDIC_STEPS], y_next[CORDIC_STEPS-1]};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_y_comp
    part_t                   y_part_q[KINV_PARTS];
    // verilator lint_off UNUSEDSIGNAL
    logic signed [SUM_W-1:0] y_sum;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      for (int k = 0; k < KINV_PARTS; k++) begin
        if (!skip_comp) begin
          y_part_q[k] <= PROD_W'(y_q[CORDIC_STEPS]) * PROD_W'({1'b0, KINV[k*KINV_SPLIT+:KINV_SPLIT]});
        end else if (k == TOP_PART) begin
          y_part_q[k] <= PROD_W'(y_q[CORDIC_STEPS]) <<< KINV_SPLIT;
        end else begin
          y_part_q[k] <= '0;
        end
      end
    end

    assign y_sum = (SUM_W'(y_part_q[0]) + (SUM_W'(y_part_q[1]) <<< KINV_SPLIT))
                 + ((SUM_W'(y_part_q[2]) <<< (2 * KINV_SPLIT)) + ROUND_HALF);

    always_ff @(posedge clk) begin
      cordic_y_out <= y_sum[KINV_W+:WIDTH];
    end
  end

endmodule
