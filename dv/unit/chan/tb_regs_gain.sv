// =============================================================================
// tb_regs_gain.sv : prior gain derivation over the whole operand range
// =============================================================================

module tb_regs_gain;
  import dmd_pkg::*;

  localparam int DONE_WAIT = 64;
  localparam int RANDOM_PAIRS = 4000;
  localparam logic [GAIN_W-1:0] GAIN_MAX = '1;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               gain_start = 1'b0;
  logic [  INV_W-1:0] gain_start_inv = '0;
  logic [SCALE_W-1:0] gain_start_scale = '0;
  logic               gain_done;
  logic               gain_done_next;
  logic [ GAIN_W-1:0] gain_done_value;

  int                 n_pass = 0;
  int                 n_fail = 0;
  int                 done_cycles = -1;

  always #1ns clk = ~clk;

  dmd_regs_gain u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .gain_start      (gain_start),
      .gain_start_inv  (gain_start_inv),
      .gain_start_scale(gain_start_scale),
      .gain_done       (gain_done),
      .gain_done_next  (gain_done_next),
      .gain_done_value (gain_done_value)
  );

  // ---------------------------------------------------------------------------
  // Reference, algorithm specification section 9.1
  // ---------------------------------------------------------------------------
  function automatic logic [GAIN_W-1:0] gain_of(longint unsigned inv, longint unsigned scale);
    longint unsigned factor = inv * scale;
    longint unsigned gain;
    if (factor == 0) return GAIN_MAX;
    gain = (64'd1 << 32) / factor;
    return (gain > GAIN_MAX) ? GAIN_MAX : GAIN_W'(gain);
  endfunction

  function automatic void chk(bit cond, string msg);
    if (cond) n_pass++;
    else begin
      n_fail++;
      $error("tb_regs_gain: %s", msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Case-seeded operands
  // ---------------------------------------------------------------------------
  // The random pairs are drawn (splitmix64) from +gain_seed, not from the
  // simulator's seed, so a failing pair replays under any simulator.
  int              case_seed;
  longint unsigned rng_state;

  function automatic longint unsigned rng_next();
    longint unsigned z;
    rng_state = rng_state + 64'h9E37_79B9_7F4A_7C15;
    z = rng_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // ---------------------------------------------------------------------------
  // One derivation
  // ---------------------------------------------------------------------------
  // Every derivation must take the same number of cycles, and done_next must
  // lead done by one cycle.
  task automatic derive(logic [INV_W-1:0] inv, logic [SCALE_W-1:0] scale);
    int  waited;
    logic next_seen;
    @(negedge clk);
    gain_start       = 1'b1;
    gain_start_inv   = inv;
    gain_start_scale = scale;
    @(negedge clk);
    gain_start       = 1'b0;
    gain_start_inv   = '1;
    gain_start_scale = '1;
    waited = 1;
    next_seen = 1'b0;
    while (!gain_done && waited < DONE_WAIT) begin
      next_seen = gain_done_next;
      @(negedge clk);
      waited++;
    end
    chk(gain_done, $sformatf("no result for N0_INV %0d, LLR_SCALE %0d", inv, scale));
    chk(next_seen, $sformatf("no done_next before done for N0_INV %0d", inv));
    if (done_cycles < 0) done_cycles = waited;
    chk(waited == done_cycles, $sformatf("result after %0d cycles, first one after %0d", waited,
                                         done_cycles));
    chk(gain_done_value === gain_of(inv, scale),
        $sformatf("N0_INV %0d, LLR_SCALE %0d: G %0d, expected %0d", inv, scale, gain_done_value,
                  gain_of(inv, scale)));
    @(negedge clk);
    chk(!gain_done, "done longer than one cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  // N0_INV of the register block lies in 2^15 to 2^16, so the block itself
  // never forms a factor between 1 and 2^15. The unit is still checked over
  // its whole range, the factors around the ceiling at 2^14 included.
  initial begin
    if (!$value$plusargs("gain_seed=%d", case_seed)) case_seed = 1;
    rng_state = {32'(case_seed), 32'd0};
    $display("tb_regs_gain: case seed %0d", case_seed);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int scale = 0; scale < 256; scale++) begin
      derive(INV_W'(1 << 15), SCALE_W'(scale));
      derive(INV_W'(1 << 16), SCALE_W'(scale));
      derive(INV_W'(65535), SCALE_W'(scale));
    end
    for (int delta = -2; delta <= 2; delta++) begin
      derive(INV_W'((1 << 14) + delta), SCALE_W'(1));
      derive(INV_W'((1 << 13) + delta), SCALE_W'(2));
      derive(INV_W'((1 << 12) + delta), SCALE_W'(4));
    end
    derive('0, SCALE_W'(16));
    derive('1, '1);
    derive(INV_W'(1), SCALE_W'(1));
    for (int i = 0; i < RANDOM_PAIRS; i++) begin
      longint unsigned operands;
      operands = rng_next();
      derive(INV_W'(operands), SCALE_W'(operands >> 32));
    end

    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_regs_gain failed");
    $finish;
  end

endmodule
