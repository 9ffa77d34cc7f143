// =============================================================================
// tb_top_chk_marks.sv : tlast marks of the top checker's source rule
// =============================================================================

// Runs with +dmd_no_source_rule, as tb_top_chk does, and counts the cycles
// in which the checker's source_ok and offer_ok flags are low.
module tb_top_chk_marks;
  import dmd_pkg::*;

  localparam int PERIOD = 10;

  logic                   clk;
  logic                   rst_n;
  logic                   chan_tvalid;
  logic                   chan_tlast;
  logic [CHAN_USER_W-1:0] chan_tuser;
  logic                   vec_tvalid;
  logic                   vec_tlast;
  logic [ VEC_USER_W-1:0] vec_tuser;

  int                     errors;
  int                     violations;
  int                     offer_violations;

  dmd_top_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_pready (1'b0),
      .chan_tvalid(chan_tvalid),
      .chan_tready(chan_tvalid),
      .chan_tdata ('0),
      .chan_tlast (chan_tlast),
      .chan_tuser (chan_tuser),
      .vec_tvalid (vec_tvalid),
      .vec_tready (vec_tvalid),
      .vec_tdata  ('0),
      .vec_tlast  (vec_tlast),
      .vec_tuser  (vec_tuser),
      .rec_tvalid (1'b0),
      .rec_tready (1'b1),
      .rec_tdata  ('0),
      .rec_tlast  (1'b0),
      .rec_tuser  ('0),
      .irq        (1'b0)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(negedge clk) begin
    if (rst_n && !u_chk.source_ok) begin
      violations++;
    end
    if (rst_n && !u_chk.offer_ok) begin
      offer_violations++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus, one beat a cycle, presented at the falling edge
  // ---------------------------------------------------------------------------
  task automatic restart();
    chan_tvalid = 1'b0;
    vec_tvalid  = 1'b0;
    rst_n       = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    violations       = 0;
    offer_violations = 0;
  endtask

  // A write of one beat, which is its first and its last
  task automatic write(int ctx, int g);
    chan_tvalid = 1'b1;
    chan_tlast  = 1'b1;
    chan_tuser  = {GEN_W'(g), TONE_W'(0), CTX_W'(ctx)};
    @(negedge clk);
    chan_tvalid = 1'b0;
  endtask

  task automatic vector(int ctx, int g, logic last);
    vec_tvalid = 1'b1;
    vec_tlast  = last;
    vec_tuser  = {1'b0, GEN_W'(g), TONE_W'(0), CTX_W'(ctx)};
    @(negedge clk);
    vec_tvalid = 1'b0;
  endtask

  // The tlast vector accepted in the cycle of a write's first beat
  task automatic write_with_vector(int ctx, int g, int vec_ctx, int vec_g);
    vec_tvalid = 1'b1;
    vec_tlast  = 1'b1;
    vec_tuser  = {1'b0, GEN_W'(vec_g), TONE_W'(0), CTX_W'(vec_ctx)};
    write(ctx, g);
    vec_tvalid = 1'b0;
  endtask

  task automatic expect_flags(int count, string what);
    @(negedge clk);
    if (violations != count || offer_violations != count) begin
      $error("tb_top_chk_marks: %s: %0d violations and %0d offer violations, expected %0d each",
             what, violations, offer_violations, count);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  initial begin
    if (!$test$plusargs("dmd_no_source_rule")) begin
      $fatal(1, "tb_top_chk_marks: run with +dmd_no_source_rule");
    end
    errors      = 0;
    chan_tvalid = 1'b0;
    chan_tlast  = 1'b0;
    chan_tuser  = '0;
    vec_tvalid  = 1'b0;
    vec_tlast   = 1'b0;
    vec_tuser   = '0;

    // Legal: the tlast vector of generation 1 expired before its write
    restart();
    write(0, 0);
    vector(0, 0, 1'b1);
    vector(0, 1, 1'b1);
    write(0, 1);
    write(0, 2);
    expect_flags(0, "tlast vector accepted before its write");

    // Legal: the same vector accepted in the cycle of its write's first beat
    restart();
    write(0, 0);
    vector(0, 0, 1'b1);
    write_with_vector(0, 1, 0, 1);
    write(0, 2);
    expect_flags(0, "tlast vector in the cycle of its write's first beat");

    // Legal: accepted early before a context's first write
    restart();
    vector(3, 2, 1'b1);
    write(3, 2);
    write(3, 3);
    expect_flags(0, "tlast vector accepted before the first write");

    // Broken: the vector accepted early carries no tlast
    restart();
    write(0, 0);
    vector(0, 0, 1'b1);
    vector(0, 1, 1'b0);
    write(0, 1);
    write(0, 2);
    expect_flags(1, "early vector without tlast");

    // Broken: the early tlast vector is of another context
    restart();
    write(1, 0);
    vector(1, 0, 1'b1);
    vector(2, 1, 1'b1);
    write(1, 1);
    write(1, 2);
    expect_flags(1, "early tlast vector of another context");

    // Broken: a second tlast vector of generation 0, accepted after the
    // write of generation 1 began, does not close the next packet of
    // generation 0 four writes later
    restart();
    write(0, 0);
    vector(0, 0, 1'b1);
    write(0, 1);
    vector(0, 0, 1'b1);
    for (int g = 1; g < 4; g++) begin
      vector(0, g, 1'b1);
      write(0, (g + 1) % 4);
    end
    write(0, 1);
    expect_flags(1, "stale tlast vector of a closed packet");

    // Broken: an early tlast vector of generation 2 does not close
    // generation 1
    restart();
    write(0, 0);
    vector(0, 0, 1'b1);
    vector(0, 2, 1'b1);
    write(0, 1);
    write(0, 2);
    expect_flags(1, "early tlast vector of another generation");

    if (errors != 0) begin
      $error("tb_top_chk_marks: FAIL, %0d errors", errors);
    end else begin
      $display("tb_top_chk_marks: PASS");
    end
    $finish;
  end

endmodule
