// =============================================================================
// m65_gain_read.sv : prior gain at its read cycle under planted fault m65
// =============================================================================

// Fault m65 clears the ceiling flag at a factor of exactly 2^14. The register
// block reads the gain only while gain_done is high, so the fault changes no
// read value if the quotient register then holds what the faulty flag would
// pass through. The check states that, with the faulty flag written out.
module m65_gain_read
  import dmd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                gain_done,
    input logic [FACTOR_W-1:0] factor_q,
    input logic [  GAIN_W-1:0] quot_q,
    input logic [  GAIN_W-1:0] gain_done_value
);

  localparam logic [FACTOR_W-1:0] FACTOR_SAT = FACTOR_W'(1) << 14;

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
    if (rst_n && gain_done) begin
      assert (gain_done_value == ((factor_q < FACTOR_SAT) ? '1 : quot_q));
    end
  end

endmodule

bind dmd_regs_gain m65_gain_read u_m65_gain_read (
    .clk            (clk),
    .rst_n          (rst_n),
    .gain_done      (gain_done),
    .factor_q       (factor_q),
    .quot_q         (quot_q),
    .gain_done_value(gain_done_value)
);
