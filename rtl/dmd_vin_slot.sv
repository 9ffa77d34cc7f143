// =============================================================================
// dmd_vin_slot.sv : two-slot flag of every context and tone
// =============================================================================

module dmd_vin_slot
  import dmd_pkg::*;
(
    input logic clk,

    // Writes beside the store writes of the QR unit
    input logic              qrd_vin_slot_valid,
    input logic [ CTX_W-1:0] qrd_vin_slot_ctx,
    input logic [TONE_W-1:0] qrd_vin_slot_tone,
    input logic              qrd_vin_slot_two,

    // Read with the head vector's fields
    input  logic [ CTX_W-1:0] vin_slot_ctx,
    input  logic [TONE_W-1:0] vin_slot_tone,
    output logic              slot_vin_two
);

  // The tone splits into a row, selected with the context, and a column
  localparam int TONE_AW = $clog2(TONES);
  localparam int COL_W = (TONE_AW + 1) / 2;
  localparam int ROW_W = TONE_AW - COL_W;
  localparam int COLS = 2 ** COL_W;
  localparam int ROWS = (TONES + COLS - 1) / COLS;

  // Tones at or above TONES are beyond every context's length, so their
  // vectors never read the table
  if (TONE_AW < TONE_W) begin : g_short
    logic unused_tone;
    assign unused_tone = ^{qrd_vin_slot_tone[TONE_W-1:TONE_AW], vin_slot_tone[TONE_W-1:TONE_AW]};
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic [NCTX-1:0][ROWS-1:0] wr_line;
  logic [COLS-1:0]           wr_col;

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        wr_line[c][r] = qrd_vin_slot_valid && (qrd_vin_slot_ctx == CTX_W'(c)) &&
            (qrd_vin_slot_tone[TONE_AW-1:COL_W] == ROW_W'(r));
      end
    end
    for (int l = 0; l < COLS; l++) begin
      wr_col[l] = (qrd_vin_slot_tone[COL_W-1:0] == COL_W'(l));
    end
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  // The table has no reset. A vector reads it only when it is admitted OK,
  // which needs its context READY or DRAIN, and the bit of every tone below
  // the length is written with that tone's store write before then.
  logic [NCTX-1:0][ROWS-1:0][COLS-1:0] table_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int l = 0; l < COLS; l++) begin
          if (wr_line[c][r] && wr_col[l]) begin
            table_q[c][r][l] <= qrd_vin_slot_two;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  // One-hot selects straight from the port fields, with no address sum, then
  // an AND-OR over the columns of each row and over the rows
  logic [NCTX-1:0][ROWS-1:0] rd_line;
  logic [COLS-1:0]           rd_col;
  logic [NCTX-1:0][ROWS-1:0] row_bit;

  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        rd_line[c][r] = (vin_slot_ctx == CTX_W'(c)) &&
            (vin_slot_tone[TONE_AW-1:COL_W] == ROW_W'(r));
      end
    end
    for (int l = 0; l < COLS; l++) begin
      rd_col[l] = (vin_slot_tone[COL_W-1:0] == COL_W'(l));
    end
  end

  always_comb begin
    slot_vin_two = 1'b0;
    for (int c = 0; c < NCTX; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        row_bit[c][r] = |(table_q[c][r] & rd_col);
        slot_vin_two  = slot_vin_two | (rd_line[c][r] & row_bit[c][r]);
      end
    end
  end

endmodule
