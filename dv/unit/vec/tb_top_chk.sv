// =============================================================================
// tb_top_chk.sv : source rule of the top-level checker
// =============================================================================

// The checker runs with +dmd_no_source_rule, so a broken source rule shows on
// its source_ok flag instead of stopping the run.
module tb_top_chk;
  import dmd_pkg::*;

  localparam int PERIOD = 10;

  logic                   clk;
  logic                   rst_n;
  logic                   chan_tvalid;
  logic                   chan_tready;
  logic [          127:0] chan_tdata;
  logic                   chan_tlast;
  logic [CHAN_USER_W-1:0] chan_tuser;
  logic                   vec_tvalid;
  logic                   vec_tready;
  logic [          127:0] vec_tdata;
  logic                   vec_tlast;
  logic [ VEC_USER_W-1:0] vec_tuser;
  logic                   rec_tvalid;
  logic [ REC_USER_W-1:0] rec_tuser;
  logic                   rec_tlast;

  dmd_top_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_pready (1'b0),
      .chan_tvalid(chan_tvalid),
      .chan_tready(chan_tready),
      .chan_tdata (chan_tdata),
      .chan_tlast (chan_tlast),
      .chan_tuser (chan_tuser),
      .vec_tvalid (vec_tvalid),
      .vec_tready (vec_tready),
      .vec_tdata  (vec_tdata),
      .vec_tlast  (vec_tlast),
      .vec_tuser  (vec_tuser),
      .rec_tvalid (rec_tvalid),
      .rec_tready (1'b1),
      .rec_tdata  ('0),
      .rec_tlast  (rec_tlast),
      .rec_tuser  (rec_tuser),
      .irq        (1'b0)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  int errors;
  int violations;
  int offer_violations;

  // Every accepted vector is answered by a record two cycles later
  logic [1:0] rec_pipe_valid;
  logic [1:0][VEC_USER_W:0] rec_pipe_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_pipe_valid <= '0;
    end else begin
      rec_pipe_valid <= {rec_pipe_valid[0], vec_tvalid && vec_tready};
      rec_pipe_tag   <= {rec_pipe_tag[0], {vec_tlast, vec_tuser}};
    end
  end

  assign rec_tvalid = rec_pipe_valid[1];
  assign rec_tlast  = rec_pipe_tag[1][VEC_USER_W];
  assign rec_tuser  = REC_USER_W'(rec_pipe_tag[1][VEC_USER_W-1:0]);

  always @(negedge clk) begin
    if (rst_n && !u_chk.source_ok) begin
      violations++;
    end
    if (rst_n && !u_chk.offer_ok) begin
      offer_violations++;
    end
  end

  // One beat on either stream, presented at the falling edge
  task automatic chan_beat(int ctx, int tone, int g, logic last);
    chan_tvalid = 1'b1;
    chan_tready = 1'b1;
    chan_tlast  = last;
    chan_tuser  = {GEN_W'(g), TONE_W'(tone), CTX_W'(ctx)};
    chan_tdata  = 128'(tone);
    @(negedge clk);
    chan_tvalid = 1'b0;
    chan_tready = 1'b0;
  endtask

  task automatic chan_write(int ctx, int g, int tones);
    for (int t = 0; t < tones; t++) begin
      for (int b = 0; b < NSS_MAX; b++) begin
        chan_beat(ctx, t, g, (t == tones - 1) && (b == NSS_MAX - 1));
      end
    end
  endtask

  // First beat of a write on offer for some cycles before it is taken
  task automatic chan_offer(int ctx, int g, int cycles);
    chan_tvalid = 1'b1;
    chan_tready = 1'b0;
    chan_tlast  = 1'b0;
    chan_tuser  = {GEN_W'(g), TONE_W'(0), CTX_W'(ctx)};
    chan_tdata  = '0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic vec_beat(int ctx, int tone, int g, logic last);
    vec_tvalid = 1'b1;
    vec_tready = 1'b1;
    vec_tlast  = last;
    vec_tuser  = {GEN_W'(g), TONE_W'(tone), CTX_W'(ctx)};
    vec_tdata  = 128'(tone);
    @(negedge clk);
    vec_tvalid = 1'b0;
    vec_tready = 1'b0;
  endtask

  task automatic expect_violations(int count, string what, int offer_count = -1);
    @(negedge clk);
    if (violations != count) begin
      $error("tb_top_chk: %s: %0d violations flagged, expected %0d", what, violations, count);
      errors++;
    end
    if (offer_count < 0 && offer_violations < violations) begin
      $error("tb_top_chk: %s: %0d offer violations flagged, expected at least %0d", what,
             offer_violations, violations);
      errors++;
    end
    if (offer_count >= 0 && offer_violations != offer_count) begin
      $error("tb_top_chk: %s: %0d offer violations flagged, expected %0d", what, offer_violations,
             offer_count);
      errors++;
    end
    violations       = 0;
    offer_violations = 0;
  endtask

  initial begin
    if (!$test$plusargs("dmd_no_source_rule")) begin
      $fatal(1, "tb_top_chk: run with +dmd_no_source_rule");
    end
    errors           = 0;
    violations       = 0;
    offer_violations = 0;
    chan_tvalid      = 1'b0;
    chan_tready      = 1'b0;
    chan_tdata       = '0;
    chan_tlast       = 1'b0;
    chan_tuser       = '0;
    vec_tvalid       = 1'b0;
    vec_tready       = 1'b0;
    vec_tdata        = '0;
    vec_tlast        = 1'b0;
    vec_tuser        = '0;
    rst_n            = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // First write of a context, its packet, then the next generation
    chan_write(0, 0, 2);
    vec_beat(0, 0, 0, 1'b0);
    vec_beat(0, 1, 0, 1'b1);
    chan_write(0, 1, 2);
    expect_violations(0, "legal sequence");

    // A rewrite of the same generation needs no tlast vector
    chan_write(0, 1, 2);
    expect_violations(0, "rewrite of the same generation");

    // Next generation before the tlast vector of generation 1
    vec_beat(0, 0, 1, 1'b0);
    chan_write(0, 2, 2);
    expect_violations(1, "next generation before tlast");

    // A tlast vector of another context or generation does not count
    vec_beat(1, 0, 2, 1'b1);
    vec_beat(0, 0, 0, 1'b1);
    chan_write(0, 3, 2);
    expect_violations(1, "tlast of another context or generation");

    // Other contexts are independent, and a tlast in the same cycle counts
    chan_write(2, 1, 1);
    vec_tvalid = 1'b1;
    vec_tready = 1'b1;
    vec_tlast  = 1'b1;
    vec_tuser  = {GEN_W'(3), TONE_W'(0), CTX_W'(0)};
    chan_beat(0, 0, 0, 1'b0);
    vec_tvalid = 1'b0;
    vec_tready = 1'b0;
    expect_violations(0, "tlast vector in the cycle of the first beat");

    // Context 1 has generation 0 written and its packet open. Its write of
    // generation 1 waits off the stream while context 3 is written.
    chan_write(1, 0, 1);
    vec_beat(1, 0, 0, 1'b0);
    chan_write(3, 2, 2);
    vec_beat(1, 1, 0, 1'b1);
    chan_write(1, 1, 1);
    expect_violations(0, "waiting write kept off the stream", 0);

    // The same wait with the first beat already on offer holds the stream.
    // It is taken only after the tlast vector, so only the offer is flagged.
    vec_beat(1, 0, 1, 1'b0);
    chan_offer(1, 2, 3);
    vec_beat(1, 1, 1, 1'b1);
    chan_beat(1, 0, 2, 1'b0);
    expect_violations(0, "first beat offered before the tlast vector", 3);
    repeat (4) @(negedge clk);

    if (errors != 0) begin
      $error("tb_top_chk: FAIL, %0d errors", errors);
    end else begin
      $display("tb_top_chk: PASS");
    end
    $finish;
  end

endmodule
