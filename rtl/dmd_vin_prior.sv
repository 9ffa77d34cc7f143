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

    // Late list, newest first
    output logic       [PRIOR_LATE_DEPTH-1:0] prior_vin_late_valid,
    output prior_tag_t [PRIOR_LATE_DEPTH-1:0] prior_vin_late_tag,
    output logic       [    PRIOR_OWED_W-1:0] prior_vin_owed,

    // Data of the beat taken in the previous cycle
    output logic [PRIOR_DATA_W-1:0] prior_vin_taken_data
);

  localparam int PTR_W = $clog2(PRIOR_DEPTH);
  localparam int CNT_W = $clog2(PRIOR_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Port register
  // ---------------------------------------------------------------------------
  logic                          port_valid_q;
  logic       [PRIOR_DATA_W-1:0] port_data_q;
  prior_tag_t                    port_tag_q;
  logic                          accept;

  assign accept = prior_tvalid && prior_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_valid_q <= 1'b0;
    end else begin
      port_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    port_data_q <= prior_tdata;
    port_tag_q  <= prior_tuser;
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  logic       [PRIOR_DATA_W-1:0] fifo_data_q [PRIOR_DEPTH];
  prior_tag_t [ PRIOR_DEPTH-1:0] fifo_tag_q;
  prior_tag_t                    head_tag;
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
  logic                          consume;
  logic                          drop;
  logic                          pop;
  logic                          room_q;

  function automatic logic [PTR_W-1:0] ptr_step(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(PRIOR_DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign head_tag = fifo_tag_q[rd_ptr_q];

  // A late head is dropped at once, and no vector takes it
  assign drop = avail_q && head_late;
  assign prior_vin_beat_ok = avail_q && !head_late;

  // The tag compare runs beside the admission and meets it in the last gate
  assign consume = vin_prior_take && (vin_prior_tag_equal || refused_q);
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
        fifo_data_q[e] <= port_data_q;
        fifo_tag_q[e]  <= port_tag_q;
      end
    end
  end

  assign prior_vin_head_tag = head_tag;

  // A taken entry can be written again only at the end of the next cycle, so
  // its data is still there when the slot stage reads it
  always_ff @(posedge clk) begin
    taken_ptr_q <= rd_ptr_q;
  end

  assign prior_vin_taken_data = fifo_data_q[taken_ptr_q];

  // ---------------------------------------------------------------------------
  // Refused head
  // ---------------------------------------------------------------------------
  // The first vector that the head does not match leaves it in place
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
  prior_tag_t [PRIOR_LATE_DEPTH-1:0] late_tag_q;
  logic       [PRIOR_LATE_DEPTH-1:0] late_hit;
  logic                              late_hit_any;
  logic                              late_drop;
  logic       [PRIOR_LATE_DEPTH-1:0] late_keep;
  logic       [PRIOR_LATE_DEPTH-1:0] late_base;
  logic                              late_clear;
  logic                              late_join;
  logic       [    PRIOR_OWED_W-1:0] owed_q;
  logic                              owed_zero;
  logic                              owed_drop;
  logic       [    PRIOR_OWED_W-1:0] owed_keep;
  logic       [    PRIOR_OWED_W-1:0] owed_rise;
  logic       [    PRIOR_OWED_W-1:0] owed_next;
  logic                              owed_push;

  for (genvar i = 0; i < PRIOR_LATE_DEPTH; i++) begin : g_late_hit
    assign late_hit[i] = late_valid_q[i] && (late_tag_q[i] == head_tag);
  end

  assign late_hit_any = |late_hit;
  assign owed_zero    = (owed_q == '0);
  assign head_late    = late_hit_any || !owed_zero;

  // While beats are owed, a drop pays one of them whatever its tag and leaves
  // the list alone, because owed beats belong to vectors older than every
  // entry. Only with nothing owed is the drop's tag matched to the list.
  assign owed_drop = drop && !owed_zero;
  assign late_drop = drop && owed_zero;

  // A drop removes the oldest entry it hits and every older one, so equal
  // entries newer than the hit still catch the beats of their own vectors
  always_comb begin
    logic older_hit;
    older_hit = 1'b0;
    for (int i = PRIOR_LATE_DEPTH - 1; i >= 0; i--) begin
      late_keep[i] = late_valid_q[i] && !(late_drop && !older_hit);
      older_hit    = older_hit || late_hit[i];
    end
  end

  // The count after a drop, and after a drop and a push-out, are formed from
  // registers alone, so the admission only selects between them. A paid beat
  // and a push-out in one cycle cancel.
  assign owed_keep  = owed_drop ? owed_q - PRIOR_OWED_W'(1) : owed_q;
  assign owed_rise  = (owed_drop || (owed_q == '1)) ? owed_q : owed_q + PRIOR_OWED_W'(1);

  // A matching beat empties the list and the count. The vector joins the list
  // when it is answered PRIOR, or when the beat it matched was refused by the
  // vector before it.
  assign late_clear = vin_prior_take && vin_prior_tag_equal;
  assign late_join  = vin_prior_void || (vin_prior_take && (!vin_prior_tag_equal || refused_q));
  assign late_base  = late_clear ? '0 : late_keep;

  // Only an expiry that pushes an entry out of a full list owes a beat
  assign owed_push  = vin_prior_void && late_keep[PRIOR_LATE_DEPTH-1];

  always_comb begin
    if (late_clear) begin
      owed_next = '0;
    end else if (owed_push) begin
      owed_next = owed_rise;
    end else begin
      owed_next = owed_keep;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= '0;
      owed_q       <= '0;
    end else begin
      late_valid_q <= late_join ? {late_base[PRIOR_LATE_DEPTH-2:0], 1'b1} : late_base;
      owed_q       <= owed_next;
    end
  end

  always_ff @(posedge clk) begin
    if (late_join) begin
      late_tag_q <= {late_tag_q[PRIOR_LATE_DEPTH-2:0], vin_prior_tag};
    end
  end

  assign prior_vin_late_valid = late_valid_q;
  assign prior_vin_late_tag   = late_tag_q;
  assign prior_vin_owed       = owed_q;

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
