// =============================================================================
// dmd_delay_chk.sv : delay line assertions
// =============================================================================

module dmd_delay_chk #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] delay_in_data,
    input logic [WIDTH-1:0] delay_out_data
);

  localparam int HIST = (DEPTH > 0) ? DEPTH : 1;
  localparam int COUNT_W = $clog2(HIST + 1);

  // ---------------------------------------------------------------------------
  // Input history and fill count
  // ---------------------------------------------------------------------------
  // A RAM line restarts its pointer at reset, so its output is checked only
  // once DEPTH writes have followed the reset.
  logic [  WIDTH-1:0] hist_q   [HIST];
  logic [COUNT_W-1:0] filled_q;
  logic               filled;

  always_ff @(posedge clk) begin
    hist_q[0] <= delay_in_data;
    for (int d = 1; d < HIST; d++) hist_q[d] <= hist_q[d-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled_q <= '0;
    else if (filled_q != COUNT_W'(HIST)) filled_q <= filled_q + 1'b1;
  end

  assign filled = filled_q == COUNT_W'(HIST);

  // ---------------------------------------------------------------------------
  // Output is the input of DEPTH cycles before
  // ---------------------------------------------------------------------------
  if (DEPTH == 0) begin : g_wire
    out_is_in :
    assert property (@(posedge clk) delay_out_data === delay_in_data);
  end else begin : g_line
    out_is_delayed_in :
    assert property (@(posedge clk) disable iff (!rst_n)
        !filled || (delay_out_data === hist_q[DEPTH-1]));
  end

endmodule

bind dmd_delay dmd_delay_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_dmd_delay_chk (.*);
