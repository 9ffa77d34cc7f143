// =============================================================================
// dmd_llr_min_chk.sv : LLR minimum search copy assertions
// =============================================================================

// Every property is one clocked expression, so the formal flow reads them
// unchanged.
module dmd_llr_min_chk
  import dmd_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic [        4:1]              search_valid_q,
    input logic [    PAR-1:0][NSS_MAX-1:0] s1_cand_valid_q,
    input logic [NSS_MAX-1:0][        1:0] s1_lane_valid_q,
    input logic [NSS_MAX-1:0][        1:0] s2_lane_valid_q,
    input logic [NSS_MAX-1:0][        1:0] s3_lane_valid_q,
    input logic [NSS_MAX-1:0][        1:0] s4_lane_valid_q,
    input logic                            s3_second,
    input logic                            s4_two_slot,
    input logic [NSS_MAX-1:0][        1:0] s3_lane_second_q,
    input logic [NSS_MAX-1:0][        1:0] s4_lane_two_slot_q,
    input logic                            s5_merge_valid,
    input logic [NSS_MAX-1:0][        1:0] s5_lane_merge,
    input logic                            min_valid,
    input logic [NSS_MAX-1:0][        1:0] min_lane_valid
);

  localparam int LANES = 2 * NSS_MAX;

  // ---------------------------------------------------------------------------
  // Valid copies
  // ---------------------------------------------------------------------------
  cand_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_cand_valid_q == {(PAR * NSS_MAX) {search_valid_q[1]}});

  lane_copy_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_lane_valid_q == {LANES{search_valid_q[1]}});

  lane_copy_2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_lane_valid_q == {LANES{search_valid_q[2]}});

  lane_copy_3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_lane_valid_q == {LANES{search_valid_q[3]}});

  lane_copy_4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_lane_valid_q == {LANES{search_valid_q[4]}});

  // The slot flag copies are data registers, read only while their stage is
  // valid
  second_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid_q[3] |-> (s3_lane_second_q == {LANES{s3_second}}));

  two_slot_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid_q[4] |-> (s4_lane_two_slot_q == {LANES{s4_two_slot}}));

  merge_copy :
  assert property (@(posedge clk) disable iff (!rst_n) s5_lane_merge == {LANES{s5_merge_valid}});

  min_copy :
  assert property (@(posedge clk) disable iff (!rst_n) min_lane_valid == {LANES{min_valid}});

endmodule

bind dmd_llr_min dmd_llr_min_chk u_dmd_llr_min_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .search_valid_q    (search_valid_q),
    .s1_cand_valid_q   (s1_cand_valid_q),
    .s1_lane_valid_q   (s1_lane_valid_q),
    .s2_lane_valid_q   (s2_lane_valid_q),
    .s3_lane_valid_q   (s3_lane_valid_q),
    .s4_lane_valid_q   (s4_lane_valid_q),
    .s3_second         (s3_meta_q.second),
    .s4_two_slot       (s4_meta_q.two_slot),
    .s3_lane_second_q  (s3_lane_second_q),
    .s4_lane_two_slot_q(s4_lane_two_slot_q),
    .s5_merge_valid    (s5_merge_valid),
    .s5_lane_merge     (s5_lane_merge),
    .min_valid         (min_valid),
    .min_lane_valid    (min_lane_valid)
);
