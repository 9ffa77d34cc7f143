// =============================================================================
// dmd_qrd_delay.sv : frame-rate delay line
// =============================================================================

// The line shifts once per frame, in the cycle of frame phase PHASE, and the
// source must present its word in that cycle. The word then sits at the
// output for the four cycles that include the cycle DELAY cycles later.
module dmd_qrd_delay
  import dmd_qrd_pkg::*;
#(
    parameter int WIDTH = 8,
    parameter int DELAY = 4,
    parameter int PHASE = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             delay_valid_in,
    input  logic [WIDTH-1:0] delay_data_in,
    output logic             delay_valid_out,
    output logic [WIDTH-1:0] delay_data_out
);

  localparam int DEPTH = (DELAY - 1) / FRAME + 1;
  localparam int SPAN = (STROBE_LOAD / (WIDTH + 1) > 0) ? STROBE_LOAD / (WIDTH + 1) : 1;
  localparam int COPIES = (DEPTH + SPAN - 1) / SPAN;

  // ---------------------------------------------------------------------------
  // Frame ring copies
  // ---------------------------------------------------------------------------
  // Each group of SPAN stages has a ring of its own, to bound the load of one
  // strobe. A strobe register fed from a shared ring would be merged with it
  // by synthesis, so every copy runs on its own state.
  logic [ FRAME-1:0] ring_q [COPIES];
  logic [COPIES-1:0] strobe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < COPIES; c++) begin
        ring_q[c] <= FRAME'(1);
      end
    end else begin
      for (int c = 0; c < COPIES; c++) begin
        ring_q[c] <= {ring_q[c][FRAME-2:0], ring_q[c][FRAME-1]};
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_strobe
    assign strobe[c] = ring_q[c][PHASE];
  end

  // ---------------------------------------------------------------------------
  // Line
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] valid_q;
  logic [WIDTH-1:0] data_q  [DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (strobe[0]) begin
        valid_q[0] <= delay_valid_in;
      end
      for (int s = 1; s < DEPTH; s++) begin
        if (strobe[s/SPAN]) begin
          valid_q[s] <= valid_q[s-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[0]) begin
      data_q[0] <= delay_data_in;
    end
    for (int s = 1; s < DEPTH; s++) begin
      if (strobe[s/SPAN]) begin
        data_q[s] <= data_q[s-1];
      end
    end
  end

  assign delay_valid_out = valid_q[DEPTH-1];
  assign delay_data_out  = data_q[DEPTH-1];

endmodule
