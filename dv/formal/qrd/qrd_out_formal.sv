// =============================================================================
// qrd_out_formal.sv : formal harness of the QR output stage
// =============================================================================

module qrd_out_formal
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    out_valid_in,
    input rrow_t     [NSS_MAX-1:0] out_r_in,
    input qrow_t     [NSS_MAX-1:0] out_q_in,
    input qrd_tag_t                out_tag_in,
    input qrd_mode_t [   NCTX-1:0] regs_qrd_mode
);

  localparam int OUT_LAT = 5;
  localparam int LVL_SHIFT = 20;
  localparam int PROD_W = RW_W + D_W + 2;
  localparam int MOD_LAST = 5;
  localparam logic signed [PROD_W-1:0] LVL_HALF = PROD_W'(1) <<< (LVL_SHIFT - 1);
  localparam logic signed [PROD_W-1:0] RD_MAX = PROD_W'((1 << RD_W) - 1);

  typedef logic signed [PROD_W-1:0] level_t;

  typedef struct packed {
    logic                          valid;
    logic [CTX_W-1:0]              ctx;
    logic [NSS_W-1:0]              nss;
    logic [NSS_MAX-1:0][MOD_W-1:0] mods;
    level_t [NSS_MAX-1:0]          level;
    logic [NSS_MAX-1:0]            on_edge;
  } cover_tone_t;

  logic                qrd_chst_wr_valid;
  logic   [ CTX_W-1:0] qrd_chst_wr_ctx;
  logic   [ADDR_W-1:0] qrd_chst_wr_addr;
  logic                qrd_chst_wr_last;
  entry_t              qrd_chst_wr_entry;
  logic                qrd_vin_slot_valid;
  logic   [ CTX_W-1:0] qrd_vin_slot_ctx;
  logic   [TONE_W-1:0] qrd_vin_slot_tone;
  logic                qrd_vin_slot_two;

  dmd_qrd_out u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .out_valid_in      (out_valid_in),
      .out_r_in          (out_r_in),
      .out_q_in          (out_q_in),
      .out_tag_in        (out_tag_in),
      .regs_qrd_mode     (regs_qrd_mode),
      .qrd_chst_wr_valid (qrd_chst_wr_valid),
      .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
      .qrd_chst_wr_addr  (qrd_chst_wr_addr),
      .qrd_chst_wr_last  (qrd_chst_wr_last),
      .qrd_chst_wr_entry (qrd_chst_wr_entry),
      .qrd_vin_slot_valid(qrd_vin_slot_valid),
      .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
      .qrd_vin_slot_tone (qrd_vin_slot_tone),
      .qrd_vin_slot_two  (qrd_vin_slot_two)
  );

  // ---------------------------------------------------------------------------
  // Start from reset
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Tones in the stage, with the levels of their diagonal
  // ---------------------------------------------------------------------------
  // Level units of the QR Arithmetic Specification, section 6.1, before the
  // saturation. They only serve the reachability targets.
  function automatic logic [D_W-1:0] step_of(input logic [MOD_W-1:0] code);
    case (code)
      MOD_W'(0): step_of = D_W'(46341);
      MOD_W'(1): step_of = D_W'(20724);
      MOD_W'(2): step_of = D_W'(10112);
      MOD_W'(3): step_of = D_W'(5026);
      MOD_W'(4): step_of = D_W'(2510);
      MOD_W'(5): step_of = D_W'(1254);
      default:   step_of = '0;
    endcase
  endfunction

  qrd_tag_t                  tag_prev_q;
  cover_tone_t               arrive;
  cover_tone_t [OUT_LAT-1:0] tone_q;
  cover_tone_t               head;

  always_ff @(posedge clk) begin
    tag_prev_q <= out_tag_in;
  end

  always_comb begin
    level_t word;
    level_t step;
    level_t product;
    arrive       = '0;
    arrive.valid = out_valid_in;
    arrive.ctx   = tag_prev_q.ctx;
    arrive.nss   = tag_prev_q.nss;
    arrive.mods  = tag_prev_q.mods;
    for (int p = 0; p < NSS_MAX; p++) begin
      word = level_t'($signed(out_r_in[p][p].re));
      if (p + int'(tag_prev_q.nss) >= NSS_MAX) begin
        step = level_t'(step_of(tag_prev_q.mods[p]));
      end else begin
        step = level_t'(D_INACTIVE);
      end
      product           = word * step;
      arrive.level[p]   = (product + LVL_HALF) >>> LVL_SHIFT;
      arrive.on_edge[p] = product[LVL_SHIFT-1:0] == LVL_HALF[LVL_SHIFT-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_q <= '0;
    end else begin
      tone_q <= {tone_q[OUT_LAT-2:0], arrive};
    end
  end

  assign head = tone_q[OUT_LAT-1];

  // ---------------------------------------------------------------------------
  // Active mode held while a tone of the context is inside
  // ---------------------------------------------------------------------------
  // The commit rule keeps a context's active registers while any of its tones
  // is in the QR unit. dmd_qrd_mode_chk asserts it on the whole unit.
  qrd_mode_t [NCTX-1:0] mode_q;

  always_ff @(posedge clk) begin
    mode_q <= regs_qrd_mode;
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 1; i < OUT_LAT; i++) begin
        if (tone_q[i].valid) begin
          assume (regs_qrd_mode[tone_q[i].ctx] == mode_q[tone_q[i].ctx]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  qrd_mode_t            mode;
  logic      [RD_W-1:0] metric;
  logic                 legal;
  logic                 edge_at_metric;
  logic                 negative_at_metric;
  logic                 all_saturated;
  logic                 below_max_at_metric;

  always_comb begin
    mode = regs_qrd_mode[head.ctx];
    metric = '1;
    legal = head.valid && head.nss >= NSS_W'(1) && head.nss <= NSS_W'(NSS_MAX) && mode.adapt.on;
    edge_at_metric = 1'b0;
    negative_at_metric = 1'b0;
    all_saturated = 1'b1;
    below_max_at_metric = 1'b0;
    for (int p = 0; p < NSS_MAX; p++) begin
      if (p + int'(head.nss) >= NSS_MAX) begin
        if (head.mods[p] > MOD_W'(MOD_LAST)) legal = 1'b0;
        if (qrd_chst_wr_entry.lat.rdiag[p] < metric) metric = qrd_chst_wr_entry.lat.rdiag[p];
      end
    end
    for (int p = 0; p < NSS_MAX; p++) begin
      if (p + int'(head.nss) >= NSS_MAX) begin
        if (qrd_chst_wr_entry.lat.rdiag[p] == metric) begin
          if (head.on_edge[p] && head.level[p] > 0 && head.level[p] < RD_MAX) edge_at_metric = 1'b1;
          if (head.level[p] < 0) negative_at_metric = 1'b1;
          if (head.level[p] == RD_MAX - 1) below_max_at_metric = 1'b1;
        end
        if (head.level[p] <= RD_MAX) all_saturated = 1'b0;
      end
    end
  end

  // Level on a rounding boundary: reaches T1 at it, not T2 and T3 one LSB above
  c_round_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      legal && edge_at_metric && mode.adapt.thresh[0] == metric
      && mode.adapt.thresh[1] == metric + RD_W'(1) && mode.adapt.thresh[2] == metric + RD_W'(1)
      && qrd_chst_wr_entry.tmode.bin == BIN_W'(1));

  // Negative level: reaches a T1 of 0, not T2 and T3 of 1
  c_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      legal && negative_at_metric && mode.adapt.thresh[0] == '0
      && mode.adapt.thresh[1] == RD_W'(1) && mode.adapt.thresh[2] == RD_W'(1)
      && qrd_chst_wr_entry.tmode.bin == BIN_W'(1));

  // Every position saturated, at every stream: reaches a T3 of 2^23 - 1
  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      legal && head.nss == NSS_W'(NSS_MAX) && all_saturated && mode.adapt.thresh[2] == '1
      && qrd_chst_wr_entry.tmode.bin == BIN_W'(3));

  // One LSB below saturation: misses a T3 of 2^23 - 1
  c_below_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      legal && below_max_at_metric && mode.adapt.thresh[2] == '1
      && qrd_chst_wr_entry.tmode.bin != BIN_W'(3));

endmodule
