// =============================================================================
// ksel_formal.sv : formal harness of the selection network
// =============================================================================

module ksel_formal
  import dmd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_two_slot,
    input logic                                 in_second,
    input logic                                 in_zf,
    input logic [K_W-1:0]                       in_k,
    input logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] in_key
);

  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  typedef struct packed {
    logic           valid;
    logic           two_slot;
    logic           second;
    logic           zf;
    logic [K_W-1:0] k;
  } meta_t;

  logic                           started_q = 1'b0;
  logic                           two_slot;
  logic                           second;
  logic                           in_sorted;
  meta_t                          in_meta;
  meta_t [LAT_SEL-1:0]            meta_q;
  meta_t                          out_meta;
  logic                           out_valid;
  logic                           out_two_slot;
  logic                           out_second;
  logic  [    PAR-1:0][KEY_W-1:0] out_key;
  logic  [    PAR-1:0][SRC_W-1:0] out_src;

  // Only a build with K_MAX above 8 takes two-slot vectors
  if (SLOTS_MAX > 1) begin : g_two_slot
    assign two_slot = in_two_slot;
    assign second   = in_second;
  end else begin : g_one_slot
    assign two_slot = 1'b0;
    assign second   = 1'b0;
  end

  // The checker bound into dmd_ksel holds the properties
  dmd_ksel u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_two_slot (two_slot),
      .in_second   (second),
      .in_zf       (in_zf),
      .in_k        (in_k),
      .in_key      (in_key),
      .out_valid   (out_valid),
      .out_two_slot(out_two_slot),
      .out_second  (out_second),
      .out_key     (out_key),
      .out_src     (out_src)
  );

  // ---------------------------------------------------------------------------
  // Start from reset
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Sorted lists, K from 1 to PAR in one slot and above PAR in two
  // ---------------------------------------------------------------------------
  always_comb begin
    in_sorted = 1'b1;
    for (int list = 0; list < PAR; list++) begin
      for (int rank = 1; rank < K_MAX; rank++) begin
        if (in_key[list][rank] < in_key[list][rank-1]) begin
          in_sorted = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (in_valid) begin
      assume (in_zf || in_sorted);
      if (two_slot) begin
        assume (in_k > K_W'(PAR) && in_k <= K_W'(K_MAX));
      end else begin
        assume (in_k >= K_W'(1) && in_k <= K_W'(PAR));
        assume (!second);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot pattern: a two-slot vector fills two cycles in a row
  // ---------------------------------------------------------------------------
  assign in_meta = '{valid: in_valid, two_slot: two_slot, second: second, zf: in_zf, k: in_k};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else begin
      meta_q <= {meta_q[LAT_SEL-2:0], in_meta};
    end
  end

  always_comb begin
    if (rst_n) begin
      if (meta_q[0].valid && meta_q[0].two_slot && !meta_q[0].second) begin
        assume (in_valid && two_slot && second && in_zf == meta_q[0].zf && in_k == meta_q[0].k);
      end
      if (in_valid && two_slot && second) begin
        assume (meta_q[0].valid && meta_q[0].two_slot && !meta_q[0].second);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic                 all_valid;
  logic                 tie_lists;
  logic                 tie_slots;
  logic                 edge_first;
  logic                 edge_second;
  logic [SRC_PAR_W-1:0] list_a;
  logic [SRC_PAR_W-1:0] list_b;

  assign out_meta = meta_q[LAT_SEL-1];

  // Survivors all valid, equal keys from two lists or from both slots, and
  // the last survivor of a slot followed by an invalid key
  always_comb begin
    all_valid   = 1'b1;
    tie_lists   = 1'b0;
    tie_slots   = 1'b0;
    edge_first  = 1'b0;
    edge_second = 1'b0;
    for (int n = 0; n < PAR; n++) begin
      if (out_key[n] == KEY_NONE) begin
        all_valid = 1'b0;
      end
    end
    for (int n = 1; n < PAR; n++) begin
      list_a = out_src[n-1][SRC_RANK_W+:SRC_PAR_W];
      list_b = out_src[n][SRC_RANK_W+:SRC_PAR_W];
      if (out_key[n] == out_key[n-1] && out_key[n] != KEY_NONE) begin
        if (list_a != list_b) begin
          tie_lists = 1'b1;
        end
        if (out_src[n][SRC_W-1] != out_src[n-1][SRC_W-1]) begin
          tie_slots = 1'b1;
        end
      end
      if (out_key[n-1] != KEY_NONE && out_key[n] == KEY_NONE) begin
        if (out_meta.k == K_W'(n)) begin
          edge_first = 1'b1;
        end
        if (out_meta.k == K_W'(PAR + n)) begin
          edge_second = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && out_valid && !out_two_slot) begin
      if (out_meta.zf) begin
        cover (out_key[PAR-1] != out_key[0]);
      end else begin
        cover (out_meta.k == K_W'(PAR) && all_valid && tie_lists);
        cover (edge_first);
      end
    end
  end

  // The fold: a tie across the slots, the last survivor at K_MAX taken from
  // the second slot, and an invalid key after the last survivor
  if (SLOTS_MAX > 1) begin : g_fold_cover
    localparam int LAST = K_MAX - PAR - 1;

    always_comb begin
      if (rst_n && out_valid && out_two_slot && !out_meta.zf) begin
        if (!out_second) begin
          cover (all_valid && tie_slots);
        end else begin
          cover (out_meta.k == K_W'(K_MAX) && out_key[LAST] != KEY_NONE && out_src[LAST][SRC_W-1]);
          cover (edge_second);
        end
      end
    end
  end

endmodule
