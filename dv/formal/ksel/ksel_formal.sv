// =============================================================================
// ksel_formal.sv : formal harness of the selection network
// =============================================================================

module ksel_formal
  import dmd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_zf,
    input logic [K_W-1:0]                       in_k,
    input logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] in_key
);

  logic                      started_q = 1'b0;
  logic                      in_sorted;
  logic                      out_valid;
  logic                      out_two_slot;
  logic                      out_second;
  logic [PAR-1:0][KEY_W-1:0] out_key;
  logic [PAR-1:0][SRC_W-1:0] out_src;

  // The checker bound into dmd_ksel holds the properties
  dmd_ksel u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_two_slot (1'b0),
      .in_second   (1'b0),
      .in_zf       (in_zf),
      .in_k        (in_k),
      .in_key      (in_key),
      .out_valid   (out_valid),
      .out_two_slot(out_two_slot),
      .out_second  (out_second),
      .out_key     (out_key),
      .out_src     (out_src)
  );

  // ---------------------------------------------------------------------------
  // Start from reset
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // One-slot vectors with sorted lists and K from 1 to K_MAX
  // ---------------------------------------------------------------------------
  always_comb begin
    in_sorted = 1'b1;
    for (int list = 0; list < PAR; list++) begin
      for (int rank = 1; rank < K_MAX; rank++) begin
        if (in_key[list][rank] < in_key[list][rank-1]) begin
          in_sorted = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (in_valid) begin
      assume (in_k >= K_W'(1) && in_k <= K_W'(K_MAX));
      assume (in_zf || in_sorted);
    end
  end

endmodule
