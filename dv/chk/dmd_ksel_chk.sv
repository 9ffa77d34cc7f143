// =============================================================================
// dmd_ksel_chk.sv : selection network assertions
// =============================================================================

// Every property is one clocked expression, so the formal flow reads them
// unchanged.
module dmd_ksel_chk
  import dmd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_two_slot,
    input logic                                 in_second,
    input logic                                 in_zf,
    input logic [K_W-1:0]                       in_k,
    input logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] in_key,
    input logic                                 out_valid,
    input logic                                 out_two_slot,
    input logic                                 out_second,
    input logic [PAR-1:0][KEY_W-1:0]            out_key,
    input logic [PAR-1:0][SRC_W-1:0]            out_src
);

  localparam int DEPTH = LAT_SEL + 1;
  localparam int CANDS = SLOTS_MAX * PAR * K_MAX;
  localparam int COUNT_W = $clog2(CANDS + 1);
  localparam logic [KEY_W-1:0] KEY_NONE = '1;

  typedef struct packed {
    logic           valid;
    logic           two_slot;
    logic           second;
    logic           zf;
    logic [K_W-1:0] k;
  } chk_meta_t;

  typedef logic [PAR-1:0][K_MAX-1:0][KEY_W-1:0] slot_key_t;

  chk_meta_t [DEPTH-1:0] hist_meta_q;
  slot_key_t [DEPTH-1:0] hist_key_q;
  chk_meta_t             in_meta;
  chk_meta_t             own_meta;
  slot_key_t             own_key;
  slot_key_t             first_key;
  slot_key_t             second_key;
  logic                  in_sorted;
  logic                  in_k_ok;
  logic      [  PAR-1:0] sel_ok;

  // ---------------------------------------------------------------------------
  // Input history
  // ---------------------------------------------------------------------------
  assign in_meta = '{
          valid: in_valid,
          two_slot: in_two_slot,
          second: in_second,
          zf: in_zf,
          k: in_k
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_meta_q <= '0;
    end else begin
      hist_meta_q <= {hist_meta_q[DEPTH-2:0], in_meta};
    end
  end

  always_ff @(posedge clk) begin
    hist_key_q <= {hist_key_q[DEPTH-2:0], in_key};
  end

  // ---------------------------------------------------------------------------
  // Slots of the vector now leaving
  // ---------------------------------------------------------------------------
  assign own_meta = hist_meta_q[LAT_SEL-1];
  assign own_key  = hist_key_q[LAT_SEL-1];

  if (SLOTS_MAX > 1) begin : g_pair
    assign first_key  = (own_meta.two_slot && own_meta.second) ? hist_key_q[LAT_SEL] : own_key;
    assign second_key = (own_meta.two_slot && !own_meta.second) ? hist_key_q[LAT_SEL-2] : own_key;
  end else begin : g_single
    assign first_key  = own_key;
    assign second_key = own_key;
  end

  // ---------------------------------------------------------------------------
  // Input contract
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

  assign in_k_ok = (in_k != '0) && (in_two_slot ? (in_k > K_W'(PAR) && in_k <= K_W'(K_MAX))
                                                : (in_k <= K_W'(PAR)));

  // ---------------------------------------------------------------------------
  // Reference by rank count
  // ---------------------------------------------------------------------------
  // A survivor is correct when it names a candidate with its key and as many
  // candidates rank ahead of it, by key and then source, as its overall rank.
  always_comb begin
    logic [        K_W-1:0] target;
    logic                   slot;
    logic [  SRC_PAR_W-1:0] list;
    logic [ SRC_RANK_W-1:0] rank;
    logic                   found;
    logic [      KEY_W-1:0] found_key;
    logic [    COUNT_W-1:0] ahead;
    logic [KEY_W+SRC_W-1:0] order;
    logic [KEY_W+SRC_W-1:0] cand;

    sel_ok = '1;
    for (int n = 0; n < PAR; n++) begin
      target = (own_meta.two_slot && own_meta.second) ? K_W'(PAR + n) : K_W'(n);
      slot = out_src[n][SRC_W-1];
      list = out_src[n][SRC_RANK_W+:SRC_PAR_W];
      rank = out_src[n][SRC_RANK_W-1:0];
      found = 1'b0;
      found_key = '0;
      ahead = '0;
      order = {out_key[n], out_src[n]};

      for (int l = 0; l < PAR; l++) begin
        for (int r = 0; r < K_MAX; r++) begin
          if (list == SRC_PAR_W'(l) && rank == SRC_RANK_W'(r)) begin
            found = 1'b1;
            found_key = slot ? second_key[l][r] : first_key[l][r];
          end
          cand = {first_key[l][r], 1'b0, SRC_PAR_W'(l), SRC_RANK_W'(r)};
          if (cand < order) begin
            ahead = ahead + 1'b1;
          end
          if (own_meta.two_slot) begin
            cand = {second_key[l][r], 1'b1, SRC_PAR_W'(l), SRC_RANK_W'(r)};
            if (cand < order) begin
              ahead = ahead + 1'b1;
            end
          end
        end
      end

      if (own_meta.zf) begin
        sel_ok[n] = (out_key[n] == own_key[n][0])
            && (out_src[n] == {own_meta.second, SRC_PAR_W'(n), SRC_RANK_W'(0)});
      end else if (target >= own_meta.k) begin
        sel_ok[n] = (out_key[n] == KEY_NONE);
      end else begin
        sel_ok[n] = found && (found_key == out_key[n]) && (own_meta.two_slot || !slot)
            && (ahead == COUNT_W'(target));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Contract of the stage
  // ---------------------------------------------------------------------------
  in_k_range :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || in_k_ok);

  in_lists_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || in_zf || in_sorted);

  in_two_slot_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_valid || !in_two_slot || (SLOTS_MAX > 1));

  in_second_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hist_meta_q[0].valid && hist_meta_q[0].two_slot && !hist_meta_q[0].second)
      || (in_valid && in_two_slot && in_second && in_zf == hist_meta_q[0].zf
          && in_k == hist_meta_q[0].k));

  in_first_leads :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(in_valid && in_two_slot && in_second)
      || (hist_meta_q[0].valid && hist_meta_q[0].two_slot && !hist_meta_q[0].second));

  in_one_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid || in_two_slot || !in_second);

  // ---------------------------------------------------------------------------
  // Output timing and selection
  // ---------------------------------------------------------------------------
  out_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == own_meta.valid);

  out_slot_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || (out_two_slot == own_meta.two_slot && out_second == own_meta.second));

  out_k_smallest :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || (&sel_ok));

endmodule

bind dmd_ksel dmd_ksel_chk u_dmd_ksel_chk (.*);
