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
  // Reference: a two-pointer merge, list a first on a tie
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [INDEX_W:0] a_at;
    logic [INDEX_W:0] b_at;
    logic             take_a;

    a_at = '0;
    b_at = '0;
    for (int n = 0; n < LEN; n++) begin
      take_a = (int'(b_at) >= LEN) || (int'(a_at) < LEN && a_key[a_at] <= b_key[b_at]);
      if (take_a) begin
        rank_ok[n] = (out_key[n] == a_key[a_at]) && (out_src[n] == a_src[a_at]);
        a_at = a_at + 1'b1;
      end else begin
        rank_ok[n] = (out_key[n] == b_key[b_at]) && (out_src[n] == b_src[b_at]);
        b_at = b_at + 1'b1;
      end
    end
  end

  always_comb begin
    assume (in_sorted);
    assert (&rank_ok);
  end

endmodule
