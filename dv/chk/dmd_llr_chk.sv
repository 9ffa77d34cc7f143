// =============================================================================
// dmd_llr_chk.sv : LLR unit slot order, latency and valid copies
// =============================================================================

// Every property is one clocked expression, so the formal flow reads them
// unchanged.
module dmd_llr_chk
  import dmd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input slot_meta_t                    stage_llr_meta,
    input logic                          min_valid,
    input logic       [       10:6]      scale_valid_q,
    input logic       [NSS_MAX-1:0][1:0] s6_lane_valid_q,
    input logic       [NSS_MAX-1:0][1:0] s7_lane_valid_q,
    input logic                          llr_out_valid
);

  localparam int LANES = 2 * NSS_MAX;

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  // The merge takes the first slot from its hold register in the cycle the
  // second slot passes the last level, so the second must follow at once
  logic first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else begin
      first_q <= stage_llr_meta.valid && stage_llr_meta.two_slot && !stage_llr_meta.second;
    end
  end

  second_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_q |-> (stage_llr_meta.valid && stage_llr_meta.second));

  second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_llr_meta.valid && stage_llr_meta.second) |-> first_q);

  // ---------------------------------------------------------------------------
  // Latency: one record LAT_LLR cycles after each vector's first slot
  // ---------------------------------------------------------------------------
  logic [LAT_LLR-1:0] record_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_due_q <= '0;
    end else begin
      record_due_q <= {record_due_q[LAT_LLR-2:0], stage_llr_meta.valid && !stage_llr_meta.second};
    end
  end

  record_latency :
  assert property (@(posedge clk) disable iff (!rst_n) llr_out_valid == record_due_q[LAT_LLR-1]);

  // ---------------------------------------------------------------------------
  // Valid copies
  // ---------------------------------------------------------------------------
  lane_copy_6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s6_lane_valid_q == {LANES{scale_valid_q[6]}});

  lane_copy_7 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s7_lane_valid_q == {LANES{scale_valid_q[7]}});

  scale_start :
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid_q[6] == $past(min_valid));

endmodule

bind dmd_llr dmd_llr_chk u_dmd_llr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stage_llr_meta (stage_llr_meta),
    .min_valid      (min_valid),
    .scale_valid_q  (scale_valid_q),
    .s6_lane_valid_q(s6_lane_valid_q),
    .s7_lane_valid_q(s7_lane_valid_q),
    .llr_out_valid  (llr_out_valid)
);
