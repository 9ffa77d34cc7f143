// =============================================================================
// tb_llr_reset.sv : LLR output valid after reset without input
// =============================================================================

module tb_llr_reset;
  import dmd_pkg::*;

  localparam int IDLE_CYCLES = 4 * LAT_LLR + 8;
  localparam int RESETS = 4;

  logic                     clk;
  logic                     rst_n;
  slot_meta_t               in_meta;
  lattice_t                 in_lat;
  surv_t      [    PAR-1:0] in_surv;
  zfpen_t     [    PAR-1:0] in_pen;
  ped_t       [    PAR-1:0] in_prior;
  apri_pos_t  [NSS_MAX-1:0] in_pair;
  logic                     out_valid;
  llr_rec_t                 out_rec;
  int                       errors;
  int                       checked;

  dmd_llr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_llr_meta (in_meta),
      .stage_llr_lat  (in_lat),
      .stage_llr_surv (in_surv),
      .stage_llr_pen  (in_pen),
      .stage_llr_prior(in_prior),
      .stage_llr_pair (in_pair),
      .llr_out_valid  (out_valid),
      .llr_out_rec    (out_rec)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // An unknown valid counts as a fault, as the gates would hold any value
  always @(negedge clk) begin
    if (rst_n) begin
      checked++;
      if (out_valid !== 1'b0) begin
        $error("tb_llr_reset: llr_out_valid is %b with no input since reset", out_valid);
        errors++;
      end
    end
  end

  initial begin
    errors   = 0;
    checked  = 0;
    in_meta  = '0;
    in_lat   = '0;
    in_surv  = '0;
    in_pen   = '0;
    in_prior = '0;
    in_pair  = '0;

    // Reset released from the power-on state, then again after random inputs
    for (int round = 0; round < RESETS; round++) begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (IDLE_CYCLES) @(negedge clk);
      rst_n = 1'b0;
      in_meta = slot_meta_t'({$urandom, $urandom, $urandom, $urandom});
      in_meta.valid = 1'b1;
      repeat (LAT_LLR + 2) @(negedge clk);
      in_meta = '0;
    end

    if ((errors != 0) || (checked == 0)) begin
      $error("tb_llr_reset: FAIL, %0d errors in %0d cycles", errors, checked);
    end else begin
      $display("tb_llr_reset: PASS, %0d idle cycles", checked);
    end
    $finish;
  end

endmodule
