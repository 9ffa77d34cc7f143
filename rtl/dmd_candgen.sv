// =============================================================================
// dmd_candgen.sv : shared shift-and-add odd level multiples
// =============================================================================

module dmd_candgen
  import dmd_pkg::*;
#(
    parameter int NR    = 1,
    parameter int NODD  = 32,
    parameter int MUL_W = RO_W + 6
) (
    input logic clk,

    input logic [NR-1:0][RO_W-1:0] gen_in_r,
    output logic [NR-1:0][NODD-1:0][MUL_W-1:0] gen_out_mult
);

  // ---------------------------------------------------------------------------
  // Base multiples 1, 3, 5 and 7, then 8 h + l
  // ---------------------------------------------------------------------------
  // Every add is split at LOW_W with its carry registered, because a
  // whole-width add misses the clock. The low halves of the base multiples are
  // all that the low halves of 8 h + l read.
  localparam int NBASE = 4;
  localparam int LOW_W = MUL_W / 2;

  typedef logic signed [MUL_W-1:0] base_t[NBASE];

  // Multiple h r for h from 0 to 7
  function automatic logic signed [MUL_W-1:0] high_multiple(input base_t base, input int h);
    case (h)
      1: high_multiple = base[0];
      2: high_multiple = base[0] <<< 1;
      3: high_multiple = base[1];
      4: high_multiple = base[0] <<< 2;
      5: high_multiple = base[2];
      6: high_multiple = base[1] <<< 1;
      7: high_multiple = base[3];
      default: high_multiple = '0;
    endcase
  endfunction

  for (genvar r = 0; r < NR; r++) begin : g_value
    logic signed [MUL_W-1:0] value;
    logic        [MUL_W-1:0] value_q;
    logic        [  LOW_W:0] base_low_q  [1:NBASE-1];
    base_t                   base_q;
    base_t                   base_hold_q;

    assign value = MUL_W'($signed(gen_in_r[r]));

    // Low halves, 7 r as 8 r plus the complement of r plus one
    always_ff @(posedge clk) begin
      value_q <= value;
      base_low_q[1] <= {1'b0, value[LOW_W-1:0]} + {1'b0, value[LOW_W-2:0], 1'b0};
      base_low_q[2] <= {1'b0, value[LOW_W-1:0]} + {1'b0, value[LOW_W-3:0], 2'b0};
      base_low_q[3] <= {1'b0, value[LOW_W-4:0], 3'b0} + {1'b0, ~value[LOW_W-1:0]} + (LOW_W + 1)'(1);
    end

    always_comb begin
      base_q[0] = value_q;
      for (int k = 1; k < NBASE; k++) begin
        base_q[k] = MUL_W'(base_low_q[k][LOW_W-1:0]);
      end
    end

    // High halves
    always_ff @(posedge clk) begin
      base_hold_q[0] <= value_q;
      base_hold_q[1] <= {
        value_q[MUL_W-1:LOW_W] + value_q[MUL_W-2:LOW_W-1] + (MUL_W - LOW_W)'(base_low_q[1][LOW_W]),
        base_low_q[1][LOW_W-1:0]
      };
      base_hold_q[2] <= {
        value_q[MUL_W-1:LOW_W] + value_q[MUL_W-3:LOW_W-2] + (MUL_W - LOW_W)'(base_low_q[2][LOW_W]),
        base_low_q[2][LOW_W-1:0]
      };
      base_hold_q[3] <= {
        value_q[MUL_W-4:LOW_W-3] + ~value_q[MUL_W-1:LOW_W] + (MUL_W - LOW_W)'(base_low_q[3][LOW_W]),
        base_low_q[3][LOW_W-1:0]
      };
    end

    for (genvar o = 0; o < NODD; o++) begin : g_odd
      localparam int HIGH = (2 * o + 1) >> 3;
      localparam int LOW = ((2 * o + 1) & 7) >> 1;

      logic [      LOW_W-1:0] high_low;
      logic [MUL_W-LOW_W-1:0] high_top;
      logic [        LOW_W:0] low_sum_q;

      assign high_low = LOW_W'(high_multiple(base_q, HIGH) <<< 3);
      assign high_top = (MUL_W - LOW_W)'((high_multiple(base_hold_q, HIGH) <<< 3) >>> LOW_W);

      // Low half with its carry
      always_ff @(posedge clk) begin
        low_sum_q <= {1'b0, high_low} + {1'b0, base_q[LOW][LOW_W-1:0]};
      end

      // High half
      always_ff @(posedge clk) begin
        gen_out_mult[r][o][LOW_W-1:0] <= low_sum_q[LOW_W-1:0];
        gen_out_mult[r][o][MUL_W-1:LOW_W] <= high_top + base_hold_q[LOW][MUL_W-1:LOW_W]
            + (MUL_W - LOW_W)'(low_sum_q[LOW_W]);
      end
    end
  end

endmodule
