// =============================================================================
// dmd_slot_pair.sv : both slots of a two-slot vector
// =============================================================================

module dmd_slot_pair #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1,
    parameter bit SPLIT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Second-slot flag of the slot one cycle before it reads the pair
    input logic             pair_in_second,
    input logic [WIDTH-1:0] pair_in_data,

    output logic [1:0][WIDTH-1:0] pair_out_data
);

  // ---------------------------------------------------------------------------
  // Taps one cycle younger, own and one cycle older
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] early_young;
  logic [WIDTH-1:0] early_own;
  logic [WIDTH-1:0] early_old;

  dmd_delay #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (pair_in_data),
      .delay_out_data(early_young)
  );

  if (SPLIT) begin : g_own
    always_ff @(posedge clk) begin
      early_own <= early_young;
    end
  end else begin : g_same
    assign early_own = early_young;
  end

  always_ff @(posedge clk) begin
    early_old <= early_own;
  end

  // ---------------------------------------------------------------------------
  // Slot resolved a cycle early
  // ---------------------------------------------------------------------------
  // The flag would otherwise load every bit of the reader's select.
  always_ff @(posedge clk) begin
    pair_out_data[0] <= pair_in_second ? early_old : early_own;
    pair_out_data[1] <= pair_in_second ? early_own : early_young;
  end

endmodule
