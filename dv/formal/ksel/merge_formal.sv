// =============================================================================
// merge_formal.sv : formal harness of the rank merge cell
// =============================================================================

module merge_formal #(
    parameter int LEN   = 8,
    parameter int KEY_W = 19
) (
    input logic [LEN-1:0][KEY_W-1:0] a_key,
    input logic [LEN-1:0][KEY_W-1:0] b_key
);

  localparam int INDEX_W = $clog2(LEN);
  localparam int SRC_W = INDEX_W + 1;
  localparam int COUNT_W = $clog2(2 * LEN + 1);

  logic [LEN-1:0][SRC_W-1:0] a_src;
  logic [LEN-1:0][SRC_W-1:0] b_src;
  logic [LEN-1:0][KEY_W-1:0] out_key;
  logic [LEN-1:0][SRC_W-1:0] out_src;
  logic                      in_sorted;
  logic [LEN-1:0]            rank_ok;

  // Sources: list a first, then list b
  for (genvar i = 0; i < LEN; i++) begin : g_src
    assign a_src[i] = {1'b0, INDEX_W'(i)};
    assign b_src[i] = {1'b1, INDEX_W'(i)};
  end

  dmd_merge #(
      .LEN_A  (LEN),
      .LEN_B  (LEN),
      .LEN_OUT(LEN),
      .HEAD_A (1),
      .HEAD_B (1),
      .KEY_W  (KEY_W),
      .SRC_W  (SRC_W)
  ) u_merge (
      .concat (1'b0),
      .a_key  (a_key),
      .a_src  (a_src),
      .b_key  (b_key),
      .b_src  (b_src),
      .out_key(out_key),
      .out_src(out_src)
  );

  // ---------------------------------------------------------------------------
  // Sorted inputs
  // ---------------------------------------------------------------------------
  always_comb begin
    in_sorted = 1'b1;
    for (int i = 1; i < LEN; i++) begin
      if (a_key[i] < a_key[i-1] || b_key[i] < b_key[i-1]) begin
        in_sorted = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output n names an input with its key and rank n
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [    COUNT_W-1:0] ahead;
    logic [KEY_W+SRC_W-1:0] order;
    logic [      KEY_W-1:0] found_key;

    for (int n = 0; n < LEN; n++) begin
      ahead = '0;
      order = {out_key[n], out_src[n]};
      found_key = out_src[n][INDEX_W] ? b_key[out_src[n][INDEX_W-1:0]]
          : a_key[out_src[n][INDEX_W-1:0]];
      for (int i = 0; i < LEN; i++) begin
        if ({a_key[i], a_src[i]} < order) begin
          ahead = ahead + 1'b1;
        end
        if ({b_key[i], b_src[i]} < order) begin
          ahead = ahead + 1'b1;
        end
      end
      rank_ok[n] = (ahead == COUNT_W'(n)) && (found_key == out_key[n]);
    end
  end

  always_comb begin
    assume (in_sorted);
    assert (&rank_ok);
  end

endmodule
