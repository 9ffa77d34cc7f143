// =============================================================================
// dmd_gate_reset_tb.sv : netlist reset from unknown state
// =============================================================================

module dmd_gate_reset_tb;

  import dmd_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 64;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  apb_pready;
  logic [          31:0] apb_prdata;
  logic                  apb_pslverr;
  logic                  chan_tready;
  logic                  vec_tready;
  logic                  prior_tready;
  logic                  rec_tvalid;
  logic [REC_DATA_W-1:0] rec_tdata;
  logic                  rec_tlast;
  logic [REC_USER_W-1:0] rec_tuser;
  logic                  irq;
  logic [           6:0] controls;
  logic [           5:0] quiet;
  int                    errors = 0;

  always #1ns clk = ~clk;

  dmd_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_psel    (1'b0),
      .apb_penable (1'b0),
      .apb_pwrite  (1'b0),
      .apb_paddr   ('0),
      .apb_pwdata  ('0),
      .apb_pstrb   ('0),
      .apb_pprot   ('0),
      .apb_pready  (apb_pready),
      .apb_prdata  (apb_prdata),
      .apb_pslverr (apb_pslverr),
      .chan_tvalid (1'b0),
      .chan_tready (chan_tready),
      .chan_tdata  ('0),
      .chan_tlast  (1'b0),
      .chan_tuser  ('0),
      .vec_tvalid  (1'b0),
      .vec_tready  (vec_tready),
      .vec_tdata   ('0),
      .vec_tlast   (1'b0),
      .vec_tuser   ('0),
      .prior_tvalid(1'b0),
      .prior_tready(prior_tready),
      .prior_tdata ('0),
      .prior_tlast (1'b0),
      .prior_tuser ('0),
      .rec_tvalid  (rec_tvalid),
      .rec_tready  (1'b1),
      .rec_tdata   (rec_tdata),
      .rec_tlast   (rec_tlast),
      .rec_tuser   (rec_tuser),
      .irq         (irq)
  );

  // rec_tlast is read from the output buffer and qualified by rec_tvalid, as
  // rec_tdata and rec_tuser are, so it counts as payload here
  assign controls = {
    apb_pready, apb_pslverr, chan_tready, vec_tready, prior_tready, rec_tvalid, irq
  };

  // Low in reset and up to the second rising edge after the release
  assign quiet = {apb_pready, chan_tready, vec_tready, prior_tready, rec_tvalid, irq};

  // ---------------------------------------------------------------------------
  // Reset from unknown state, then idle
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    repeat (2) @(negedge clk);

    // In reset
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        $error("reset: control output unknown in reset (%b)", controls);
        errors++;
      end
      if (quiet !== '0) begin
        $error("reset: ready, valid or irq not low in reset (%b)", quiet);
        errors++;
      end
    end

    // After release, the first sample falls between the first and the second
    // rising edge
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        $error("reset: control output unknown after release (%b)", controls);
        errors++;
      end
      if (cycle == 0 && quiet !== '0) begin
        $error("reset: ready, valid or irq not low before the second edge (%b)", quiet);
        errors++;
      end
      if (rec_tvalid === 1'b1 && $isunknown(rec_tlast)) begin
        $error("reset: rec_tlast unknown with rec_tvalid");
        errors++;
      end
    end

    if (errors == 0) begin
      $display("reset: every control output known in reset and for %0d cycles after", CHECK_CYCLES);
      $display("reset: ready, valid and irq low up to the second edge after release");
    end else begin
      $display("reset: %0d unknown or wrong control outputs", errors);
    end
    $finish;
  end

endmodule
