// =============================================================================
// dmd_qrd_out_chk.sv : QR output stage tone mode assertions
// =============================================================================

// The tone mode is taken from the stored diagonal of the written entry, never
// from the level before saturation that the stage compares. Every property is
// one clocked expression, so the formal flow reads them unchanged.
module dmd_qrd_out_chk
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  out_valid_in,
    input qrd_tag_t              out_tag_in,
    input qrd_mode_t [ NCTX-1:0] regs_qrd_mode,
    input logic                  qrd_chst_wr_valid,
    input logic      [CTX_W-1:0] qrd_chst_wr_ctx,
    input entry_t                qrd_chst_wr_entry,
    input logic                  qrd_vin_slot_valid,
    input logic                  qrd_vin_slot_two
);

  // Four stages and the entry register
  localparam int OUT_LAT = 5;
  localparam int TWO_SLOT_K = 8;
  localparam logic [RD_W-1:0] RD_MAX = '1;

  typedef struct packed {
    logic             valid;
    logic [CTX_W-1:0] ctx;
    logic [NSS_W-1:0] nss;
  } stage_tone_t;

  // ---------------------------------------------------------------------------
  // Tones in the stage
  // ---------------------------------------------------------------------------
  // The tag comes a cycle ahead of its R words
  qrd_tag_t                  tag_prev_q;
  stage_tone_t [OUT_LAT-1:0] tone_q;
  stage_tone_t               head;

  always_ff @(posedge clk) begin
    tag_prev_q <= out_tag_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_q <= '0;
    end else begin
      tone_q <= {
        tone_q[OUT_LAT-2:0],
        stage_tone_t'{valid: out_valid_in, ctx: tag_prev_q.ctx, nss: tag_prev_q.nss}
      };
    end
  end

  assign head = tone_q[OUT_LAT-1];

  // ---------------------------------------------------------------------------
  // Active mode held while a tone of the context is inside
  // ---------------------------------------------------------------------------
  qrd_mode_t [NCTX-1:0] mode_q;
  logic      [NCTX-1:0] held;

  always_ff @(posedge clk) begin
    mode_q <= regs_qrd_mode;
  end

  always_comb begin
    held = '0;
    for (int i = 1; i < OUT_LAT; i++) begin
      if (tone_q[i].valid) held[tone_q[i].ctx] = 1'b1;
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    a_out_mode_held :
    assert property (@(posedge clk) disable iff (!rst_n) !held[c] || regs_qrd_mode[c] == mode_q[c]);
  end

  // ---------------------------------------------------------------------------
  // Metric, bin, K and M of the written entry
  // ---------------------------------------------------------------------------
  qrd_mode_t             mode;
  logic       [RD_W-1:0] metric;
  tone_mode_t            want;

  always_comb begin
    mode   = regs_qrd_mode[head.ctx];

    // Smallest stored r~_pp over the active positions
    metric = RD_MAX;
    for (int p = 0; p < NSS_MAX; p++) begin
      if (p + int'(head.nss) >= NSS_MAX && qrd_chst_wr_entry.lat.rdiag[p] < metric) begin
        metric = qrd_chst_wr_entry.lat.rdiag[p];
      end
    end

    // Highest bin whose threshold the metric reaches
    want.bin = '0;
    for (int b = 1; b < NBIN; b++) begin
      if (mode.adapt.on && metric >= mode.adapt.thresh[b-1]) want.bin = BIN_W'(b);
    end

    case (want.bin)
      BIN_W'(0): begin
        want.k = mode.k;
        want.m = mode.m;
      end
      default: begin
        want.k = mode.adapt.k[want.bin-1];
        want.m = mode.adapt.m[want.bin-1];
      end
    endcase
  end

  a_out_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) qrd_chst_wr_valid == head.valid);

  a_out_write_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_chst_wr_valid || qrd_chst_wr_ctx == head.ctx);

  a_out_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_chst_wr_valid || qrd_chst_wr_entry.tmode.bin == want.bin);

  a_out_k_m :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_chst_wr_valid || (qrd_chst_wr_entry.tmode.k == want.k
      && qrd_chst_wr_entry.tmode.m == want.m));

  a_out_slot_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_vin_slot_valid || qrd_vin_slot_two == (want.k > K_W'(TWO_SLOT_K)));

endmodule

bind dmd_qrd_out dmd_qrd_out_chk u_dmd_qrd_out_chk (.*);
