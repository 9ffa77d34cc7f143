// =============================================================================
// dmd_qrd_front_chk.sv : QR front live row assertions
// =============================================================================

module dmd_qrd_front_chk
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
#(
    parameter int COPIES = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [     COPIES-1:0]  in_pending,
    input logic [     COPIES-1:0]  in_take,
    input logic [     COPIES-1:0]  in_launch,
    input logic                    chin_qrd_valid,
    input logic      [  NSS_W-1:0] tone_nss,
    input logic      [  NRX_W-1:0] tone_nrx,
    input logic                    front_h_valid,
    input logic      [NRX_MAX-1:0] front_h_live,
    input logic                    front_valid,
    input logic                    front_live
);

  // A tone spends at most 13 cycles from the port to the front's output, and
  // tones are four cycles apart, so eight slots never wrap
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);

  // ---------------------------------------------------------------------------
  // Presented tones in order, with their mode check
  // ---------------------------------------------------------------------------
  logic                 tone_mode_ok;
  logic [ SLOTS-1:0]    mode_ok_q;
  logic [ SLOTS-1:0]    row0_live_q;
  logic [SLOT_W-1:0]    push_q;
  logic [SLOT_W-1:0]    rows_pop_q;
  logic [SLOT_W-1:0]    out_pop_q;

  assign tone_mode_ok = tone_nss != '0 && int'(tone_nss) <= NSS_MAX && NRX_W'(tone_nss) <= tone_nrx
      && int'(tone_nrx) <= NRX_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q     <= '0;
      rows_pop_q <= '0;
      out_pop_q  <= '0;
    end else begin
      push_q     <= push_q + SLOT_W'(chin_qrd_valid);
      rows_pop_q <= rows_pop_q + SLOT_W'(front_h_valid);
      out_pop_q  <= out_pop_q + SLOT_W'(front_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (chin_qrd_valid) begin
      mode_ok_q[push_q] <= tone_mode_ok;
    end
    if (front_h_valid) begin
      row0_live_q[rows_pop_q] <= front_h_live[0];
    end
  end

  rows_tone_presented :
  assert property (@(posedge clk) disable iff (!rst_n) !front_h_valid || rows_pop_q != push_q);

  out_tone_presented :
  assert property (@(posedge clk) disable iff (!rst_n) !front_valid || out_pop_q != rows_pop_q);

  // ---------------------------------------------------------------------------
  // Hold state copies
  // ---------------------------------------------------------------------------
  // Every word group's copy of the hold state is the first copy
  hold_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_pending == {COPIES{in_pending[0]}} && in_take == {COPIES{in_take[0]}}
      && in_launch == {COPIES{in_launch[0]}});

  // ---------------------------------------------------------------------------
  // Live rows
  // ---------------------------------------------------------------------------
  for (genvar r = 1; r < NRX_MAX; r++) begin : g_row
    live_rows_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(front_h_valid && front_h_live[r]) || front_h_live[r-1]);
  end

  rows_row0_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(front_h_valid && mode_ok_q[rows_pop_q]) || front_h_live[0]);

  out_row0_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(front_valid && mode_ok_q[out_pop_q]) || front_live);

  // Row 0 reaches the array with the live flag that its tone's mask holds
  out_row0_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !front_valid || front_live == row0_live_q[out_pop_q]);

  // ---------------------------------------------------------------------------
  // Antecedent counts
  // ---------------------------------------------------------------------------
  // Masks short of NRX_MAX need tones below it
  localparam string KIND = "dmd_qrd_front_chk";

  int unsigned count_rows;
  int unsigned count_partial;
  int unsigned count_rows_ok;
  int unsigned count_out;
  int unsigned count_out_ok;

  string fire_path;

  initial begin
    count_rows    = 0;
    count_partial = 0;
    count_rows_ok = 0;
    count_out     = 0;
    count_out_ok  = 0;

    fire_path = $sformatf("%m");
    dmd_chk_pkg::fire_open(KIND, "fronts", fire_path);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_rows    <= count_rows + 32'(front_h_valid);
      count_partial <= count_partial + 32'(front_h_valid && !(&front_h_live));
      count_rows_ok <= count_rows_ok + 32'(front_h_valid && mode_ok_q[rows_pop_q]);
      count_out     <= count_out + 32'(front_valid);
      count_out_ok  <= count_out_ok + 32'(front_valid && mode_ok_q[out_pop_q]);
    end
  end

  final begin
    bit traffic;
    bit mixed;

    traffic = dmd_chk_pkg::fire_required("fires");
    mixed   = dmd_chk_pkg::fire_required("nrx_mix");

    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "masks", count_rows, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "short of NRX_MAX", count_partial, mixed);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "mode checked", count_rows_ok, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "row 0 flags", count_out, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "row 0 flags mode checked", count_out_ok, traffic);
    dmd_chk_pkg::fire_close(KIND, fire_path);
  end

endmodule

bind dmd_qrd_front dmd_qrd_front_chk #(
    .COPIES(IN_COPIES)
) u_dmd_qrd_front_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_pending    (in_pending_q),
    .in_take       (in_take_q),
    .in_launch     (in_launch_q),
    .chin_qrd_valid(chin_qrd_valid),
    .tone_nss      (chin_qrd_tone.nss),
    .tone_nrx      (chin_qrd_tone.nrx),
    .front_h_valid (front_h_valid),
    .front_h_live  (front_h_live),
    .front_valid   (front_valid),
    .front_live    (front_live)
);
