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
  // Base multiples 1, 3, 5 and 7, then 8 h + l with one add
  // ---------------------------------------------------------------------------
  localparam int NBASE = 4;

  for (genvar r = 0; r < NR; r++) begin : g_value
    logic signed [MUL_W-1:0] value;
    logic signed [MUL_W-1:0] base_q[NBASE];
    logic signed [MUL_W-1:0] high[8];

    assign value = MUL_W'($signed(gen_in_r[r]));

    always_ff @(posedge clk) begin
      base_q[0] <= value;
      base_q[1] <= value + (value <<< 1);
      base_q[2] <= value + (value <<< 2);
      base_q[3] <= (value <<< 3) - value;
    end

    assign high[0] = '0;
    assign high[1] = base_q[0];
    assign high[2] = base_q[0] <<< 1;
    assign high[3] = base_q[1];
    assign high[4] = base_q[0] <<< 2;
    assign high[5] = base_q[2];
    assign high[6] = base_q[1] <<< 1;
    assign high[7] = base_q[3];

    for (genvar o = 0; o < NODD; o++) begin : g_odd
      always_ff @(posedge clk) begin
        gen_out_mult[r][o] <= (high[(2*o+1)>>3] <<< 3) + base_q[((2*o+1)&7)>>1];
      end
    end
  end

endmodule
