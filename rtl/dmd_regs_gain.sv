// =============================================================================
// dmd_regs_gain.sv : bit-serial derivation of the prior gain
// =============================================================================

module dmd_regs_gain
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request
    input logic               gain_start,
    input logic [  INV_W-1:0] gain_start_inv,
    input logic [SCALE_W-1:0] gain_start_scale,

    // Result, one cycle
    output logic              gain_done,
    output logic              gain_done_next,
    output logic [GAIN_W-1:0] gain_done_value
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int DIGIT_W = SCALE_W / 2;
  localparam int PART_W = INV_W + DIGIT_W;
  localparam int DIV_STEPS = GAIN_W;
  localparam int RUN_CYCLES = 2 * DIV_STEPS;
  localparam int ITER_W = 6;
  localparam int DIVIDEND_LOG2 = 32;

  // The quotient of 2^32 / F has GAIN_W bits exactly when F is above 2^14.
  // Smaller factors, zero included, take the ceiling, and the remainder
  // starts from the dividend bits above the quotient.
  localparam logic [FACTOR_W-1:0] FACTOR_SAT = FACTOR_W'(1) << (DIVIDEND_LOG2 - GAIN_W);
  localparam logic [FACTOR_W-1:0] REM_START = FACTOR_W'(1) << (DIVIDEND_LOG2 - GAIN_W);
  localparam logic [GAIN_W-1:0] GAIN_MAX = '1;

  typedef enum logic [1:0] {
    GAIN_IDLE = 2'd0,
    GAIN_SUM  = 2'd1,
    GAIN_RUN  = 2'd2,
    GAIN_DONE = 2'd3
  } gain_state_e;

  gain_state_e                state_q;
  logic        [  ITER_W-1:0] iter_q;
  logic        [  PART_W-1:0] part_lo_q;
  logic        [  PART_W-1:0] part_hi_q;
  logic        [FACTOR_W-1:0] factor_q;
  logic                       sat_q;
  logic        [FACTOR_W-1:0] rem_q;
  logic        [  FACTOR_W:0] diff_q;
  logic        [  GAIN_W-1:0] quot_q;

  // ---------------------------------------------------------------------------
  // Factor, over two stages
  // ---------------------------------------------------------------------------
  logic        [FACTOR_W-1:0] factor_sum;

  assign factor_sum = FACTOR_W'(part_lo_q) + (FACTOR_W'(part_hi_q) << DIGIT_W);

  // ---------------------------------------------------------------------------
  // Quotient step, one bit every two cycles
  // ---------------------------------------------------------------------------
  // The difference is registered between the subtraction and the select
  // behind its sign, as in the N0 reciprocal. The remainder stays below
  // the factor, so the sign bit of the difference is its borrow.
  logic [FACTOR_W:0] rem_partial;
  logic              rem_take;

  assign rem_partial = {rem_q, 1'b0};
  assign rem_take    = !diff_q[FACTOR_W];

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GAIN_IDLE;
      iter_q  <= '0;
    end else begin
      unique case (state_q)
        GAIN_IDLE: begin
          if (gain_start) begin
            state_q <= GAIN_SUM;
          end
        end
        GAIN_SUM: begin
          state_q <= GAIN_RUN;
          iter_q  <= '0;
        end
        GAIN_RUN: begin
          iter_q <= iter_q + 1'b1;
          if (iter_q == ITER_W'(RUN_CYCLES - 1)) begin
            state_q <= GAIN_DONE;
          end
        end
        default: begin
          state_q <= GAIN_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath, qualified by the sequencer state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (state_q == GAIN_IDLE && gain_start) begin
      part_lo_q <= PART_W'(gain_start_inv) * PART_W'(gain_start_scale[DIGIT_W-1:0]);
      part_hi_q <= PART_W'(gain_start_inv) * PART_W'(gain_start_scale[SCALE_W-1:DIGIT_W]);
    end

    if (state_q == GAIN_SUM) begin
      factor_q <= factor_sum;
      rem_q    <= REM_START;
      quot_q   <= '0;
    end

    if (state_q == GAIN_RUN && iter_q == '0) begin
      sat_q <= (factor_q <= FACTOR_SAT);
    end

    if (state_q == GAIN_RUN) begin
      if (!iter_q[0]) begin
        diff_q <= rem_partial - {1'b0, factor_q};
      end else begin
        quot_q <= {quot_q[GAIN_W-2:0], rem_take};
        if (rem_take) begin
          rem_q <= FACTOR_W'(diff_q);
        end else begin
          rem_q <= FACTOR_W'(rem_partial);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gain_done       = (state_q == GAIN_DONE);
  assign gain_done_next  = (state_q == GAIN_RUN) && (iter_q == ITER_W'(RUN_CYCLES - 1));
  assign gain_done_value = sat_q ? GAIN_MAX : quot_q;

endmodule
