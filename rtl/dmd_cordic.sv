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
    output logic signed [        WIDTH-1:0] cordic_x_out,
    output logic signed [        WIDTH-1:0] cordic_y_out
);

  localparam int COPIES = 2;
  localparam int COPY_W = (WIDTH + COPIES - 1) / COPIES;
  localparam int PROD_W = WIDTH + KINV_PART_W;
  localparam int SUM_W = WIDTH + KINV_W + 2;
  localparam int TOP_PART = KINV_PARTS - 1;
  localparam int TOP_SHIFT = KINV_W - int'(KINV_SHIFT[TOP_PART]);
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (KINV_W - 1);

  typedef logic signed [PROD_W-1:0] part_t;

  logic signed [        WIDTH-1:0]                    x_q      [CORDIC_STEPS+1];
  logic signed [        WIDTH-1:0]                    y_q      [CORDIC_STEPS+1];
  logic signed [        WIDTH-1:0]                    y_next   [  CORDIC_STEPS];
  logic        [ CORDIC_STEPS-1:0]                    dir_src;
  logic        [CORDIC_SKIP_W-1:0]                    skip_src;
  logic        [       COPIES-1:0][ CORDIC_STEPS-1:0] dir_x;
  logic        [       COPIES-1:0][ CORDIC_STEPS-1:0] dir_y;
  logic        [       COPIES-1:0][CORDIC_SKIP_W-1:0] skip_x;
  logic        [       COPIES-1:0][CORDIC_SKIP_W-1:0] skip_y;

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
    // The direction of each micro-rotation is the sign of y that the one
    // before it leaves. Other channels trail by one cycle and load their
    // copies from a register of their own here, so the sign bit loads only a
    // few registers.
    (* keep *)logic [ CORDIC_STEPS-1:0] dir_fan_q;
    (* keep *)logic [CORDIC_SKIP_W-1:0] skip_fan_q;

    assign dir_src[0] = cordic_y_in[WIDTH-1];
    for (genvar i = 1; i < CORDIC_STEPS; i++) begin : g_dir_src
      assign dir_src[i] = y_next[i-1][WIDTH-1];
    end
    assign skip_src = {skip_x[0][CORDIC_SKIP_W-2:0], cordic_skip_in};

    always_ff @(posedge clk) begin
      dir_fan_q  <= dir_src;
      skip_fan_q <= skip_src;
    end

    assign cordic_dir_out        = dir_fan_q;
    assign cordic_skip_stage_out = skip_fan_q;

    // verilator lint_off UNUSEDSIGNAL
    // Directions and skips come from this channel's own pair in vectoring mode
    logic unused_rotate_in;
    assign unused_rotate_in = ^{cordic_dir_in, cordic_skip_stage_in, rst_n};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_rotate
    assign dir_src               = cordic_dir_in;
    assign skip_src              = cordic_skip_stage_in;

    assign cordic_dir_out        = '0;
    assign cordic_skip_stage_out = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The skip of a rotation channel arrives stage by stage
    logic unused_skip_in;
    assign unused_skip_in = ^{cordic_skip_in, rst_n};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ---------------------------------------------------------------------------
  // Control copies
  // ---------------------------------------------------------------------------
  // Each half of each word registers its own copy of the controls in the cycle
  // before use, so one copy drives some fifteen operand gates. The copies are
  // equal, so they are kept to stop synthesis from joining them into one net
  // whose buffer tree would sit in front of every carry chain.
  for (genvar g = 0; g < COPIES; g++) begin : g_copy
    (* keep *)logic [ CORDIC_STEPS-1:0] dir_x_q;
    (* keep *)logic [ CORDIC_STEPS-1:0] dir_y_q;
    (* keep *)logic [CORDIC_SKIP_W-1:0] skip_x_q;
    (* keep *)logic [CORDIC_SKIP_W-1:0] skip_y_q;

    always_ff @(posedge clk) begin
      dir_x_q  <= dir_src;
      dir_y_q  <= dir_src;
      skip_x_q <= skip_src;
      skip_y_q <= skip_src;
    end

    assign dir_x[g]  = dir_x_q;
    assign dir_y[g]  = dir_y_q;
    assign skip_x[g] = skip_x_q;
    assign skip_y[g] = skip_y_q;
  end

  // ---------------------------------------------------------------------------
  // Micro-rotations
  // ---------------------------------------------------------------------------
  // Each word adds the other word's shifted value, inverted with a carry in
  // to subtract and zero for a skipped micro-rotation
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    logic signed [WIDTH-1:0] x_shift;
    logic signed [WIDTH-1:0] y_shift;
    logic signed [WIDTH-1:0] x_operand;
    logic signed [WIDTH-1:0] y_operand;
    logic                    x_carry;
    logic                    y_carry;
    logic signed [WIDTH-1:0] x_next;

    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    always_comb begin
      for (int b = 0; b < WIDTH; b++) begin
        x_operand[b] = !skip_x[b/COPY_W][i] && (y_shift[b] ^ dir_x[b/COPY_W][i]);
        y_operand[b] = !skip_y[b/COPY_W][i] && (x_shift[b] ^ !dir_y[b/COPY_W][i]);
      end
    end

    assign x_carry   = !skip_x[0][i] && dir_x[0][i];
    assign y_carry   = !skip_y[0][i] && !dir_y[0][i];

    assign x_next    = x_q[i] + x_operand + WIDTH'(x_carry);
    assign y_next[i] = y_q[i] + y_operand + WIDTH'(y_carry);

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
  if ((KINV_W + 1)'(signed'(KINV_PART[0])) + ((KINV_W + 1)'(signed'(KINV_PART[1])) <<< KINV_SHIFT[1])
      + ((KINV_W + 1)'(signed'(KINV_PART[2])) <<< KINV_SHIFT[2]) != (KINV_W + 1)'(KINV))
  begin : g_kinv_check
    $error("KINV parts do not add up to KINV");
  end

  part_t x_part_q[KINV_PARTS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < KINV_PARTS; k++) begin
      if (!skip_x[0][CORDIC_STEPS]) begin
        x_part_q[k] <= PROD_W'(x_q[CORDIC_STEPS]) * PROD_W'(signed'(KINV_PART[k]));
      end else if (k == TOP_PART) begin
        x_part_q[k] <= PROD_W'(x_q[CORDIC_STEPS]) <<< TOP_SHIFT;
      end else begin
        x_part_q[k] <= '0;
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Rounding drops the low bits, and the result is never wider than the input
  logic signed [SUM_W-1:0] x_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign x_sum = (SUM_W'(x_part_q[0]) + (SUM_W'(x_part_q[1]) <<< KINV_SHIFT[1]))
               + ((SUM_W'(x_part_q[2]) <<< KINV_SHIFT[2]) + ROUND_HALF);

  always_ff @(posedge clk) begin
    cordic_x_out <= x_sum[KINV_W+:WIDTH];
  end

  if (VECTOR) begin : g_y_drop
    assign cordic_y_out = '0;

    // verilator lint_off UNUSEDSIGNAL
    // The residual of a vectoring channel is zero by construction
    logic unused_y;
    assign unused_y = ^{y_q[CORDIC_STEPS], y_next[CORDIC_STEPS-1], skip_y[COPIES-1][CORDIC_STEPS]};
    // verilator lint_on UNUSEDSIGNAL
  end else begin : g_y_comp
    part_t                   y_part_q[KINV_PARTS];
    // verilator lint_off UNUSEDSIGNAL
    logic signed [SUM_W-1:0] y_sum;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      for (int k = 0; k < KINV_PARTS; k++) begin
        if (!skip_y[COPIES-1][CORDIC_STEPS]) begin
          y_part_q[k] <= PROD_W'(y_q[CORDIC_STEPS]) * PROD_W'(signed'(KINV_PART[k]));
        end else if (k == TOP_PART) begin
          y_part_q[k] <= PROD_W'(y_q[CORDIC_STEPS]) <<< TOP_SHIFT;
        end else begin
          y_part_q[k] <= '0;
        end
      end
    end

    assign y_sum = (SUM_W'(y_part_q[0]) + (SUM_W'(y_part_q[1]) <<< KINV_SHIFT[1]))
                 + ((SUM_W'(y_part_q[2]) <<< KINV_SHIFT[2]) + ROUND_HALF);

    always_ff @(posedge clk) begin
      cordic_y_out <= y_sum[KINV_W+:WIDTH];
    end
  end

endmodule
