// =============================================================================
// dmd_ksel.sv : K-best selection network
// =============================================================================

module dmd_ksel
  import dmd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic                                 in_two_slot,
    input  logic                                 in_second,
    input  logic                                 in_zf,
    input  logic [K_W-1:0]                       in_k,
    input  logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] in_key,
    output logic                                 out_valid,
    output logic                                 out_two_slot,
    output logic                                 out_second,
    output logic [PAR-1:0][KEY_W-1:0]            out_key,
    output logic [PAR-1:0][SRC_W-1:0]            out_src
);

  // ---------------------------------------------------------------------------
  // Tree geometry
  // ---------------------------------------------------------------------------
  localparam int LEVELS = MERGE_LEVELS;
  localparam int LOCAL_W = SRC_PAR_W + SRC_RANK_W;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  // Nodes of a level: lists of level 0 pair up, an odd last one is passed on
  function automatic int nodes_at(input int level);
    return (PAR + (1 << level) - 1) >> level;
  endfunction

  function automatic int node_base(input int level);
    int base;
    base = 0;
    for (int lv = 0; lv < level; lv++) begin
      base += nodes_at(lv);
    end
    return base;
  endfunction

  // Input lists covered by one node, which zero-forcing concatenates
  function automatic int heads_at(input int level, input int node);
    int first;
    first = node << level;
    return ((PAR - first) < (1 << level)) ? (PAR - first) : (1 << level);
  endfunction

  localparam int NODES = node_base(LEVELS + 1);
  localparam int ROOT = NODES - 1;

  typedef struct packed {
    logic           valid;
    logic           two_slot;
    logic           second;
    logic           zf;
    logic [K_W-1:0] k;
  } ksel_meta_t;

  typedef logic [K_MAX-1:0][KEY_W-1:0] list_key_t;
  typedef logic [K_MAX-1:0][LOCAL_W-1:0] list_src_t;

  ksel_meta_t [ LEVELS:0] tree_meta;
  list_key_t  [NODES-1:0] node_key;
  list_src_t  [NODES-1:0] node_src;

  // ---------------------------------------------------------------------------
  // Input lists
  // ---------------------------------------------------------------------------
  assign tree_meta[0] = '{
          valid: in_valid,
          two_slot: in_two_slot,
          second: in_second,
          zf: in_zf,
          k: in_k
      };

  for (genvar list = 0; list < PAR; list++) begin : g_leaf
    assign node_key[list] = in_key[list];
    for (genvar rank = 0; rank < K_MAX; rank++) begin : g_rank
      assign node_src[list][rank] = {SRC_PAR_W'(list), SRC_RANK_W'(rank)};
    end
  end

  // ---------------------------------------------------------------------------
  // Merge levels, one register stage each
  // ---------------------------------------------------------------------------
  for (genvar lv = 0; lv < LEVELS; lv++) begin : g_level
    localparam int BASE_IN = node_base(lv);
    localparam int BASE_OUT = node_base(lv + 1);
    localparam int NODES_IN = nodes_at(lv);
    localparam int NODES_OUT = nodes_at(lv + 1);
    localparam bit MASK_K = (lv == LEVELS - 1) && (SLOTS_MAX == 1);

    ksel_meta_t meta_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta_q <= '0;
      end else begin
        meta_q <= tree_meta[lv];
      end
    end

    assign tree_meta[lv+1] = meta_q;

    for (genvar node = 0; node < NODES_OUT; node++) begin : g_node
      list_key_t merge_key;
      list_src_t merge_src;
      list_key_t next_key;
      list_key_t key_q;
      list_src_t src_q;

      if (2 * node + 1 < NODES_IN) begin : g_merge
        dmd_merge #(
            .LEN_A  (K_MAX),
            .LEN_B  (K_MAX),
            .LEN_OUT(K_MAX),
            .HEAD_A (heads_at(lv, 2 * node)),
            .HEAD_B (heads_at(lv, 2 * node + 1)),
            .KEY_W  (KEY_W),
            .SRC_W  (LOCAL_W)
        ) u_merge (
            .concat (tree_meta[lv].zf),
            .a_key  (node_key[BASE_IN+2*node]),
            .a_src  (node_src[BASE_IN+2*node]),
            .b_key  (node_key[BASE_IN+2*node+1]),
            .b_src  (node_src[BASE_IN+2*node+1]),
            .out_key(merge_key),
            .out_src(merge_src)
        );
      end else begin : g_pass
        assign merge_key = node_key[BASE_IN+2*node];
        assign merge_src = node_src[BASE_IN+2*node];
      end

      // Survivors at or beyond K leave invalid when no fold follows
      always_comb begin
        next_key = merge_key;
        if (MASK_K && !tree_meta[lv].zf) begin
          for (int n = 0; n < K_MAX; n++) begin
            if (K_W'(n) >= tree_meta[lv].k) begin
              next_key[n] = KEY_NONE;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (tree_meta[lv].valid) begin
          key_q <= next_key;
          src_q <= merge_src;
        end
      end

      assign node_key[BASE_OUT+node] = key_q;
      assign node_src[BASE_OUT+node] = src_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  if (SLOTS_MAX == 1) begin : g_one_slot

    assign out_valid = tree_meta[LEVELS].valid;
    assign out_two_slot = tree_meta[LEVELS].two_slot;
    assign out_second = tree_meta[LEVELS].second;

    for (genvar n = 0; n < PAR; n++) begin : g_out
      assign out_key[n] = node_key[ROOT][n];
      assign out_src[n] = {tree_meta[LEVELS].second, node_src[ROOT][n]};
    end

  end else begin : g_two_slot

    typedef logic [K_MAX-1:0][SRC_W-1:0] list_full_src_t;
    typedef logic [PAR-1:0][KEY_W-1:0] slot_key_t;
    typedef logic [PAR-1:0][SRC_W-1:0] slot_src_t;

    ksel_meta_t     wait_meta_q;
    list_key_t      wait_key_q;
    list_src_t      wait_src_q;
    list_full_src_t first_src;
    list_full_src_t second_src;
    list_key_t      fold_key;
    list_full_src_t fold_src;
    logic           fold_en;
    slot_key_t      hold_key;
    slot_src_t      hold_src;
    slot_key_t      hold_key_q;
    slot_src_t      hold_src_q;
    slot_key_t      slot_key;
    slot_src_t      slot_src;
    logic           out_valid_q;
    logic           out_two_slot_q;
    logic           out_second_q;
    slot_key_t      out_key_q;
    slot_src_t      out_src_q;

    // -------------------------------------------------------------------------
    // Wait for the second slot
    // -------------------------------------------------------------------------
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_meta_q <= '0;
      end else begin
        wait_meta_q <= tree_meta[LEVELS];
      end
    end

    always_ff @(posedge clk) begin
      if (tree_meta[LEVELS].valid) begin
        wait_key_q <= node_key[ROOT];
        wait_src_q <= node_src[ROOT];
      end
    end

    // -------------------------------------------------------------------------
    // Fold the two slot results
    // -------------------------------------------------------------------------
    for (genvar n = 0; n < K_MAX; n++) begin : g_slot_src
      assign first_src[n]  = {1'b0, wait_src_q[n]};
      assign second_src[n] = {1'b1, node_src[ROOT][n]};
    end

    dmd_merge #(
        .LEN_A  (K_MAX),
        .LEN_B  (K_MAX),
        .LEN_OUT(K_MAX),
        .HEAD_A (1),
        .HEAD_B (1),
        .KEY_W  (KEY_W),
        .SRC_W  (SRC_W)
    ) u_fold (
        .concat (1'b0),
        .a_key  (wait_key_q),
        .a_src  (first_src),
        .b_key  (node_key[ROOT]),
        .b_src  (second_src),
        .out_key(fold_key),
        .out_src(fold_src)
    );

    assign fold_en = wait_meta_q.valid && wait_meta_q.two_slot && !wait_meta_q.second
        && !wait_meta_q.zf;

    // Survivors 8 to 15 wait one cycle for the second output slot
    always_comb begin
      for (int n = 0; n < PAR; n++) begin
        hold_key[n] = KEY_NONE;
        hold_src[n] = '0;
        if (PAR + n < K_MAX) begin
          hold_src[n] = fold_src[PAR+n];
          if (K_W'(PAR + n) < wait_meta_q.k) begin
            hold_key[n] = fold_key[PAR+n];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (fold_en) begin
        hold_key_q <= hold_key;
        hold_src_q <= hold_src;
      end
    end

    // -------------------------------------------------------------------------
    // Output slot
    // -------------------------------------------------------------------------
    always_comb begin
      for (int n = 0; n < PAR; n++) begin
        slot_key[n] = wait_key_q[n];
        slot_src[n] = {wait_meta_q.second, wait_src_q[n]};
        if (!wait_meta_q.zf && wait_meta_q.two_slot) begin
          if (wait_meta_q.second) begin
            slot_key[n] = hold_key_q[n];
            slot_src[n] = hold_src_q[n];
          end else begin
            slot_key[n] = fold_key[n];
            slot_src[n] = fold_src[n];
          end
        end
        if (!wait_meta_q.zf && !wait_meta_q.second && K_W'(n) >= wait_meta_q.k) begin
          slot_key[n] = KEY_NONE;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q    <= 1'b0;
        out_two_slot_q <= 1'b0;
        out_second_q   <= 1'b0;
      end else begin
        out_valid_q    <= wait_meta_q.valid;
        out_two_slot_q <= wait_meta_q.two_slot;
        out_second_q   <= wait_meta_q.second;
      end
    end

    always_ff @(posedge clk) begin
      if (wait_meta_q.valid) begin
        out_key_q <= slot_key;
        out_src_q <= slot_src;
      end
    end

    assign out_valid = out_valid_q;
    assign out_two_slot = out_two_slot_q;
    assign out_second = out_second_q;
    assign out_key = out_key_q;
    assign out_src = out_src_q;

  end

endmodule
