// =============================================================================
// dmd_vin_prior.sv : prior stream FIFO, refusal and late list
// =============================================================================

module dmd_vin_prior
  import dmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Prior stream
    input  logic                    prior_tvalid,
    output logic                    prior_tready,
    input  logic [PRIOR_DATA_W-1:0] prior_tdata,
    input  logic [PRIOR_USER_W-1:0] prior_tuser,

    // Pairing at admission
    input  logic       vin_prior_take,
    input  logic       vin_prior_void,
    input  logic       vin_prior_tag_equal,
    input  prior_tag_t vin_prior_tag,
    output logic       prior_vin_beat_ok,
    output logic       prior_vin_refused,
    output prior_tag_t prior_vin_head_tag,
    output logic       prior_vin_head_repeat,

    // Late list, newest first
    output logic       [PRIOR_LATE_DEPTH-1:0] prior_vin_late_valid,
    output logic       [PRIOR_LATE_DEPTH-1:0] prior_vin_late_weak,
    output prior_tag_t [PRIOR_LATE_DEPTH-1:0] prior_vin_late_tag,
    output logic       [    PRIOR_OWED_W-1:0] prior_vin_owed,

    // Data of the beat taken in the previous cycle
    output logic [PRIOR_DATA_W-1:0] prior_vin_taken_data
);

  localparam int PTR_W = $clog2(PRIOR_DEPTH);
  localparam int CNT_W = $clog2(PRIOR_DEPTH + 1);
  localparam int LATE_KEPT = PRIOR_LATE_DEPTH - 1;

  // ---------------------------------------------------------------------------
  // Port register and repeat mark
  // ---------------------------------------------------------------------------
  logic                          port_valid_q;
  logic                          port_loaded_q;
  logic       [PRIOR_DATA_W-1:0] port_data_q;
  prior_tag_t                    port_tag_q;
  logic                          port_repeat_q;
  logic                          accept;
  logic                          repeat_now;

  // The port register loads only on acceptance, so it still holds the last
  // accepted beat when the next one arrives, and the compare needs no copy
  assign accept     = prior_tvalid && prior_tready;
  assign repeat_now = port_loaded_q && (prior_tuser == port_tag_q) && (prior_tdata == port_data_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q  <= 1'b0;
      port_loaded_q <= 1'b0;
    end else begin
      port_valid_q <= accept;
      if (accept) begin
        port_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      port_data_q <= prior_tdata;
      port_tag_q  <= prior_tuser;
    end
  end

  // Written to the FIFO only with port_valid_q
  always_ff @(posedge clk) begin
    port_repeat_q <= repeat_now;
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  logic       [PRIOR_DATA_W-1:0] fifo_data_q   [PRIOR_DEPTH];
  prior_tag_t [ PRIOR_DEPTH-1:0] fifo_tag_q;
  logic       [ PRIOR_DEPTH-1:0] fifo_repeat_q;
  prior_tag_t                    head_tag;
  logic                          head_repeat;
  logic       [       PTR_W-1:0] wr_ptr_q;
  logic       [       PTR_W-1:0] rd_ptr_q;
  logic       [       PTR_W-1:0] taken_ptr_q;
  logic       [       CNT_W-1:0] fill_q;
  logic       [       CNT_W-1:0] fill_keep;
  logic       [       CNT_W-1:0] fill_take;
  logic                          avail_q;
  logic                          avail_next;
  logic                          refused_q;
  logic                          head_late;
  logic                          head_suspect;
  logic                          consume;
  logic                          drop;
  logic                          pop;
  logic                          room_q;

  function automatic logic [PTR_W-1:0] ptr_step(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(PRIOR_DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign head_tag = fifo_tag_q[rd_ptr_q];
  assign head_repeat = fifo_repeat_q[rd_ptr_q];

  // A late head is dropped at once, and no vector takes it
  assign drop = avail_q && head_late;
  assign prior_vin_beat_ok = avail_q && !head_late;

  // A refused or suspect head leaves with any vector. The tag compare runs
  // beside the admission and meets it in the last gate.
  assign consume = vin_prior_take && (vin_prior_tag_equal || refused_q || head_suspect);
  assign pop = consume || drop;

  // The fill and the head flag are formed for both outcomes, and the pop only
  // selects
  assign fill_keep = fill_q + CNT_W'(port_valid_q);
  assign fill_take = fill_keep - CNT_W'(1);
  assign avail_next = port_valid_q || (fill_q > CNT_W'(1)) || ((fill_q == CNT_W'(1)) && !pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
      avail_q  <= 1'b0;
    end else begin
      if (port_valid_q) begin
        wr_ptr_q <= ptr_step(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_step(rd_ptr_q);
      end
      fill_q  <= pop ? fill_take : fill_keep;
      avail_q <= avail_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PRIOR_DEPTH; e++) begin
      if (port_valid_q && (wr_ptr_q == PTR_W'(e))) begin
        fifo_data_q[e]   <= port_data_q;
        fifo_tag_q[e]    <= port_tag_q;
        fifo_repeat_q[e] <= port_repeat_q;
      end
    end
  end

  assign prior_vin_head_tag    = head_tag;
  assign prior_vin_head_repeat = head_repeat;

  // A taken entry can be written again only at the end of the next cycle, so
  // its data is still there when the slot stage reads it
  always_ff @(posedge clk) begin
    taken_ptr_q <= rd_ptr_q;
  end

  assign prior_vin_taken_data = fifo_data_q[taken_ptr_q];

  // ---------------------------------------------------------------------------
  // Refused head
  // ---------------------------------------------------------------------------
  // The first vector that does not match the head leaves it in place, unless
  // the head is suspect
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else if (pop) begin
      refused_q <= 1'b0;
    end else if (vin_prior_take) begin
      refused_q <= 1'b1;
    end
  end

  assign prior_vin_refused = refused_q;

  // ---------------------------------------------------------------------------
  // Late list and owed count
  // ---------------------------------------------------------------------------
  logic       [PRIOR_LATE_DEPTH-1:0] late_valid_q;
  logic       [PRIOR_LATE_DEPTH-1:0] late_weak_q;
  prior_tag_t [PRIOR_LATE_DEPTH-1:0] late_tag_q;
  prior_tag_t [PRIOR_LATE_DEPTH-1:0] late_tag;
  prior_tag_t                        late_new_tag_q;
  logic                              late_shift_q;
  logic       [PRIOR_LATE_DEPTH-1:0] late_hit;
  logic       [PRIOR_LATE_DEPTH-1:0] late_oldest;
  logic                              firm_hit;
  logic                              oldest_weak_hit;
  logic                              late_drop;
  logic       [PRIOR_LATE_DEPTH-1:0] late_keep;
  logic       [       LATE_KEPT-1:0] match_rest;
  logic       [       LATE_KEPT-1:0] differ_rest;
  logic                              match_join;
  logic       [PRIOR_LATE_DEPTH-1:0] match_valid;
  logic       [PRIOR_LATE_DEPTH-1:0] match_weak;
  logic       [PRIOR_LATE_DEPTH-1:0] differ_valid;
  logic       [PRIOR_LATE_DEPTH-1:0] void_valid;
  logic       [PRIOR_LATE_DEPTH-1:0] void_weak;
  logic                              take_match;
  logic                              take_differ;
  logic                              late_stay;
  logic       [PRIOR_LATE_DEPTH-1:0] late_valid_next;
  logic       [PRIOR_LATE_DEPTH-1:0] late_weak_next;
  logic       [    PRIOR_OWED_W-1:0] owed_base_q;
  logic                              owed_push_q;
  logic                              owed_pending;
  logic       [    PRIOR_OWED_W-1:0] owed;
  logic                              owed_zero;
  logic                              owed_drop;
  logic       [    PRIOR_OWED_W-1:0] owed_next;
  logic                              oldest_firm;
  logic                              owed_push;

  for (genvar i = 0; i < PRIOR_LATE_DEPTH; i++) begin : g_late_hit
    assign late_hit[i] = late_valid_q[i] && (late_tag[i] == head_tag);
  end

  // Valid entries run from index 0, so the oldest is the highest one
  assign late_oldest     = late_valid_q & ~(late_valid_q >> 1);

  // The owed count takes a push-out a cycle late, so the admission reaches
  // one register rather than the count's carry chain
  assign owed_pending    = owed_push_q && (owed_base_q != '1);
  assign owed            = owed_base_q + PRIOR_OWED_W'(owed_pending);
  assign owed_zero       = (owed_base_q == '0) && !owed_push_q;

  // Late and suspect head
  assign firm_hit        = |(late_hit & ~late_weak_q);
  assign oldest_weak_hit = |(late_hit & late_weak_q & late_oldest);
  assign head_late       = firm_hit || !owed_zero;

  // Suspect is read only with a take, which never meets a late head, so the
  // late check is left out
  assign head_suspect    = head_repeat || oldest_weak_hit;

  // While beats are owed, a drop pays one of them whatever its tag and leaves
  // the list alone, because owed beats belong to vectors older than every
  // entry. Only with nothing owed is the drop's tag matched to the list.
  assign owed_drop       = drop && !owed_zero;
  assign late_drop       = drop && owed_zero;

  // A drop removes the oldest firm entry it hits and every older one, so
  // equal entries newer than the hit still catch the beats of their own
  // vectors. A weak entry's beat may have been taken already, so a weak hit
  // alone marks no place in the list.
  always_comb begin
    logic older_hit;
    older_hit = 1'b0;
    for (int i = PRIOR_LATE_DEPTH - 1; i >= 0; i--) begin
      late_keep[i] = late_valid_q[i] && !(late_drop && !older_hit);
      older_hit    = older_hit || (late_hit[i] && !late_weak_q[i]);
    end
  end

  // A paid beat and a pending push-out cancel
  always_comb begin
    owed_next = owed_base_q;
    if (owed_pending && !owed_drop) begin
      owed_next = owed_base_q + PRIOR_OWED_W'(1);
    end else if (owed_drop && !owed_pending) begin
      owed_next = owed_base_q - PRIOR_OWED_W'(1);
    end
  end

  // Entries behind a vector that takes the head and joins, for a matching and
  // a differing beat. Weak entries are older than firm ones, so removing the
  // weak entries or the oldest one clears valid bits at the old end only, and
  // the tags shift as on any join. A refusal keeps the firm entries, as a
  // consumed differing beat does unless it equals the oldest weak entry.
  always_comb begin
    match_rest  = '0;
    differ_rest = late_valid_q[LATE_KEPT-1:0] & ~late_weak_q[LATE_KEPT-1:0];
    if (oldest_weak_hit) begin
      match_rest  = late_valid_q[LATE_KEPT-1:0] & ~late_oldest[LATE_KEPT-1:0];
      differ_rest = late_valid_q[LATE_KEPT-1:0] & ~late_oldest[LATE_KEPT-1:0];
    end else if (refused_q) begin
      // The refusing vector joined last and nothing joins while its beat
      // waits, so its entry is the newest. It alone stays, and turns weak.
      match_rest = LATE_KEPT'(late_valid_q[0]);
    end
  end

  // Lists after a take, for each outcome of the tag compare
  assign match_join = oldest_weak_hit || refused_q;
  assign match_valid = match_join ? {match_rest, 1'b1} : '0;
  assign match_weak = {match_valid[PRIOR_LATE_DEPTH-1:1], oldest_weak_hit};
  assign differ_valid = {differ_rest, 1'b1};

  // List after an expiry, behind a drop of the same cycle
  assign void_valid = {late_keep[LATE_KEPT-1:0], 1'b1};
  assign void_weak = {late_weak_q[LATE_KEPT-1:0] & late_keep[LATE_KEPT-1:0], 1'b0};

  // The lists are formed ahead of the admission and its tag compare, which
  // only select in the last gates
  assign take_match = vin_prior_take && vin_prior_tag_equal;
  assign take_differ = vin_prior_take && !vin_prior_tag_equal;
  assign late_stay = !vin_prior_take && !vin_prior_void;

  assign late_valid_next = ({PRIOR_LATE_DEPTH{take_match}} & match_valid) |
      ({PRIOR_LATE_DEPTH{take_differ}} & differ_valid) |
      ({PRIOR_LATE_DEPTH{vin_prior_void}} & void_valid) |
      ({PRIOR_LATE_DEPTH{late_stay}} & late_keep);
  assign late_weak_next = ({PRIOR_LATE_DEPTH{take_match}} & match_weak) |
      ({PRIOR_LATE_DEPTH{vin_prior_void}} & void_weak) |
      ({PRIOR_LATE_DEPTH{late_stay}} & late_weak_q & late_keep);

  // Only an expiry that pushes a firm entry out of a full list owes a beat. A
  // take always finds the count at zero, because every head is late while
  // beats are owed, so emptying the list leaves the count alone.
  assign oldest_firm = late_keep[PRIOR_LATE_DEPTH-1] && !late_weak_q[PRIOR_LATE_DEPTH-1];
  assign owed_push = vin_prior_void && oldest_firm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= '0;
      late_weak_q  <= '0;
      owed_base_q  <= '0;
      owed_push_q  <= 1'b0;
    end else begin
      late_valid_q <= late_valid_next;
      late_weak_q  <= late_weak_next;
      owed_base_q  <= owed_next;
      owed_push_q  <= owed_push;
    end
  end

  // Every vector that takes the head or expires without a beat shifts its tag
  // in a cycle late, so the admission reaches one register rather than every
  // tag. A vector that empties the list shifts its tag into invalid entries.
  assign late_tag = late_shift_q ? {late_tag_q[PRIOR_LATE_DEPTH-2:0], late_new_tag_q} : late_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_shift_q <= 1'b0;
    end else begin
      late_shift_q <= vin_prior_take || vin_prior_void;
    end
  end

  always_ff @(posedge clk) begin
    late_new_tag_q <= vin_prior_tag;
    late_tag_q     <= late_tag;
  end

  assign prior_vin_late_valid = late_valid_q;
  assign prior_vin_late_weak  = late_weak_q;
  assign prior_vin_late_tag   = late_tag;
  assign prior_vin_owed       = owed;

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  // Beats in the port register and the FIFO are those accepted before this
  // cycle less those taken before it. Ready in the next cycle counts this
  // cycle's acceptance and leaves this cycle's pop out, so the admission
  // never reaches the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b1;
    end else begin
      room_q <= ((CNT_W + 1)'(fill_q) + (CNT_W + 1)'(port_valid_q) + (CNT_W + 1)'(accept)) <
          (CNT_W + 1)'(PRIOR_DEPTH);
    end
  end

  // Gated by the synchronized reset as the other ports are, so the first beat
  // can be accepted on the edge that ends reset
  assign prior_tready = rst_n && room_q;

endmodule
