// =============================================================================
// dmd_qrd_delay_chk.sv : frame-rate delay line assertions
// =============================================================================

module dmd_qrd_delay_chk
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
#(
    parameter int WIDTH  = 8,
    parameter int DELAY  = 4,
    parameter int COPIES = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [COPIES-1:0] delay_strobes,
    input logic              delay_valid_in,
    input logic [ WIDTH-1:0] delay_data_in,
    input logic              delay_valid_out,
    input logic [ WIDTH-1:0] delay_data_out
);

  logic delay_strobe;

  assign delay_strobe = delay_strobes[0];

  localparam int PTR_W = (DELAY > 1) ? $clog2(DELAY) : 1;
  localparam int FILL_W = $clog2(DELAY + 1);

  typedef struct packed {
    logic             strobe;
    logic             valid;
    logic [WIDTH-1:0] data;
  } sample_t;

  if (DELAY < 1) begin : g_delay_check
    $error("a frame-rate line delays by one cycle at least");
  end

  // ---------------------------------------------------------------------------
  // Frame strobe
  // ---------------------------------------------------------------------------
  // Every window of FRAME cycles holds one strobe, once FRAME cycles have
  // followed the reset, and never more than one
  logic [FRAME-2:0] strobe_hist_q;
  logic [FRAME-1:0] strobe_run_q;
  logic [FRAME-1:0] strobe_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_hist_q <= '0;
      strobe_run_q  <= '0;
    end else begin
      strobe_hist_q <= {strobe_hist_q[FRAME-3:0], delay_strobe};
      strobe_run_q  <= {strobe_run_q[FRAME-2:0], 1'b1};
    end
  end

  assign strobe_window = {strobe_hist_q, delay_strobe};

  strobe_each_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(strobe_window) && (!(&strobe_run_q) || (|strobe_window)));

  // Every stage group's strobe copy is the first
  strobe_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_strobes == {COPIES{delay_strobe}});

  // ---------------------------------------------------------------------------
  // Take on the strobe
  // ---------------------------------------------------------------------------
  // A word presented off the strobe must still be presented in the next cycle,
  // so it waits for the strobe. A source that presents a word for one cycle
  // must therefore present it in the strobe cycle.
  word_waits_for_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (delay_valid_in && !delay_strobe)
      |=> (delay_valid_in && delay_data_in === $past(delay_data_in)));

  // ---------------------------------------------------------------------------
  // Output moves only in the cycle after a strobe
  // ---------------------------------------------------------------------------
  logic             strobe_q;
  logic             valid_out_q;
  logic [WIDTH-1:0] data_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q    <= 1'b1;
      valid_out_q <= 1'b0;
    end else begin
      strobe_q    <= delay_strobe;
      valid_out_q <= delay_valid_out;
    end
  end

  always_ff @(posedge clk) begin
    data_out_q <= delay_data_out;
  end

  out_moves_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      strobe_q || (delay_valid_out == valid_out_q && delay_data_out === data_out_q));

  // ---------------------------------------------------------------------------
  // Word taken on a strobe is at the output DELAY cycles later
  // ---------------------------------------------------------------------------
  // A ring of DELAY inputs, so the entry read in a cycle was written DELAY
  // cycles before it. Entries count only once DELAY cycles have followed the
  // reset.
  sample_t              ring_q [DELAY];
  sample_t              then_in;
  logic    [ PTR_W-1:0] ptr_q;
  logic    [FILL_W-1:0] fill_q;
  logic                 filled;

  assign then_in = ring_q[ptr_q];
  assign filled  = fill_q == FILL_W'(DELAY);

  always_ff @(posedge clk) begin
    ring_q[ptr_q] <= '{strobe: delay_strobe, valid: delay_valid_in, data: delay_data_in};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q  <= '0;
      fill_q <= '0;
    end else begin
      ptr_q <= (ptr_q == PTR_W'(DELAY - 1)) ? '0 : ptr_q + 1'b1;
      if (!filled) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  word_after_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(filled && then_in.strobe)
      || (delay_valid_out == then_in.valid
          && (!then_in.valid || delay_data_out === then_in.data)));

  // ---------------------------------------------------------------------------
  // Antecedent counts
  // ---------------------------------------------------------------------------
  // The permutation lines past row 1 and the sigma lines past position 0 take
  // their word from the line before them, which holds it for a frame. Only
  // these lines see a word off the strobe, because every other source
  // presents its word in the strobe cycle alone.
  localparam string KIND = "dmd_qrd_delay_chk";
  localparam int CHAINED_LINES = ((NRX_MAX > 2) ? NRX_MAX - 2 : 0) + NSS_MAX - 1;

  int unsigned count_strobes;
  int unsigned count_waits;
  int unsigned count_holds;
  int unsigned count_words;

  string fire_path;

  initial begin
    count_strobes = 0;
    count_waits   = 0;
    count_holds   = 0;
    count_words   = 0;

    fire_path = $sformatf("%m");
    dmd_chk_pkg::fire_open(KIND, "lines", fire_path);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_strobes <= count_strobes + 32'(delay_strobe && (&strobe_run_q));
      count_waits   <= count_waits + 32'(delay_valid_in && !delay_strobe);
      count_holds   <= count_holds + 32'(!strobe_q);
      count_words   <= count_words + 32'(filled && then_in.strobe && then_in.valid);
    end
  end

  final begin
    bit traffic;

    traffic = dmd_chk_pkg::fire_required("fires");

    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "strobes", count_strobes, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "waits off the strobe", count_waits, traffic,
                            CHAINED_LINES);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "held outputs", count_holds, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "words after the delay", count_words, traffic);
    dmd_chk_pkg::fire_close(KIND, fire_path);
  end

endmodule

bind dmd_qrd_delay dmd_qrd_delay_chk #(
    .WIDTH (WIDTH),
    .DELAY (DELAY),
    .COPIES(COPIES)
) u_dmd_qrd_delay_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .delay_strobes  (strobe),
    .delay_valid_in (delay_valid_in),
    .delay_data_in  (delay_data_in),
    .delay_valid_out(delay_valid_out),
    .delay_data_out (delay_data_out)
);
