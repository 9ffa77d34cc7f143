// =============================================================================
// dmd_ksel_fold_chk.sv : selection network two-slot fold assertions
// =============================================================================

// The checker watches the root of the merge tree and the outputs. Every
// property is one clocked expression, so the formal flow reads them unchanged.
module dmd_ksel_fold_chk
  import dmd_pkg::*;
#(
    parameter int META_W = 4 + K_W
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [            META_W-1:0]     root_meta,
    input logic [             K_MAX-1:0][KEY_W-1:0] root_key,
    input logic [             K_MAX-1:0][SRC_W-2:0] root_src,
    input logic                              out_valid,
    input logic                              out_two_slot,
    input logic                              out_second,
    input logic [               PAR-1:0][KEY_W-1:0] out_key,
    input logic [               PAR-1:0][SRC_W-1:0] out_src
);

  if (SLOTS_MAX > 1) begin : g_fold

    localparam int HIST = 3;
    localparam int LOCAL_W = SRC_W - 1;
    localparam int INDEX_W = $clog2(K_MAX + 1);
    localparam int ORDER_W = KEY_W + SRC_W;
    localparam logic [KEY_W-1:0] KEY_NONE = '1;

    typedef struct packed {
      logic           valid;
      logic           two_slot;
      logic           second;
      logic           zf;
      logic [K_W-1:0] k;
    } fold_meta_t;

    typedef logic [K_MAX-1:0][KEY_W-1:0] list_key_t;
    typedef logic [K_MAX-1:0][LOCAL_W-1:0] list_src_t;

    fold_meta_t             root;
    fold_meta_t [     1:0]  meta_q;
    list_key_t  [HIST-1:0]  key_q;
    list_src_t  [HIST-1:0]  src_q;
    fold_meta_t             own;
    list_key_t              own_key;
    list_src_t              own_src;
    list_key_t              first_key;
    list_src_t              first_src;
    list_key_t              second_key;
    list_src_t              second_src;
    logic                   root_sorted;
    logic       [K_MAX-1:0][ORDER_W-1:0] merged;
    logic       [  PAR-1:0] fold_ok;

    assign root = fold_meta_t'(root_meta);

    // -------------------------------------------------------------------------
    // Root history
    // -------------------------------------------------------------------------
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q <= '0;
      end else begin
        meta_q <= {meta_q[0], root};
      end
    end

    always_ff @(posedge clk) begin
      key_q <= {key_q[HIST-2:0], root_key};
      src_q <= {src_q[HIST-2:0], root_src};
    end

    // -------------------------------------------------------------------------
    // Root lists of the vector now leaving
    // -------------------------------------------------------------------------
    // The output follows the root by two cycles, the wait for the second slot
    // and the output register.
    assign own     = meta_q[1];
    assign own_key = key_q[1];
    assign own_src = src_q[1];

    assign first_key  = (own.two_slot && own.second) ? key_q[2] : key_q[1];
    assign first_src  = (own.two_slot && own.second) ? src_q[2] : src_q[1];
    assign second_key = (own.two_slot && own.second) ? key_q[1] : key_q[0];
    assign second_src = (own.two_slot && own.second) ? src_q[1] : src_q[0];

    // -------------------------------------------------------------------------
    // Root order: key, then source
    // -------------------------------------------------------------------------
    always_comb begin
      root_sorted = 1'b1;
      for (int rank = 1; rank < K_MAX; rank++) begin
        if ({root_key[rank], root_src[rank]} <= {root_key[rank-1], root_src[rank-1]}) begin
          root_sorted = 1'b0;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Fold reference
    // -------------------------------------------------------------------------
    // A plain two-pointer merge of the two root lists. The first slot wins a
    // tie of keys, which is the key, slot and source order because each root
    // list is already in key and source order.
    always_comb begin
      logic [INDEX_W-1:0] first_at;
      logic [INDEX_W-1:0] second_at;
      logic               take_first;

      first_at  = '0;
      second_at = '0;
      for (int n = 0; n < K_MAX; n++) begin
        take_first = (int'(second_at) >= K_MAX)
            || (int'(first_at) < K_MAX && first_key[first_at] <= second_key[second_at]);
        if (take_first) begin
          merged[n] = {first_key[first_at], 1'b0, first_src[first_at]};
          first_at  = first_at + 1'b1;
        end else begin
          merged[n] = {second_key[second_at], 1'b1, second_src[second_at]};
          second_at = second_at + 1'b1;
        end
      end
    end

    always_comb begin
      logic [K_W-1:0] target;

      fold_ok = '1;
      for (int n = 0; n < PAR; n++) begin
        target = (own.two_slot && own.second) ? K_W'(PAR + n) : K_W'(n);
        if (own.zf) begin
          fold_ok[n] = (out_key[n] == own_key[n]) && (out_src[n] == {own.second, own_src[n]});
        end else if (target >= own.k) begin
          fold_ok[n] = (out_key[n] == KEY_NONE);
        end else if (!own.two_slot) begin
          fold_ok[n] = (out_key[n] == own_key[n]) && (out_src[n] == {own.second, own_src[n]});
        end else begin
          fold_ok[n] = ({out_key[n], out_src[n]} == merged[target]);
        end
      end
    end

    // -------------------------------------------------------------------------
    // Root contract
    // -------------------------------------------------------------------------
    root_lists_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        !root.valid || root.zf || root_sorted);

    root_second_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(meta_q[0].valid && meta_q[0].two_slot && !meta_q[0].second)
        || (root.valid && root.two_slot && root.second && root.zf == meta_q[0].zf
            && root.k == meta_q[0].k));

    root_first_leads :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(root.valid && root.two_slot && root.second)
        || (meta_q[0].valid && meta_q[0].two_slot && !meta_q[0].second));

    // -------------------------------------------------------------------------
    // Fold and output slot
    // -------------------------------------------------------------------------
    fold_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == own.valid);

    fold_slot_pattern :
    assert property (@(posedge clk) disable iff (!rst_n)
        !out_valid || (out_two_slot == own.two_slot && out_second == own.second));

    fold_k_smallest :
    assert property (@(posedge clk) disable iff (!rst_n) !out_valid || (&fold_ok));

  end

endmodule

bind dmd_ksel dmd_ksel_fold_chk u_dmd_ksel_fold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .root_meta   (tree_meta[LEVELS]),
    .root_key    (node_key[ROOT]),
    .root_src    (node_src[ROOT]),
    .out_valid   (out_valid),
    .out_two_slot(out_two_slot),
    .out_second  (out_second),
    .out_key     (out_key),
    .out_src     (out_src)
);
