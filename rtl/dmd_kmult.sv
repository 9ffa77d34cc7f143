// =============================================================================
// dmd_kmult.sv : diagonal multiples shared by a stage's enumerations
// =============================================================================

module dmd_kmult
  import dmd_pkg::*;
#(
    parameter bit REG_IN = 1'b0,
    parameter int COPIES = 1,
    parameter int NSTEP  = 17,
    parameter int STEP_W = RD_W + 5
) (
    input logic clk,

    // Slot diagonal, one cycle before the slice, or two with REG_IN
    input logic [RD_W-1:0] kmult_in_r,

    // Slice thresholds 8 i r, i = 1..7, and odd multiples (2 o + 1) r, per copy
    output logic       [COPIES-1:0][6:0][ODD_W-1:0] kmult_e0_thr,
    output odd_table_t [COPIES-1:0]                 kmult_e1_mult,

    // Lane steps r and 2 p r, p = 1..16, per copy
    output logic [COPIES-1:0][NSTEP-1:0][STEP_W-1:0] kmult_e2_step
);

  localparam int BASE_W = RD_W + 3;
  localparam int GROUP = 4;
  localparam int GROUPS = (COPIES + GROUP - 1) / GROUP;

  // ---------------------------------------------------------------------------
  // Base multiples 1, 3, 5 and 7 r
  // ---------------------------------------------------------------------------
  // Without REG_IN the diagonal comes straight from a register of the
  // previous unit, and the adds share the cycle with the wire from it.
  logic [RD_W-1:0] diag;
  logic [3:0][BASE_W-1:0] base;

  if (REG_IN) begin : g_reg_in
    logic [RD_W-1:0] diag_q;

    always_ff @(posedge clk) begin
      diag_q <= kmult_in_r;
    end

    assign diag = diag_q;
  end else begin : g_direct
    assign diag = kmult_in_r;
  end

  assign base[0] = BASE_W'(diag);
  assign base[1] = BASE_W'(diag) + (BASE_W'(diag) << 1);
  assign base[2] = BASE_W'(diag) + (BASE_W'(diag) << 2);
  assign base[3] = (BASE_W'(diag) << 3) - BASE_W'(diag);

  // ---------------------------------------------------------------------------
  // Odd multiples, 8 h + l with one add
  // ---------------------------------------------------------------------------
  function automatic logic [ODD_W-1:0] small_multiple(input logic [3:0][BASE_W-1:0] base_in,
                                                      input int m);
    case (m)
      0: return '0;
      1: return ODD_W'(base_in[0]);
      2: return ODD_W'(base_in[0]) << 1;
      3: return ODD_W'(base_in[1]);
      4: return ODD_W'(base_in[0]) << 2;
      5: return ODD_W'(base_in[2]);
      6: return ODD_W'(base_in[1]) << 1;
      default: return ODD_W'(base_in[3]);
    endcase
  endfunction

  // The thresholds and each part of the odd multiples take registers of their
  // own, kept apart because one register would load every adder and
  // comparator of the stage. The slice reads the thresholds straight from
  // their register, because it starts in the next cycle.
  (* keep *)logic       [3:0][BASE_W-1:0] thr_e0_q;
  (* keep *)logic       [3:0][BASE_W-1:0] high_q;
  (* keep *)logic       [3:0][BASE_W-1:0] low_q;
  odd_table_t                   odd;

  always_ff @(posedge clk) begin
    thr_e0_q <= base;
    high_q   <= base;
    low_q    <= base;
  end

  always_comb begin
    for (int o = 0; o < ODD_LEVELS; o++) begin
      odd[o] = (small_multiple(high_q, (2 * o + 1) >> 3) << 3) +
          small_multiple(low_q, (2 * o + 1) & 7);
    end
  end

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  // Each group of four parents reads its own copy of the odd multiples, and
  // each parent its own copy of the steps, registered one cycle before use.
  // The odd multiples leave their adds for one register per group only,
  // because each further register input slows the last carry.
  odd_table_t [GROUPS-1:0] group_mult;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    (* keep *) odd_table_t mult_e1_q;

    always_ff @(posedge clk) begin
      mult_e1_q <= odd;
    end

    assign group_mult[group] = mult_e1_q;
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *) logic [NSTEP-1:0][STEP_W-1:0] step_e2_q;

    always_ff @(posedge clk) begin
      step_e2_q[0] <= STEP_W'(group_mult[copy/GROUP][0]);
      for (int p = 1; p < NSTEP; p++) begin
        step_e2_q[p] <= STEP_W'(odd_multiple(group_mult[copy/GROUP], 2 * p));
      end
    end

    assign kmult_e0_thr[copy][0] = ODD_W'(thr_e0_q[0]) << 3;
    assign kmult_e0_thr[copy][1] = ODD_W'(thr_e0_q[0]) << 4;
    assign kmult_e0_thr[copy][2] = ODD_W'(thr_e0_q[1]) << 3;
    assign kmult_e0_thr[copy][3] = ODD_W'(thr_e0_q[0]) << 5;
    assign kmult_e0_thr[copy][4] = ODD_W'(thr_e0_q[2]) << 3;
    assign kmult_e0_thr[copy][5] = ODD_W'(thr_e0_q[1]) << 4;
    assign kmult_e0_thr[copy][6] = ODD_W'(thr_e0_q[3]) << 3;
    assign kmult_e1_mult[copy]   = group_mult[copy/GROUP];
    assign kmult_e2_step[copy]   = step_e2_q;
  end

endmodule
