// =============================================================================
// dmd_qrd_mode_chk.sv : QR unit mode hold and tone mode assertions
// =============================================================================

// The output stage reads the active mode of a tone's context when the tone is
// near the end of the unit, so the mode must hold from the tone's entry to its
// store write. Every property is one clocked expression.
module dmd_qrd_mode_chk
  import dmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   chin_qrd_valid,
    input qrd_tone_t              chin_qrd_tone,
    input qrd_mode_t [  NCTX-1:0] regs_qrd_mode,
    input logic                   qrd_chst_wr_valid,
    input logic      [ CTX_W-1:0] qrd_chst_wr_ctx,
    input logic      [ADDR_W-1:0] qrd_chst_wr_addr,
    input entry_t                 qrd_chst_wr_entry,
    input logic                   qrd_vin_slot_valid,
    input logic      [ CTX_W-1:0] qrd_vin_slot_ctx,
    input logic      [TONE_W-1:0] qrd_vin_slot_tone,
    input logic                   qrd_vin_slot_two
);

  // A tone stays at most 312 cycles in the unit and tones enter four cycles
  // apart, so 128 records never wrap
  localparam int DEPTH = 128;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int TWO_SLOT_K = 8;
  localparam logic [RD_W-1:0] RD_MAX = '1;

  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [ADDR_W-1:0] addr;
    logic [NSS_W-1:0]  nss;
  } tone_rec_t;

  // ---------------------------------------------------------------------------
  // Tones of each context in the unit
  // ---------------------------------------------------------------------------
  logic      [NCTX-1:0][COUNT_W-1:0] inside_q;
  qrd_mode_t [NCTX-1:0]              mode_q;

  for (genvar c = 0; c < NCTX; c++) begin : g_ctx
    logic enter;
    logic leave;

    assign enter = chin_qrd_valid && (chin_qrd_tone.ctx == CTX_W'(c));
    assign leave = qrd_chst_wr_valid && (qrd_chst_wr_ctx == CTX_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inside_q[c] <= '0;
      end else begin
        inside_q[c] <= inside_q[c] + COUNT_W'(enter) - COUNT_W'(leave);
      end
    end

    always_ff @(posedge clk) begin
      mode_q[c] <= regs_qrd_mode[c];
    end

    // A tone that entered in an earlier cycle and has not left is inside
    // this cycle and the one before
    a_mode_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        inside_q[c] == '0 || regs_qrd_mode[c] == mode_q[c]);

    a_leave_has_tone :
    assert property (@(posedge clk) disable iff (!rst_n) !leave || inside_q[c] != '0);

    a_inside_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) inside_q[c] < COUNT_W'(DEPTH));
  end

  // ---------------------------------------------------------------------------
  // Tone records in entry order
  // ---------------------------------------------------------------------------
  tone_rec_t             rec_q    [DEPTH];
  logic      [PTR_W-1:0] wr_ptr_q;
  logic      [PTR_W-1:0] rd_ptr_q;
  tone_rec_t             head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(chin_qrd_valid);
      rd_ptr_q <= rd_ptr_q + PTR_W'(qrd_chst_wr_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (chin_qrd_valid) begin
      rec_q[wr_ptr_q] <= '{
          ctx: chin_qrd_tone.ctx,
          addr: chin_qrd_tone.addr,
          nss: chin_qrd_tone.nss
      };
    end
  end

  assign head = rec_q[rd_ptr_q];

  // ---------------------------------------------------------------------------
  // Tone mode of the entry from its diagonal
  // ---------------------------------------------------------------------------
  qrd_mode_t             out_mode;
  logic       [RD_W-1:0] metric;
  tone_mode_t            want;

  always_comb begin
    out_mode = regs_qrd_mode[qrd_chst_wr_ctx];
    metric   = RD_MAX;
    for (int p = 0; p < NSS_MAX; p++) begin
      if (p >= NSS_MAX - int'(head.nss) && qrd_chst_wr_entry.lat.rdiag[p] < metric) begin
        metric = qrd_chst_wr_entry.lat.rdiag[p];
      end
    end
    want.bin = '0;
    if (out_mode.adapt.on) begin
      for (int b = 1; b < NBIN; b++) begin
        if (metric >= out_mode.adapt.thresh[b-1]) begin
          want.bin = BIN_W'(b);
        end
      end
    end
    if (want.bin == '0) begin
      want.k = out_mode.k;
      want.m = out_mode.m;
    end else begin
      want.k = out_mode.adapt.k[want.bin-1];
      want.m = out_mode.adapt.m[want.bin-1];
    end
  end

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_chst_wr_valid || (qrd_chst_wr_ctx == head.ctx && qrd_chst_wr_addr == head.addr));

  a_entry_tmode :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_chst_wr_valid || qrd_chst_wr_entry.tmode == want);

  // ---------------------------------------------------------------------------
  // Slot table write beside the store write
  // ---------------------------------------------------------------------------
  a_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qrd_vin_slot_valid == qrd_chst_wr_valid);

  a_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_vin_slot_valid || (qrd_vin_slot_ctx == qrd_chst_wr_ctx
      && qrd_vin_slot_tone == TONE_W'(qrd_chst_wr_addr - out_mode.base)
      && qrd_vin_slot_two == (qrd_chst_wr_entry.tmode.k > K_W'(TWO_SLOT_K))));

  // ---------------------------------------------------------------------------
  // Antecedent counts
  // ---------------------------------------------------------------------------
  localparam string KIND = "dmd_qrd_mode_chk";

  int unsigned count_held;
  int unsigned count_entries;
  int unsigned count_adaptive;
  int unsigned count_binned;
  int unsigned count_two;

  string fire_path;

  initial begin
    count_held     = 0;
    count_entries  = 0;
    count_adaptive = 0;
    count_binned   = 0;
    count_two      = 0;

    fire_path      = $sformatf("%m");
    dmd_chk_pkg::fire_open(KIND, "units", fire_path);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_held     <= count_held + 32'(inside_q != '0);
      count_entries  <= count_entries + 32'(qrd_chst_wr_valid);
      count_adaptive <= count_adaptive + 32'(qrd_chst_wr_valid && out_mode.adapt.on);
      count_binned   <= count_binned + 32'(qrd_chst_wr_valid && want.bin != '0);
      count_two      <= count_two + 32'(qrd_vin_slot_valid && qrd_vin_slot_two);
    end
  end

  final begin
    bit traffic;

    traffic = dmd_chk_pkg::fire_required("fires");

    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "cycles held", count_held, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "entries", count_entries, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "adaptive", count_adaptive, 1'b0);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "above bin 0", count_binned, 1'b0);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "two-slot", count_two, 1'b0);
    dmd_chk_pkg::fire_close(KIND, fire_path);
  end

endmodule

bind dmd_top dmd_qrd_mode_chk u_dmd_qrd_mode_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .chin_qrd_valid    (chin_qrd_valid),
    .chin_qrd_tone     (chin_qrd_tone),
    .regs_qrd_mode     (regs_qrd_mode),
    .qrd_chst_wr_valid (qrd_chst_wr_valid),
    .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
    .qrd_chst_wr_addr  (qrd_chst_wr_addr),
    .qrd_chst_wr_entry (qrd_chst_wr_entry),
    .qrd_vin_slot_valid(qrd_vin_slot_valid),
    .qrd_vin_slot_ctx  (qrd_vin_slot_ctx),
    .qrd_vin_slot_tone (qrd_vin_slot_tone),
    .qrd_vin_slot_two  (qrd_vin_slot_two)
);
