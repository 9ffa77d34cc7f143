// =============================================================================
// tb_chan_watchdog.sv : cycle watchdog bound into the channel testbench
// =============================================================================

module tb_chan_watchdog (
    input logic clk
);

  // About five times the cycles of a passing default run
  localparam int unsigned LIMIT_DEFAULT = 200_000;

  int unsigned limit;
  int unsigned count;

  initial begin
    if (!$value$plusargs("chan_cycle_limit=%d", limit)) limit = LIMIT_DEFAULT;
    count = 0;
  end

  always @(posedge clk) begin
    count <= count + 1;
    if (count == limit) $fatal(1, "tb_chan_watchdog: no finish after %0d cycles", limit);
  end

endmodule

bind tb_chan tb_chan_watchdog u_watchdog (.clk(clk));
