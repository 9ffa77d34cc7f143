// =============================================================================
// dmd_vin_prior.sv : prior stream FIFO and beat drop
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
    input  logic                    prior_tlast,
    input  logic [PRIOR_USER_W-1:0] prior_tuser,

    // Pairing at admission
    input  logic       vin_prior_take,
    input  logic       vin_prior_drop,
    output logic       prior_vin_beat_ok,
    output prior_tag_t prior_vin_head_tag,
    output logic       prior_vin_head_last,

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
  logic                          port_last_q;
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
    port_last_q <= prior_tlast;
    port_tag_q  <= prior_tuser;
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  logic       [PRIOR_DATA_W-1:0] fifo_data_q [PRIOR_DEPTH];
  logic       [ PRIOR_DEPTH-1:0] fifo_last_q;
  prior_tag_t [ PRIOR_DEPTH-1:0] fifo_tag_q;
  logic       [       PTR_W-1:0] wr_ptr_q;
  logic       [       PTR_W-1:0] rd_ptr_q;
  logic       [       PTR_W-1:0] taken_ptr_q;
  logic       [       CNT_W-1:0] fill_q;
  logic       [       CNT_W-1:0] fill_keep;
  logic       [       CNT_W-1:0] fill_take;
  logic                          avail_q;
  logic                          avail_next;
  logic                          drop_q;
  logic                          drop_next;
  logic                          drop_pop;
  logic                          pop;
  logic                          room_q;

  function automatic logic [PTR_W-1:0] ptr_step(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(PRIOR_DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign drop_pop = drop_q && avail_q;
  assign pop = vin_prior_take || drop_pop;
  // The pop comes from the admission, so the fill and the head flag are
  // formed for both outcomes and the pop only selects
  assign fill_keep = fill_q + CNT_W'(port_valid_q);
  assign fill_take = fill_keep - CNT_W'(1);
  assign avail_next = port_valid_q || (fill_q > CNT_W'(1)) || ((fill_q == CNT_W'(1)) && !pop);

  // A mismatch drops from the next cycle through the next beat with tlast
  assign drop_next = vin_prior_drop || (drop_q && !(drop_pop && fifo_last_q[rd_ptr_q]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q          <= '0;
      rd_ptr_q          <= '0;
      fill_q            <= '0;
      avail_q           <= 1'b0;
      drop_q            <= 1'b0;
      prior_vin_beat_ok <= 1'b0;
    end else begin
      if (port_valid_q) begin
        wr_ptr_q <= ptr_step(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_step(rd_ptr_q);
      end
      fill_q            <= pop ? fill_take : fill_keep;
      avail_q           <= avail_next;
      drop_q            <= drop_next;
      prior_vin_beat_ok <= avail_next && !drop_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PRIOR_DEPTH; e++) begin
      if (port_valid_q && (wr_ptr_q == PTR_W'(e))) begin
        fifo_data_q[e] <= port_data_q;
        fifo_last_q[e] <= port_last_q;
        fifo_tag_q[e]  <= port_tag_q;
      end
    end
  end

  assign prior_vin_head_tag  = fifo_tag_q[rd_ptr_q];
  assign prior_vin_head_last = fifo_last_q[rd_ptr_q];

  // A taken entry can be written again only at the end of the next cycle, so
  // its data is still there when the slot stage reads it
  always_ff @(posedge clk) begin
    taken_ptr_q <= rd_ptr_q;
  end

  assign prior_vin_taken_data = fifo_data_q[taken_ptr_q];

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
