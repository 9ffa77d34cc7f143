// =============================================================================
// fold_formal.sv : formal harness of the two-slot fold
// =============================================================================

module fold_formal
  import dmd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_two_slot,
    input logic                                 in_second,
    input logic                                 in_zf,
    input logic [K_W-1:0]                       in_k,
    input logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] in_key
);

  logic                      started_q = 1'b0;
  logic                      prev_first_q;
  logic                      prev_zf_q;
  logic [K_W-1:0]            prev_k_q;
  logic                      out_valid;
  logic                      out_two_slot;
  logic                      out_second;
  logic [PAR-1:0][KEY_W-1:0] out_key;
  logic [PAR-1:0][SRC_W-1:0] out_src;

  // The root registers of the merge tree are cut in the proof script, so the
  // input keys reach nothing. The fold checker bound into dmd_ksel holds the
  // properties, and the root assumptions are bound beside it.
  dmd_ksel u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_two_slot (in_two_slot),
      .in_second   (in_second),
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
  // Slot pattern of the stage: a two-slot vector fills two cycles in a row
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_first_q <= 1'b0;
      prev_zf_q    <= 1'b0;
      prev_k_q     <= '0;
    end else begin
      prev_first_q <= in_valid && in_two_slot && !in_second;
      prev_zf_q    <= in_zf;
      prev_k_q     <= in_k;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (prev_first_q) begin
        assume (in_valid && in_two_slot && in_second && in_zf == prev_zf_q && in_k == prev_k_q);
      end
      if (in_valid && in_two_slot && in_second) begin
        assume (prev_first_q);
      end
      if (in_valid) begin
        assume (in_k != '0);
        assume (in_two_slot || !in_second);
        if (in_two_slot) begin
          assume (in_k > K_W'(PAR) && in_k <= K_W'(K_MAX));
        end else begin
          assume (in_k <= K_W'(PAR));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of a full second slot and of a masked one
  // ---------------------------------------------------------------------------
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  always_comb begin
    if (rst_n && out_valid && out_two_slot && out_second) begin
      cover (out_key[K_MAX-PAR-1] != KEY_NONE);
      cover (out_key[1] == KEY_NONE);
    end
  end

endmodule
