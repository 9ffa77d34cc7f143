// =============================================================================
// dmd_regs_n0.sv : bit-serial derivation of the N0 noise terms
// =============================================================================

module dmd_regs_n0
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request
    input logic            n0_start,
    input logic [N0_W-1:0] n0_start_value,

    // Result, valid from the done cycle up to the next start
    output logic               n0_done,
    output logic [   N0_W-1:0] n0_done_value,
    output logic [SIGMA_W-1:0] n0_done_sigma,
    output logic [   SH_W-1:0] n0_done_ped_shift,
    output logic [  INV_W-1:0] n0_done_inv
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int EXP_W = 5;
  localparam int RAD_W = N0_W + 8;
  localparam int ROOT_REM_W = SIGMA_W + 3;
  localparam int DIV_REM_W = N0_W + 1;
  localparam int ITER_W = 6;
  localparam int SQRT_STEPS = SIGMA_W;
  localparam int DIV_STEPS = INV_W;
  localparam int DIV_CYCLES = 2 * DIV_STEPS;
  localparam int RUN_CYCLES = (DIV_CYCLES > SQRT_STEPS) ? DIV_CYCLES : SQRT_STEPS;
  localparam logic [EXP_W-1:0] EXP_BIAS = 5'd4;

  typedef enum logic [2:0] {
    N0_IDLE = 3'd0,
    N0_LEAD = 3'd1,
    N0_NORM = 3'd2,
    N0_RUN  = 3'd3,
    N0_DONE = 3'd4
  } n0_state_e;

  n0_state_e                  state_q;
  logic      [    ITER_W-1:0] iter_q;
  logic      [      N0_W-1:0] value_q;
  logic      [     EXP_W-1:0] exp_q;
  logic      [      N0_W-1:0] divisor_q;
  logic      [      N0_W-1:0] div_rem_q;
  logic      [   DIV_REM_W:0] div_diff_q;
  logic      [     INV_W-1:0] quot_q;
  logic      [     RAD_W-1:0] rad_q;
  logic      [ROOT_REM_W-3:0] root_rem_q;
  logic      [   SIGMA_W-1:0] root_q;

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  logic      [     EXP_W-1:0] lead_pos;

  always_comb begin
    lead_pos = '0;
    for (int b = 0; b < N0_W; b++) begin
      if (value_q[b]) begin
        lead_pos = EXP_W'(b);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Square root step, two radicand bits per cycle
  // ---------------------------------------------------------------------------
  // The borrow of the one subtraction decides the step, so no separate
  // comparator sits in front of the remainder select.
  logic [ROOT_REM_W-1:0] root_partial;
  logic [ROOT_REM_W-1:0] root_trial;
  logic [  ROOT_REM_W:0] root_diff;
  logic                  root_take;

  assign root_partial = {root_rem_q, rad_q[RAD_W-1-:2]};
  assign root_trial   = {1'b0, root_q, 2'b01};
  assign root_diff    = {1'b0, root_partial} - {1'b0, root_trial};
  assign root_take    = !root_diff[ROOT_REM_W];

  // ---------------------------------------------------------------------------
  // Reciprocal step, one quotient bit every two cycles
  // ---------------------------------------------------------------------------
  // The 33-bit subtraction and the select behind its borrow do not fit one
  // cycle at the slow corner, so the difference is registered in between.
  logic [DIV_REM_W-1:0] div_partial;
  logic                 div_take;

  assign div_partial = {div_rem_q, 1'b0};
  assign div_take    = !div_diff_q[DIV_REM_W];

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= N0_IDLE;
      iter_q  <= '0;
    end else begin
      unique case (state_q)
        N0_IDLE: begin
          if (n0_start) begin
            state_q <= N0_LEAD;
          end
        end
        N0_LEAD: begin
          state_q <= N0_NORM;
        end
        N0_NORM: begin
          state_q <= N0_RUN;
          iter_q  <= '0;
        end
        N0_RUN: begin
          iter_q <= iter_q + 1'b1;
          if (iter_q == ITER_W'(RUN_CYCLES - 1)) begin
            state_q <= N0_DONE;
          end
        end
        default: begin
          state_q <= N0_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath, qualified by the sequencer state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == N0_IDLE && n0_start) begin
      value_q <= n0_start_value;
    end

    if (state_q == N0_LEAD) begin
      exp_q <= lead_pos;
    end

    if (state_q == N0_NORM) begin
      divisor_q  <= value_q << (EXP_W'(N0_W - 1) - exp_q);
      div_rem_q  <= N0_W'(1) << (N0_W - 2);
      quot_q     <= '0;
      rad_q      <= {value_q, 8'd0};
      root_rem_q <= '0;
      root_q     <= '0;
    end

    if (state_q == N0_RUN && iter_q < ITER_W'(SQRT_STEPS)) begin
      rad_q <= rad_q << 2;
      if (root_take) begin
        root_rem_q <= (ROOT_REM_W - 2)'(root_diff);
        root_q     <= {root_q[SIGMA_W-2:0], 1'b1};
      end else begin
        root_rem_q <= (ROOT_REM_W - 2)'(root_partial);
        root_q     <= {root_q[SIGMA_W-2:0], 1'b0};
      end
    end

    if (state_q == N0_RUN && iter_q < ITER_W'(DIV_CYCLES)) begin
      if (!iter_q[0]) begin
        div_diff_q <= {1'b0, div_partial} - {2'b00, divisor_q};
      end else begin
        quot_q <= {quot_q[INV_W-2:0], div_take};
        if (div_take) begin
          div_rem_q <= N0_W'(div_diff_q);
        end else begin
          div_rem_q <= N0_W'(div_partial);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign n0_done           = (state_q == N0_DONE);
  assign n0_done_value     = value_q;
  assign n0_done_sigma     = root_q;
  assign n0_done_ped_shift = exp_q - EXP_BIAS;
  assign n0_done_inv       = quot_q;

endmodule
