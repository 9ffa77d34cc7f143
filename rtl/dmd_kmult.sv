// =============================================================================
// dmd_kmult.sv : diagonal multiples shared by a stage's enumerations
// =============================================================================

module dmd_kmult
  import dmd_pkg::*;
#(
    parameter int NODD   = 32,
    parameter int MUL_W  = RO_W + 6,
    parameter int NSTEP  = 17,
    parameter int STEP_W = RD_W + 18
) (
    input logic clk,

    // Slot diagonal and PED shift, two cycles before the slice
    input logic [RD_W-1:0] kmult_in_r,
    input logic [SH_W-1:0] kmult_in_shift,

    // Slice thresholds 8 i r, i = 1..7, and odd multiples (2 o + 1) r
    output logic [6:0][MUL_W-1:0] kmult_e0_thr,
    output logic [NODD-1:0][MUL_W-1:0] kmult_e1_mult,

    // Lane steps r and 2 p r, p = 1..16, scaled to the slot's PED shift
    output logic [NSTEP-1:0][STEP_W-1:0] kmult_e2_step
);

  // Largest right shift of a distance (PED shifts reach 27)
  localparam int T_MAX = 13;
  localparam int LEFT_W = $clog2(T_MAX + 1);
  localparam int BASE_W = RD_W + 3;

  // ---------------------------------------------------------------------------
  // Diagonal, registered at the stage input
  // ---------------------------------------------------------------------------
  logic [  RD_W-1:0] r_q;
  logic [LEFT_W-1:0] scale_q;

  always_ff @(posedge clk) begin
    r_q     <= kmult_in_r;
    scale_q <= LEFT_W'(T_MAX) - LEFT_W'(kmult_in_shift >> 1);
  end

  // ---------------------------------------------------------------------------
  // Base multiples 1, 3, 5 and 7 r
  // ---------------------------------------------------------------------------
  logic [BASE_W-1:0] base_e0_q  [4];
  logic [LEFT_W-1:0] scale_e0_q;

  always_ff @(posedge clk) begin
    base_e0_q[0] <= BASE_W'(r_q);
    base_e0_q[1] <= BASE_W'(r_q) + (BASE_W'(r_q) << 1);
    base_e0_q[2] <= BASE_W'(r_q) + (BASE_W'(r_q) << 2);
    base_e0_q[3] <= (BASE_W'(r_q) << 3) - BASE_W'(r_q);
    scale_e0_q   <= scale_q;
  end

  // The thresholds leave from a copy of their own, kept apart because the
  // ports' load would slow the adds of the odd multiples.
  (* keep *) logic [BASE_W-1:0] thr_base_e0_q[4];

  always_ff @(posedge clk) begin
    thr_base_e0_q[0] <= BASE_W'(r_q);
    thr_base_e0_q[1] <= BASE_W'(r_q) + (BASE_W'(r_q) << 1);
    thr_base_e0_q[2] <= BASE_W'(r_q) + (BASE_W'(r_q) << 2);
    thr_base_e0_q[3] <= (BASE_W'(r_q) << 3) - BASE_W'(r_q);
  end

  // Thresholds of the first slice step
  assign kmult_e0_thr[0] = MUL_W'(thr_base_e0_q[0]) << 3;
  assign kmult_e0_thr[1] = MUL_W'(thr_base_e0_q[0]) << 4;
  assign kmult_e0_thr[2] = MUL_W'(thr_base_e0_q[1]) << 3;
  assign kmult_e0_thr[3] = MUL_W'(thr_base_e0_q[0]) << 5;
  assign kmult_e0_thr[4] = MUL_W'(thr_base_e0_q[2]) << 3;
  assign kmult_e0_thr[5] = MUL_W'(thr_base_e0_q[1]) << 4;
  assign kmult_e0_thr[6] = MUL_W'(thr_base_e0_q[3]) << 3;

  // ---------------------------------------------------------------------------
  // Odd multiples, 8 h + l with one add
  // ---------------------------------------------------------------------------
  function automatic logic [ODD_W-1:0] small_multiple(input int m);
    case (m)
      0: return '0;
      1: return ODD_W'(base_e0_q[0]);
      2: return ODD_W'(base_e0_q[0]) << 1;
      3: return ODD_W'(base_e0_q[1]);
      4: return ODD_W'(base_e0_q[0]) << 2;
      5: return ODD_W'(base_e0_q[2]);
      6: return ODD_W'(base_e0_q[1]) << 1;
      default: return ODD_W'(base_e0_q[3]);
    endcase
  endfunction

  odd_table_t odd_e1_q;
  logic [LEFT_W-1:0] scale_e1_q;

  always_ff @(posedge clk) begin
    for (int o = 0; o < NODD; o++) begin
      odd_e1_q[o] <= (small_multiple((2 * o + 1) >> 3) << 3) + small_multiple((2 * o + 1) & 7);
    end
    scale_e1_q <= scale_e0_q;
  end

  for (genvar o = 0; o < NODD; o++) begin : g_odd
    assign kmult_e1_mult[o] = MUL_W'(odd_e1_q[o]);
  end

  // ---------------------------------------------------------------------------
  // Steps scaled by 13 - t, so a lane sum holds m at a fixed place
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    kmult_e2_step[0] <= STEP_W'(odd_e1_q[0]) << scale_e1_q;
    for (int p = 1; p < NSTEP; p++) begin
      kmult_e2_step[p] <= STEP_W'(odd_multiple(odd_e1_q, 2 * p)) << scale_e1_q;
    end
  end

endmodule
