// =============================================================================
// dmd_qrd_chk.sv : QR unit rate, schedule and order assertions
// =============================================================================

// Every property is one clocked expression, so the formal flow reads them
// unchanged.
module dmd_qrd_chk
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic      [  FRAME-1:0]            frame_at,
    input logic      [  NELEM-1:0][FRAME-1:0] col_frame_at,
    input logic                               chin_qrd_valid,
    input logic                               qrd_chst_wr_valid,
    input logic                               hold_busy,
    input logic                               in_take,
    input logic      [  NELEM-1:0][NSS_MAX:0] pe_valid,
    input qrd_meta_t [  NELEM-1:0][NSS_MAX:0] pe_meta,
    input logic      [NSS_MAX-1:0]            done_valid,
    input logic      [NSS_MAX-1:0]            done_z_valid,
    input logic                               tag_valid
);

  localparam int GAP = FRAME - 1;
  localparam int LATENCY_MAX = 1 + FRAME - 1 + FRONT_LAT + row_arrival(
      ROW_LAST
  ) + NSS_MAX * PE_LAT + 5;
  localparam int INFLIGHT_MAX = LATENCY_MAX / FRAME + 1;
  localparam int COUNT_W = $clog2(INFLIGHT_MAX + 2);

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
  } row_mark_t;

  // ---------------------------------------------------------------------------
  // Frame ring
  // ---------------------------------------------------------------------------
  logic             ring_run_q;
  logic [FRAME-1:0] frame_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_run_q <= 1'b0;
    end else begin
      ring_run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    frame_at_q <= frame_at;
  end

  // Written out rather than as $onehot, which the formal front end lacks
  frame_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_at != '0 && (frame_at & (frame_at - 1'b1)) == '0);

  frame_rotates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ring_run_q || frame_at == {frame_at_q[FRAME-2:0], frame_at_q[FRAME-1]});

  // Each element column's ring copy is the ring
  for (genvar e = 0; e < NELEM; e++) begin : g_col_ring
    col_ring_copy :
    assert property (@(posedge clk) disable iff (!rst_n) col_frame_at[e] == frame_at);
  end

  // ---------------------------------------------------------------------------
  // Input and output rate
  // ---------------------------------------------------------------------------
  logic [GAP-1:0] in_hist_q;
  logic [GAP-1:0] out_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_hist_q  <= '0;
      out_hist_q <= '0;
    end else begin
      in_hist_q  <= {in_hist_q[GAP-2:0], chin_qrd_valid};
      out_hist_q <= {out_hist_q[GAP-2:0], qrd_chst_wr_valid};
    end
  end

  in_four_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !chin_qrd_valid || in_hist_q == '0);

  out_four_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !qrd_chst_wr_valid || out_hist_q == '0);

  in_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) !chin_qrd_valid || !hold_busy);

  // The registered input enable is the decode it stands for
  in_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_take == !hold_busy);

  // ---------------------------------------------------------------------------
  // Tones in flight, written in input order
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(chin_qrd_valid) - COUNT_W'(qrd_chst_wr_valid);
    end
  end

  out_has_tone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qrd_chst_wr_valid || inflight_q != '0 || chin_qrd_valid);

  inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= COUNT_W'(INFLIGHT_MAX));

  // ---------------------------------------------------------------------------
  // Fold schedule: each row finds the state of the previous row of its tone
  // ---------------------------------------------------------------------------
  // A row leaves its element PE_LAT cycles after it enters, so the row that
  // entered STEP_LAT cycles after it is seen HIST cycles back. The state row
  // that element (p, e - 1) hands over leaves it HAND cycles after the first
  // row of element (p, e) entered.
  localparam int HIST = PE_LAT - STEP_LAT;
  localparam int HAND = PE_LAT + (ELEM_ROWS - 1) * STEP_LAT - ELEM_SHIFT;
  localparam int DEPTH = (HIST > HAND) ? HIST : HAND;

  for (genvar e = 0; e < NELEM; e++) begin : g_col
    for (genvar p = 0; p < NSS_MAX; p++) begin : g_pe
      row_mark_t row_hist_q[DEPTH];
      row_mark_t enter;
      row_mark_t leave;

      assign enter = '{valid: pe_valid[e][p], row: pe_meta[e][p].row};
      assign leave = '{valid: pe_valid[e][p+1], row: pe_meta[e][p+1].row};

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int s = 0; s < DEPTH; s++) begin
            row_hist_q[s] <= '0;
          end
        end else begin
          row_hist_q[0] <= enter;
          for (int s = 1; s < DEPTH; s++) begin
            row_hist_q[s] <= row_hist_q[s-1];
          end
        end
      end

      rows_in_column :
      assert property (@(posedge clk) disable iff (!rst_n)
          !enter.valid || int'(enter.row) / ELEM_ROWS == e);

      state_meets_next_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(row_hist_q[HIST-1].valid && row_hist_q[HIST-1].row[1:0] != 2'd0)
          || (leave.valid && leave.row == row_hist_q[HIST-1].row - 1'b1));

      next_row_meets_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(leave.valid && leave.row[1:0] != 2'd3 && leave.row != ROW_W'(ROW_LAST))
          || (row_hist_q[HIST-1].valid && row_hist_q[HIST-1].row == leave.row + 1'b1));

      if (e > 0) begin : g_hand
        handover_meets_first_row :
        assert property (@(posedge clk) disable iff (!rst_n)
            (pe_valid[e-1][p+1] && pe_meta[e-1][p+1].row == ROW_W'(ELEM_ROWS * e - 1))
            == (row_hist_q[HAND-1].valid && row_hist_q[HAND-1].row == ROW_W'(ELEM_ROWS * e)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry assembly
  // ---------------------------------------------------------------------------
  // Q1^H rows are rounded on the way out and due three cycles behind their R
  // rows, and the tag is due one cycle ahead of them
  logic [2:0] done_last_q;
  logic       tag_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_last_q <= '0;
      tag_valid_q <= 1'b0;
    end else begin
      done_last_q <= {done_last_q[1:0], done_valid[NSS_MAX-1]};
      tag_valid_q <= tag_valid;
    end
  end

  rows_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done_valid[NSS_MAX-1] || ((&done_valid) && tag_valid_q));

  z_rows_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_z_valid[NSS_MAX-1] == done_last_q[2] && (!done_last_q[2] || (&done_z_valid)));

  // ---------------------------------------------------------------------------
  // Antecedent counts, printed at the end so an idle assertion shows
  // ---------------------------------------------------------------------------
  int unsigned count_ring;
  int unsigned count_rotations;

  initial begin
    count_ring      = 0;
    count_rotations = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_ring      <= count_ring + 1;
      count_rotations <= count_rotations + 32'(ring_run_q);
    end
  end

  final begin
    $display("%m: frame ring one-hot in %0d cycles, rotation checked in %0d", count_ring,
             count_rotations);
  end

endmodule

bind dmd_qrd dmd_qrd_chk u_dmd_qrd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .frame_at         (frame_at_q),
    .col_frame_at     (col_frame_at_q),
    .chin_qrd_valid   (chin_qrd_valid),
    .qrd_chst_wr_valid(qrd_chst_wr_valid),
    .hold_busy        (u_front.in_pending_q[0] && !u_front.in_launch_q[0]),
    .in_take          (u_front.in_take_q[0]),
    .pe_valid         (pe_valid),
    .pe_meta          (pe_meta),
    .done_valid       (done_valid),
    .done_z_valid     (done_z_valid),
    .tag_valid        (tag_valid)
);
