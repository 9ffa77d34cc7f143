// =============================================================================
// dmd_merge.sv : rank merge of two sorted lists
// =============================================================================

module dmd_merge #(
    parameter int LEN_A   = 16,
    parameter int LEN_B   = 16,
    parameter int LEN_OUT = 16,
    parameter int HEAD_A  = 1,
    parameter int HEAD_B  = 1,
    parameter int KEY_W   = 19,
    parameter int SRC_W   = 7
) (
    input  logic                          concat,
    input  logic [  LEN_A-1:0][KEY_W-1:0] a_key,
    input  logic [  LEN_A-1:0][SRC_W-1:0] a_src,
    input  logic [  LEN_B-1:0][KEY_W-1:0] b_key,
    input  logic [  LEN_B-1:0][SRC_W-1:0] b_src,
    output logic [LEN_OUT-1:0][KEY_W-1:0] out_key,
    output logic [LEN_OUT-1:0][SRC_W-1:0] out_src
);

  // a_first[i][j]: a[i] leaves ahead of b[j]; a tie goes to list a
  logic [  LEN_A-1:0][LEN_B-1:0] a_first;
  logic [LEN_OUT-1:0][LEN_A-1:0] merge_sel_a;
  logic [LEN_OUT-1:0][LEN_B-1:0] merge_sel_b;
  logic [LEN_OUT-1:0][LEN_A-1:0] sel_a;
  logic [LEN_OUT-1:0][LEN_B-1:0] sel_b;

  // ---------------------------------------------------------------------------
  // Anti-diagonal compares
  // ---------------------------------------------------------------------------
  // Only the diagonals i + j < LEN_OUT are built. The remaining bits stay zero
  // and are never selected, so synthesis removes them.
  always_comb begin
    a_first = '0;
    for (int i = 0; i < LEN_A; i++) begin
      for (int j = 0; j < LEN_B; j++) begin
        if (i + j < LEN_OUT) begin
          a_first[i][j] = (a_key[i] <= b_key[j]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge path decode
  // ---------------------------------------------------------------------------
  // Output n is a[i] when exactly n - i entries of b lead it, and b[j] when
  // exactly n - j entries of a lead it.
  always_comb begin
    merge_sel_a = '0;
    merge_sel_b = '0;
    for (int n = 0; n < LEN_OUT; n++) begin
      for (int i = 0; i < LEN_A; i++) begin
        if (i <= n && n - i <= LEN_B) begin
          merge_sel_a[n][i] = 1'b1;
          if (n - i > 0) begin
            merge_sel_a[n][i] = merge_sel_a[n][i] & ~a_first[i][n-i-1];
          end
          if (n - i < LEN_B) begin
            merge_sel_a[n][i] = merge_sel_a[n][i] & a_first[i][n-i];
          end
        end
      end
      for (int j = 0; j < LEN_B; j++) begin
        if (j <= n && n - j <= LEN_A) begin
          merge_sel_b[n][j] = 1'b1;
          if (n - j > 0) begin
            merge_sel_b[n][j] = merge_sel_b[n][j] & a_first[n-j-1][j];
          end
          if (n - j < LEN_A) begin
            merge_sel_b[n][j] = merge_sel_b[n][j] & ~a_first[n-j][j];
          end
        end
      end
    end
  end

  // Concatenation keeps the heads of a, then the heads of b
  always_comb begin
    sel_a = merge_sel_a;
    sel_b = merge_sel_b;
    if (concat) begin
      sel_a = '0;
      sel_b = '0;
      for (int n = 0; n < LEN_OUT; n++) begin
        if (n < HEAD_A && n < LEN_A) begin
          sel_a[n][n] = 1'b1;
        end else if (n >= HEAD_A && n - HEAD_A < HEAD_B && n - HEAD_A < LEN_B) begin
          sel_b[n][n-HEAD_A] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One-hot select
  // ---------------------------------------------------------------------------
  always_comb begin
    out_key = '0;
    out_src = '0;
    for (int n = 0; n < LEN_OUT; n++) begin
      for (int i = 0; i < LEN_A; i++) begin
        out_key[n] = out_key[n] | ({KEY_W{sel_a[n][i]}} & a_key[i]);
        out_src[n] = out_src[n] | ({SRC_W{sel_a[n][i]}} & a_src[i]);
      end
      for (int j = 0; j < LEN_B; j++) begin
        out_key[n] = out_key[n] | ({KEY_W{sel_b[n][j]}} & b_key[j]);
        out_src[n] = out_src[n] | ({SRC_W{sel_b[n][j]}} & b_src[j]);
      end
    end
  end

endmodule
