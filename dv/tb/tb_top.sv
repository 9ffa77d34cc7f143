// =============================================================================
// tb_top.sv : top-level testbench of the detector
// =============================================================================

module tb;

  import dmd_pkg::*;
  import dmd_tb_pkg::*;

  localparam realtime CLOCK_HALF = 1ns;

  // ---------------------------------------------------------------------------
  // Clock and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  dmd_sys_if sys_if (.clk(clk));
  dmd_apb_if apb_if (.clk(clk));
  dmd_axis_if #(
      .USER_W(CHAN_USER_W),
      .DATA_W(CHAN_DATA_W)
  ) chan_if (
      .clk(clk)
  );
  dmd_axis_if #(
      .USER_W(VEC_USER_W),
      .DATA_W(VEC_DATA_W)
  ) vec_if (
      .clk(clk)
  );
  dmd_axis_if #(
      .USER_W(PRIOR_USER_W),
      .DATA_W(PRIOR_DATA_W)
  ) prior_if (
      .clk(clk)
  );
  dmd_rec_if rec_if (.clk(clk));

  // ---------------------------------------------------------------------------
  // Detector
  // ---------------------------------------------------------------------------
  dmd_top u_dut (
      .clk         (clk),
      .rst_n       (sys_if.rst_n),
      .apb_psel    (apb_if.psel),
      .apb_penable (apb_if.penable),
      .apb_pwrite  (apb_if.pwrite),
      .apb_paddr   (apb_if.paddr),
      .apb_pwdata  (apb_if.pwdata),
      .apb_pstrb   (apb_if.pstrb),
      .apb_pprot   (apb_if.pprot),
      .apb_pready  (apb_if.pready),
      .apb_prdata  (apb_if.prdata),
      .apb_pslverr (apb_if.pslverr),
      .chan_tvalid (chan_if.tvalid),
      .chan_tready (chan_if.tready),
      .chan_tdata  (chan_if.tdata),
      .chan_tlast  (chan_if.tlast),
      .chan_tuser  (chan_if.tuser),
      .vec_tvalid  (vec_if.tvalid),
      .vec_tready  (vec_if.tready),
      .vec_tdata   (vec_if.tdata),
      .vec_tlast   (vec_if.tlast),
      .vec_tuser   (vec_if.tuser),
      .prior_tvalid(prior_if.tvalid),
      .prior_tready(prior_if.tready),
      .prior_tdata (prior_if.tdata),
      .prior_tlast (prior_if.tlast),
      .prior_tuser (prior_if.tuser),
      .rec_tvalid  (rec_if.tvalid),
      .rec_tready  (rec_if.tready),
      .rec_tdata   (rec_if.tdata),
      .rec_tlast   (rec_if.tlast),
      .rec_tuser   (rec_if.tuser),
      .irq         (sys_if.irq)
  );

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  dmd_env env;

  // The models decide on the falling edge, from settled values, and their
  // outputs change a quarter cycle after the rising edge. Nothing the
  // testbench reads or writes then races the detector's registers.
  task automatic apply_drives();
    sys_if.rst_n   = env.rst_n_drive;
    apb_if.psel    = env.host.psel;
    apb_if.penable = env.host.penable;
    apb_if.pwrite  = env.host.pwrite;
    apb_if.paddr   = env.host.paddr;
    apb_if.pwdata  = env.host.pwdata;
    apb_if.pstrb   = env.host.pstrb;
    apb_if.pprot   = env.host.pprot;
    chan_if.tvalid = env.chan.tvalid;
    chan_if.tdata  = env.chan.tdata;
    chan_if.tuser  = env.chan.tuser;
    chan_if.tlast  = env.chan.tlast;
    vec_if.tvalid  = env.vec.tvalid;
    vec_if.tdata   = env.vec.tdata;
    vec_if.tuser   = env.vec.tuser;
    vec_if.tlast   = env.vec.tlast;
    prior_if.tvalid = env.prior.tvalid;
    prior_if.tdata  = env.prior.tdata;
    prior_if.tuser  = env.prior.tuser;
    prior_if.tlast  = env.prior.tlast;
    rec_if.tready  = env.sink.tready;
  endtask

  initial begin
    sys_if.rst_n = 1'b1;

    // Compile-only run that fills the simulator's build cache
    if ($test$plusargs("build_only")) begin
      $display("tb: built");
      $finish;
    end

    env = new(sys_if, apb_if, chan_if, vec_if, prior_if, rec_if);
    env.load();
    if (env.failed()) begin
      env.records_failed += env.expected.size() > 0 ? env.expected.size() : 1;
      env.report();
      $fatal(1, "tb: case could not be loaded");
    end
    env.init();
    apply_drives();

    // Reset falls after time zero, before the first edge, so that every
    // register sees its edge whatever its start state
    sys_if.rst_n = 1'b1;
    #(CLOCK_HALF / 2);
    sys_if.rst_n = env.rst_n_drive;
  end

  always @(posedge clk) begin
    if (env != null) begin
      #(CLOCK_HALF / 2);
      apply_drives();
    end
  end

  // Asynchronous assertion must quiet the ports before the next edge. The
  // power-up reset is left to the edge checks, because a register whose reset
  // input starts low sees no edge in simulation until the clock runs.
  always @(negedge sys_if.rst_n) begin
    if (env != null && env.cycle > 0) begin
      #(CLOCK_HALF / 4);
      env.check_reset_outputs("after reset assertion");
    end
  end

  always @(negedge clk) begin
    if (env != null && !env.finished) begin
      env.step();
      if (env.finished) begin
        env.report();
        if (env.failed()) $fatal(1, "tb: case %s failed", env.case_dir);
        $finish;
      end
    end
  end

endmodule
