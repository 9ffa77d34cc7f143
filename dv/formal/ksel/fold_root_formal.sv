// =============================================================================
// fold_root_formal.sv : root list assumptions of the fold proof
// =============================================================================

// The merge tree leaves each slot's candidates in key order, ties in source
// order. The fold proof assumes this of the cut root registers.
module fold_root_formal
  import dmd_pkg::*;
#(
    parameter int META_W = 4 + K_W
) (
    input logic [META_W-1:0]                   root_meta,
    input logic [ K_MAX-1:0][     KEY_W-1:0]   root_key,
    input logic [ K_MAX-1:0][     SRC_W-2:0]   root_src
);

  logic root_valid;
  logic root_zf;
  logic root_sorted;

  assign root_valid = root_meta[META_W-1];
  assign root_zf    = root_meta[K_W];

  always_comb begin
    root_sorted = 1'b1;
    for (int rank = 1; rank < K_MAX; rank++) begin
      if ({root_key[rank], root_src[rank]} <= {root_key[rank-1], root_src[rank-1]}) begin
        root_sorted = 1'b0;
      end
    end
  end

  always_comb begin
    if (root_valid && !root_zf) begin
      assume (root_sorted);
    end
  end

endmodule

bind dmd_ksel fold_root_formal u_fold_root_formal (
    .root_meta(tree_meta[LEVELS]),
    .root_key (node_key[ROOT]),
    .root_src (node_src[ROOT])
);
