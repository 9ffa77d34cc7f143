// =============================================================================
// tb_chan_qrd.sv : fixed-delay QR unit stand-in for the channel testbench
// =============================================================================

module tb_chan_qrd
  import dmd_pkg::*;
#(
    parameter int DELAY = 40
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   chin_qrd_valid,
    input  qrd_tone_t              chin_qrd_tone,
    output logic                   qrd_chst_wr_valid,
    output logic      [ CTX_W-1:0] qrd_chst_wr_ctx,
    output logic      [ADDR_W-1:0] qrd_chst_wr_addr,
    output logic                   qrd_chst_wr_last,
    output entry_t                 qrd_chst_wr_entry
);

  // The stored entry is the issued tone itself, zero-extended, so the store
  // content can be predicted from the channel beats and the mode.
  if ($bits(qrd_tone_t) > ENTRY_W) begin : g_width_check
    $error("tone wider than a store entry");
  end

  logic      [DELAY-1:0] valid_q;
  qrd_tone_t             tone_q  [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-2:0], chin_qrd_valid};
    end
  end

  always_ff @(posedge clk) begin
    tone_q[0] <= chin_qrd_tone;
    for (int i = 1; i < DELAY; i++) begin
      tone_q[i] <= tone_q[i-1];
    end
  end

  assign qrd_chst_wr_valid = valid_q[DELAY-1];
  assign qrd_chst_wr_ctx   = tone_q[DELAY-1].ctx;
  assign qrd_chst_wr_addr  = tone_q[DELAY-1].addr;
  assign qrd_chst_wr_last  = tone_q[DELAY-1].last;
  assign qrd_chst_wr_entry = entry_t'(ENTRY_W'(tone_q[DELAY-1]));

endmodule
