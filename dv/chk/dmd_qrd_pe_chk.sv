// =============================================================================
// dmd_qrd_pe_chk.sv : QR element skip, row and frame assertions
// =============================================================================

// Every property is one clocked expression, the form the formal flow takes.
// A row is dead when it is at or above the tone's NRX. The antecedent counts
// show how often each one held, because a dead row of zero words is skipped
// even without its live term.
module dmd_qrd_pe_chk
  import dmd_pkg::*;
  import dmd_qrd_pkg::*;
#(
    parameter int POS  = 0,
    parameter int ELEM = 0
) (
    input logic      clk,
    input logic      rst_n,
    input logic      pe_valid_in,
    input qrd_meta_t pe_meta_in,
    input rrow_t     pe_u_in,
    input zrow_t     pe_v_in,
    input logic      pe_valid_out,
    input qrd_meta_t pe_meta_out,
    input rrow_t     pe_u_out,
    input zrow_t     pe_v_out,
    input rrow_t     pe_r_out,
    input zrow_t     pe_z_out,
    input logic      pre_negate,
    input logic      pre_skip,
    input logic      re_skip,
    input rrow_t     ph_u_out,
    input zrow_t     ph_v_out,
    input rrow_t     re_r_in,
    input zrow_t     re_z_in
);

  localparam int ZCOLS = elem_zcols(ELEM);
  // A row's trailing words leave the phase step this long after it enters,
  // and the element this long after that
  localparam int PHASE_OUT = STEP_LAT + 2;
  localparam int REAL_OUT = PE_LAT - PHASE_OUT;
  localparam int PHASE_PTR_W = $clog2(PHASE_OUT);
  localparam int REAL_PTR_W = $clog2(REAL_OUT);

  typedef struct packed {
    logic      valid;
    qrd_meta_t meta;
  } row_mark_t;

  // Pivot, the words after it and the Z columns this element holds
  typedef struct packed {
    logic signed [RW_W-1:0] pivot;
    rrow_t                  u;
    zrow_t                  v;
  } row_words_t;

  function automatic row_words_t row_words(input logic signed [RW_W-1:0] pivot, input rrow_t u,
                                           input zrow_t v);
    row_words_t words;
    words       = '0;
    words.pivot = pivot;
    for (int k = POS + 1; k < NSS_MAX; k++) begin
      words.u[k] = u[k];
    end
    for (int c = 0; c < ZCOLS; c++) begin
      words.v[c] = v[c];
    end
    return words;
  endfunction

  function automatic logic outside_zero(input rrow_t u, input zrow_t v);
    logic zero;
    zero = 1'b1;
    for (int k = 0; k < POS; k++) begin
      zero &= u[k] == '0;
    end
    for (int c = ZCOLS; c < NRX_MAX; c++) begin
      zero &= v[c] == '0;
    end
    return zero;
  endfunction

  function automatic logic dead(input row_mark_t mark);
    return mark.valid && !mark.meta.live;
  endfunction

  // ---------------------------------------------------------------------------
  // Row marks by cycles since entry
  // ---------------------------------------------------------------------------
  row_mark_t row_hist_q        [PE_LAT];
  row_mark_t enter;
  row_mark_t at_out;
  row_mark_t previous;
  logic      dead_enter;
  logic      dead_at_phase;
  logic      dead_at_real;
  logic      dead_at_phase_out;
  logic      dead_at_out;

  assign enter             = '{valid: pe_valid_in, meta: pe_meta_in};
  assign at_out            = row_hist_q[PE_LAT-1];
  assign previous          = row_hist_q[STEP_LAT-1];
  assign dead_enter        = dead(enter);
  assign dead_at_phase     = dead(row_hist_q[0]);
  assign dead_at_real      = dead(row_hist_q[STEP_LAT]);
  assign dead_at_phase_out = dead(row_hist_q[PHASE_OUT-1]);
  assign dead_at_out       = dead(at_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < PE_LAT; s++) begin
        row_hist_q[s] <= '0;
      end
    end else begin
      row_hist_q[0] <= enter;
      for (int s = 1; s < PE_LAT; s++) begin
        row_hist_q[s] <= row_hist_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dead row words, kept until their step ends
  // ---------------------------------------------------------------------------
  // Both rings are written only for dead rows. Each pointer returns to a slot
  // exactly one hold later, so the slot it reads was written by the row that
  // the mark of the same age describes.
  logic        [PHASE_PTR_W-1:0] phase_ptr_q;
  logic        [ REAL_PTR_W-1:0] real_ptr_q;
  row_words_t                    phase_ring_q[PHASE_OUT];
  row_words_t                    row_ring_q  [ REAL_OUT];
  row_words_t                    state_ring_q[ REAL_OUT];
  logic signed [       RW_W-1:0] ph_pivot_q;
  logic signed [       RW_W-1:0] re_pivot_q;
  row_words_t                    phase_in;
  row_words_t                    phase_out;
  row_words_t                    row_out;
  row_words_t                    state_found;
  row_words_t                    state_left;

  assign phase_in    = row_words(pe_u_in[POS].re, pe_u_in, pe_v_in);
  assign phase_out   = row_words(ph_pivot_q, ph_u_out, ph_v_out);
  assign row_out     = row_words('0, pe_u_out, pe_v_out);
  assign state_found = row_words(re_pivot_q, re_r_in, re_z_in);
  assign state_left  = row_words(pe_r_out[POS].re, pe_r_out, pe_z_out);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_ptr_q <= '0;
      real_ptr_q  <= '0;
    end else begin
      phase_ptr_q <= (phase_ptr_q == PHASE_PTR_W'(PHASE_OUT - 1)) ? '0 : phase_ptr_q + 1'b1;
      real_ptr_q  <= (real_ptr_q == REAL_PTR_W'(REAL_OUT - 1)) ? '0 : real_ptr_q + 1'b1;
    end
  end

  // The pivot of each step runs a cycle ahead of the other words
  always_ff @(posedge clk) begin
    ph_pivot_q <= ph_u_out[POS].re;
    re_pivot_q <= re_r_in[POS].re;
  end

  always_ff @(posedge clk) begin
    if (dead_enter) begin
      phase_ring_q[phase_ptr_q] <= phase_in;
    end
    if (dead_at_phase_out) begin
      row_ring_q[real_ptr_q]   <= '{pivot: '0, u: phase_out.u, v: phase_out.v};
      state_ring_q[real_ptr_q] <= state_found;
    end
  end

  // ---------------------------------------------------------------------------
  // Dead rows take neither step
  // ---------------------------------------------------------------------------
  dead_row_skips_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !dead_at_phase || (pre_skip && !pre_negate));

  dead_row_skips_real :
  assert property (@(posedge clk) disable iff (!rst_n) !dead_at_real || re_skip);

  // A skipped step changes no word
  phase_keeps_dead_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dead_at_phase_out || phase_out == phase_ring_q[phase_ptr_q]);

  real_keeps_dead_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dead_at_out || row_out == row_ring_q[real_ptr_q]);

  dead_row_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dead_at_out || state_left == state_ring_q[real_ptr_q]);

  // ---------------------------------------------------------------------------
  // Rows in and out
  // ---------------------------------------------------------------------------
  logic valid_known;
  logic words_known;
  logic in_range;
  logic live_next;

  assign valid_known = !$isunknown(pe_valid_in);
  assign words_known = !$isunknown({pe_meta_in, phase_in});
  assign in_range    = outside_zero(pe_u_in, pe_v_in);
  assign live_next   = enter.valid && enter.meta.live && enter.meta.row[1:0] != 2'd0;

  row_out_follows_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_valid_out == at_out.valid && (!pe_valid_out || pe_meta_out == at_out.meta));

  row_in_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_known && (!pe_valid_in || words_known));

  // Words before the pivot and Z columns past this element are zero
  row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !pe_valid_in || in_range);

  // A live row of the tone follows only live rows of the tone
  live_rows_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      !live_next ||
      (previous.valid && previous.meta.live && previous.meta.row == enter.meta.row - 1'b1));

  // ---------------------------------------------------------------------------
  // Antecedent counts
  // ---------------------------------------------------------------------------
  // A turning pivot is one the phase step would rotate in a live row, and a
  // nonzero pivot one the real step would rotate
  logic dead_turning;
  logic dead_nonzero;

  assign dead_turning = dead_enter && (pe_u_in[POS].im != '0 || pe_u_in[POS].re < 0);
  assign dead_nonzero = dead_at_real && ph_u_out[POS].re != '0;

  dead_turning_seen :
  cover property (@(posedge clk) disable iff (!rst_n) dead_turning);

  dead_nonzero_seen :
  cover property (@(posedge clk) disable iff (!rst_n) dead_nonzero);

  dead_out_seen :
  cover property (@(posedge clk) disable iff (!rst_n) dead_at_out);

  live_next_seen :
  cover property (@(posedge clk) disable iff (!rst_n) live_next);

  localparam string KIND = "dmd_qrd_pe_chk";

  int unsigned rows_in_count;
  int unsigned rows_out_count;
  int unsigned live_next_count;
  int unsigned dead_phase_count;
  int unsigned dead_turning_count;
  int unsigned dead_real_count;
  int unsigned dead_nonzero_count;
  int unsigned dead_phase_out_count;
  int unsigned dead_out_count;

  string fire_path;

  initial begin
    rows_in_count        = 0;
    rows_out_count       = 0;
    live_next_count      = 0;
    dead_phase_count     = 0;
    dead_turning_count   = 0;
    dead_real_count      = 0;
    dead_nonzero_count   = 0;
    dead_phase_out_count = 0;
    dead_out_count       = 0;

    fire_path = $sformatf("%m");
    dmd_chk_pkg::fire_open(KIND, "elements", fire_path);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      rows_in_count        <= rows_in_count + int'(pe_valid_in);
      rows_out_count       <= rows_out_count + int'(pe_valid_out);
      live_next_count      <= live_next_count + int'(live_next);
      dead_phase_count     <= dead_phase_count + int'(dead_at_phase);
      dead_turning_count   <= dead_turning_count + int'(dead_turning);
      dead_real_count      <= dead_real_count + int'(dead_at_real);
      dead_nonzero_count   <= dead_nonzero_count + int'(dead_nonzero);
      dead_phase_out_count <= dead_phase_out_count + int'(dead_at_phase_out);
      dead_out_count       <= dead_out_count + int'(dead_at_out);
    end
  end

  // Rows at or above NRX, and live rows after live rows, need tones of NRX
  // below and above each column's rows, and the second only fires in a
  // column that holds two rows or more. Nonzero words in rows at or above NRX
  // need the forced-row runs.
  localparam bit COLUMN_PAIRS = NRX_MAX - ELEM_ROWS * ELEM > 1;

  final begin
    bit traffic;
    bit mixed;
    bit forced;

    traffic = dmd_chk_pkg::fire_required("fires");
    mixed   = dmd_chk_pkg::fire_required("nrx_mix");
    forced  = dmd_chk_pkg::fire_required("forced_rows");

    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "rows in", rows_in_count, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "rows out", rows_out_count, traffic);
    dmd_chk_pkg::fire_count(KIND, fire_path, 0, "live after live", live_next_count,
                            mixed && COLUMN_PAIRS);
    dmd_chk_pkg::fire_count(KIND, fire_path, 1, "dead rows in", dead_phase_count, mixed);
    dmd_chk_pkg::fire_count(KIND, fire_path, 1, "turning", dead_turning_count, forced);
    dmd_chk_pkg::fire_count(KIND, fire_path, 1, "out of phase step", dead_phase_out_count, mixed);
    dmd_chk_pkg::fire_count(KIND, fire_path, 1, "at real step", dead_real_count, mixed);
    dmd_chk_pkg::fire_count(KIND, fire_path, 1, "nonzero", dead_nonzero_count, forced);
    dmd_chk_pkg::fire_count(KIND, fire_path, 1, "out", dead_out_count, mixed);
    dmd_chk_pkg::fire_close(KIND, fire_path);
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the words that the element holds are compared
  logic unused_words;
  assign unused_words = ^{ph_u_out, pe_r_out};
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind dmd_qrd_pe dmd_qrd_pe_chk #(
    .POS (POS),
    .ELEM(ELEM)
) u_dmd_qrd_pe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pe_valid_in (pe_valid_in),
    .pe_meta_in  (pe_meta_in),
    .pe_u_in     (pe_u_in),
    .pe_v_in     (pe_v_in),
    .pe_valid_out(pe_valid_out),
    .pe_meta_out (pe_meta_out),
    .pe_u_out    (pe_u_out),
    .pe_v_out    (pe_v_out),
    .pe_r_out    (pe_r_out),
    .pe_z_out    (pe_z_out),
    .pre_negate  (pre_negate),
    .pre_skip    (pre_skip),
    .re_skip     (re_skip),
    .ph_u_out    (ph_u_out),
    .ph_v_out    (ph_v_out),
    .re_r_in     (re_r_in),
    .re_z_in     (re_z_in)
);
