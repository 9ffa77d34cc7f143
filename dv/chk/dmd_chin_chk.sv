// =============================================================================
// dmd_chin_chk.sv : assertions of the channel input
// =============================================================================

module dmd_chin_chk
  import dmd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 chan_tvalid,
    input logic                                 chan_tready,
    input logic      [CHAN_DATA_W-1:0]          chan_tdata,
    input logic                                 chan_tlast,
    input logic      [CHAN_USER_W-1:0]          chan_tuser,
    input logic      [       NCTX-1:0]          vin_chin_idle,
    input logic                                 regs_chin_busy,
    input logic                                 commit_ready,
    input logic                                 qrd_chst_wr_valid,
    input logic      [      CTX_W-1:0]          qrd_chst_wr_ctx,
    input logic      [       NCTX-1:0]          chin_pending,
    input logic                                 chin_commit_valid,
    input logic      [      CTX_W-1:0]          chin_commit_ctx,
    input logic                                 chin_error_valid,
    input logic                                 chin_regs_err_chan,
    input logic                                 chin_regs_err_mode,
    input logic                                 chin_qrd_valid,
    input qrd_tone_t                            chin_qrd_tone,
    input logic      [       NCTX-1:0][LEN_W:0] qcnt_q,
    input logic      [    NSS_MAX-1:0]          load,
    input logic                                 fire
);

  // ---------------------------------------------------------------------------
  // Channel stream
  // ---------------------------------------------------------------------------
  property p_source_hold;
    @(posedge clk) disable iff (!rst_n) (chan_tvalid && !chan_tready) |=> (chan_tvalid && $stable(
        chan_tdata
    ) && $stable(
        chan_tlast
    ) && $stable(
        chan_tuser
    ));
  endproperty
  a_source_hold :
  assert property (p_source_hold);

  // The flag stays up through the cycle of the decision's event, in which
  // the stream may already resume
  a_stall_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ((|chin_pending) && !$past(
      commit_ready
  )) |-> !chan_tready);

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !chan_tready);

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chin_pending));

  // Decided a cycle ahead on an idle context, with no register write taking
  // effect in the decision cycle or the cycle of the mode check before it
  logic [NCTX-1:0] idle_q;

  always_ff @(posedge clk) begin
    idle_q <= vin_chin_idle;
  end

  a_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      chin_commit_valid |-> (chin_pending[chin_commit_ctx] && idle_q[chin_commit_ctx]
                             && qcnt_q[chin_commit_ctx] == '0 && !$past(
      regs_chin_busy
  ) && !$past(
      regs_chin_busy, 2
  )));

  a_decision_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ready |=> (chin_commit_valid || chin_error_valid));

  a_commit_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(chin_commit_valid && chin_error_valid));

  a_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      chin_error_valid == (chin_regs_err_chan || chin_regs_err_mode));

  a_error_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(chin_regs_err_chan && chin_regs_err_mode));

  a_pending_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chin_commit_valid && !(chan_tvalid && chan_tready)) |=> !chin_pending[$past(
      chin_commit_ctx
  )]);

  // ---------------------------------------------------------------------------
  // Tone issue
  // ---------------------------------------------------------------------------
  a_tone_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      chin_qrd_valid |=> !chin_qrd_valid ##1 !chin_qrd_valid ##1 !chin_qrd_valid);

  a_tone_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      chin_qrd_valid |-> (int'(chin_qrd_tone.addr) < TONES));

  // The committed NRX passed the mode check
  a_tone_nrx :
  assert property (@(posedge clk) disable iff (!rst_n)
      chin_qrd_valid |-> (chin_qrd_tone.nrx != '0 && int'(chin_qrd_tone.nrx) <= NRX_MAX &&
                          NRX_W'(chin_qrd_tone.nss) <= chin_qrd_tone.nrx));

  for (genvar c = 0; c < NCTX; c++) begin : g_qcnt
    a_qcnt_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (qrd_chst_wr_valid && qrd_chst_wr_ctx == CTX_W'(c)) |-> (qcnt_q[c] != '0));
  end

  // ---------------------------------------------------------------------------
  // Column loads
  // ---------------------------------------------------------------------------
  // A load writes its column at the end of its cycle. The issued tone is taken
  // at the end of the issue cycle, the cycle after the fire, so a load in the
  // fire cycle lands in the issued tone and one in the issue cycle does not.
  localparam logic [NSS_MAX-1:0] LOAD_LAST = NSS_MAX'(1) << (NSS_MAX - 1);

  a_load_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load));

  // The last column completes a tone, which then waits for its fire. A
  // refused one-stream write leaves its first tone behind, and the error
  // that refuses it discards that tone.
  logic held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= (held_q || load[NSS_MAX-1]) && !fire && !chin_error_valid;
    end
  end

  // A load in the fire cycle can only complete the fired tone
  a_fire_load_completes :
  assert property (@(posedge clk) disable iff (!rst_n) (fire && (|load)) |-> load == LOAD_LAST);

  // No column of a later tone is written over a complete tone before its
  // fire, the fire cycle included
  a_held_no_load :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> load == '0);

  // ---------------------------------------------------------------------------
  // Antecedent counts
  // ---------------------------------------------------------------------------
  // A one-stream build loads no column in a fire cycle. A complete tone waits
  // for its fire only where a tone has fewer columns than the four cycles
  // between fires, so a four-stream build never holds one.
  localparam string KIND = "dmd_chin_chk";

  int unsigned count_loads;
  int unsigned count_fires;
  int unsigned count_fire_loads;
  int unsigned count_held;
  int unsigned count_issue_loads;

  string fire_path;

  initial begin
    count_loads       = 0;
    count_fires       = 0;
    count_fire_loads  = 0;
    count_held        = 0;
    count_issue_loads = 0;

    fire_path = $sformatf("%m");
    dmd_chk_pkg::fire_open(KIND, "channel inputs", fire_path);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_loads       <= count_loads + 32'(|load);
      count_fires       <= count_fires + 32'(fire);
      count_fire_loads  <= count_fire_loads + 32'(fire && (|load));
      count_held        <= count_held + 32'(held_q);
      count_issue_loads <= count_issue_loads + 32'(chin_qrd_valid && (|load));
    end
  end

  final begin
    bit traffic;

    traffic = dmd_chk_pkg::fire_required("fires");

    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "loads", count_loads, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "fires", count_fires, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "fires with a load", count_fire_loads,
                            dmd_chk_pkg::fire_required("fire_loads"));
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "held cycles", count_held,
                            dmd_chk_pkg::fire_required("held"));
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "issue loads", count_issue_loads, 1'b0);
    dmd_chk_pkg::fire_close(KIND, fire_path);
  end

endmodule

bind dmd_chin dmd_chin_chk u_dmd_chin_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .chan_tvalid       (chan_tvalid),
    .chan_tready       (chan_tready),
    .chan_tdata        (chan_tdata),
    .chan_tlast        (chan_tlast),
    .chan_tuser        (chan_tuser),
    .vin_chin_idle     (vin_chin_idle),
    .regs_chin_busy    (regs_chin_busy),
    .commit_ready      (commit_ready),
    .qrd_chst_wr_valid (qrd_chst_wr_valid),
    .qrd_chst_wr_ctx   (qrd_chst_wr_ctx),
    .chin_pending      (chin_pending),
    .chin_commit_valid (chin_commit_valid),
    .chin_commit_ctx   (chin_commit_ctx),
    .chin_error_valid  (chin_error_valid),
    .chin_regs_err_chan(chin_regs_err_chan),
    .chin_regs_err_mode(chin_regs_err_mode),
    .chin_qrd_valid    (chin_qrd_valid),
    .chin_qrd_tone     (chin_qrd_tone),
    .qcnt_q            (qcnt_q),
    .load              (load_q),
    .fire              (fire_q)
);
