// =============================================================================
// tb_ksel.sv : selection network unit testbench
// =============================================================================

module tb_ksel;
  import dmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Test size
  // ---------------------------------------------------------------------------
  localparam int SLOTS = 6000;
  localparam int ORDER_W = KEY_W + SRC_W;
  localparam logic [KEY_W-1:0] KEY_NONE = '1;
  localparam logic [PED_W-1:0] PED_TOP = PED_MAX;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [SRC_W-1:0] src_t;
  typedef logic [K_MAX-1:0][KEY_W-1:0] list_t;

  typedef enum int {
    LIST_RANDOM,
    LIST_TIES,
    LIST_SATURATED,
    LIST_INVALID,
    LIST_EQUAL,
    LIST_MIXED
  } list_kind_e;

  // ---------------------------------------------------------------------------
  // Stimulus, one entry per slot
  // ---------------------------------------------------------------------------
  logic                                  stim_valid   [SLOTS];
  logic                                  stim_two_slot[SLOTS];
  logic                                  stim_second  [SLOTS];
  logic                                  stim_zf      [SLOTS];
  logic  [K_W-1:0]                       stim_k       [SLOTS];
  list_t                                 stim_key     [SLOTS] [PAR];
  int                                    fill;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                  clk;
  logic                                  rst_n;
  logic                                  in_valid;
  logic                                  in_two_slot;
  logic                                  in_second;
  logic                                  in_zf;
  logic  [K_W-1:0]                       in_k;
  logic  [PAR-1:0][K_MAX-1:0][KEY_W-1:0] in_key;
  logic                                  out_valid;
  logic                                  out_two_slot;
  logic                                  out_second;
  logic  [PAR-1:0][KEY_W-1:0]            out_key;
  logic  [PAR-1:0][SRC_W-1:0]            out_src;

  dmd_ksel u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_two_slot (in_two_slot),
      .in_second   (in_second),
      .in_zf       (in_zf),
      .in_k        (in_k),
      .in_key      (in_key),
      .out_valid   (out_valid),
      .out_two_slot(out_two_slot),
      .out_second  (out_second),
      .out_key     (out_key),
      .out_src     (out_src)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // List generation
  // ---------------------------------------------------------------------------
  function automatic logic [PED_W-1:0] rand_ped(input int kind, input logic [PED_W-1:0] base);
    case (kind)
      LIST_TIES: return base + PED_W'($urandom_range(0, 3));
      LIST_SATURATED: return ($urandom_range(0, 2) == 0) ? PED_W'($urandom) : PED_TOP;
      LIST_EQUAL: return base;
      LIST_MIXED:
      return ($urandom_range(0, 1) == 0) ? PED_TOP : PED_TOP - PED_W'($urandom_range(0, 2));
      default: return PED_W'($urandom);
    endcase
  endfunction

  // Keys are sorted ascending, invalid entries last as the key orders them
  function automatic list_t make_list(input int kind, input logic [PED_W-1:0] base);
    list_t list;
    key_t  swap;
    int    valid_count;

    valid_count = (kind == LIST_INVALID) ? 0 : $urandom_range(0, K_MAX);
    if ($urandom_range(0, 2) == 0 && kind != LIST_INVALID) begin
      valid_count = K_MAX;
    end
    for (int r = 0; r < K_MAX; r++) begin
      list[r] = {(r >= valid_count), rand_ped(kind, base)};
      if (r >= valid_count && $urandom_range(0, 1) == 0) begin
        list[r] = KEY_NONE;
      end
    end
    for (int a = 0; a < K_MAX; a++) begin
      for (int b = 0; b + 1 < K_MAX - a; b++) begin
        if (list[b] > list[b+1]) begin
          swap = list[b];
          list[b] = list[b+1];
          list[b+1] = swap;
        end
      end
    end
    return list;
  endfunction

  // One slot of a vector, each list of its own or the vector's kind
  task automatic put_slot(input int kind, input logic two_slot, input logic second, input logic zf,
                          input int k, input logic [PED_W-1:0] base);
    int list_kind;
    if (fill >= SLOTS) return;
    stim_valid[fill] = 1'b1;
    stim_two_slot[fill] = two_slot;
    stim_second[fill] = second;
    stim_zf[fill] = zf;
    stim_k[fill] = K_W'(k);
    for (int l = 0; l < PAR; l++) begin
      list_kind = (kind < 0) ? $urandom_range(LIST_RANDOM, LIST_MIXED) : kind;
      stim_key[fill][l] = make_list(list_kind, base);
    end
    fill++;
  endtask

  task automatic put_vector(input int kind, input logic zf, input int k);
    logic [PED_W-1:0] base;
    base = ($urandom_range(0, 1) == 0) ? PED_W'($urandom_range(0, 40)) : PED_W'($urandom);
    if (k > PAR) begin
      if (fill + 1 >= SLOTS) return;
      put_slot(kind, 1'b1, 1'b0, zf, k, base);
      put_slot(kind, 1'b1, 1'b1, zf, k, base);
    end else begin
      put_slot(kind, 1'b0, 1'b0, zf, k, base);
    end
  endtask

  task automatic put_bubble();
    if (fill >= SLOTS) return;
    stim_valid[fill] = 1'b0;
    stim_two_slot[fill] = 1'($urandom);
    stim_second[fill] = 1'($urandom);
    stim_zf[fill] = 1'($urandom);
    stim_k[fill] = K_W'($urandom);
    for (int l = 0; l < PAR; l++) begin
      for (int r = 0; r < K_MAX; r++) begin
        stim_key[fill][l][r] = KEY_W'($urandom);
      end
    end
    fill++;
  endtask

  task automatic build_stimulus();
    int k;
    fill = 0;

    // Directed: every K with every list kind, then zero-forcing
    for (int kind = LIST_RANDOM; kind <= LIST_MIXED; kind++) begin
      for (int kk = 1; kk <= K_MAX; kk++) begin
        put_vector(kind, 1'b0, kk);
        put_vector(kind, 1'b0, kk);
      end
    end
    for (int kk = 1; kk <= K_MAX; kk++) begin
      put_vector(-1, 1'b1, kk);
    end

    // Random mixes, back to back with sparse bubbles
    while (fill < SLOTS) begin
      if ($urandom_range(0, 9) == 0) begin
        put_bubble();
      end else begin
        k = $urandom_range(1, K_MAX);
        put_vector(($urandom_range(0, 1) == 0) ? -1 : $urandom_range(LIST_RANDOM, LIST_MIXED),
                   ($urandom_range(0, 7) == 0), k);
      end
      if (fill == SLOTS - 1) begin
        put_bubble();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference: plain sort of every candidate by key and source
  // ---------------------------------------------------------------------------
  function automatic void reference(input int slot, output key_t exp_key[PAR],
                                    output src_t exp_src[PAR], output bit exp_src_on[PAR]);
    logic [ORDER_W-1:0] order [$];
    logic [ORDER_W-1:0] item;
    int                 first;
    int                 base;
    int                 slots;

    for (int n = 0; n < PAR; n++) begin
      exp_key[n] = KEY_NONE;
      exp_src[n] = '0;
      exp_src_on[n] = 1'b0;
    end

    if (stim_zf[slot]) begin
      for (int n = 0; n < PAR; n++) begin
        exp_key[n] = stim_key[slot][n][0];
        exp_src[n] = {stim_second[slot], SRC_PAR_W'(n), SRC_RANK_W'(0)};
        exp_src_on[n] = 1'b1;
      end
      return;
    end

    first = (stim_two_slot[slot] && stim_second[slot]) ? slot - 1 : slot;
    base  = (stim_two_slot[slot] && stim_second[slot]) ? PAR : 0;
    slots = stim_two_slot[slot] ? 2 : 1;
    for (int s = 0; s < slots; s++) begin
      for (int l = 0; l < PAR; l++) begin
        for (int r = 0; r < K_MAX; r++) begin
          item = {stim_key[first+s][l][r], 1'(s), SRC_PAR_W'(l), SRC_RANK_W'(r)};
          order.push_back(item);
        end
      end
    end
    order.sort();

    for (int n = 0; n < PAR; n++) begin
      if (base + n < int'(stim_k[slot])) begin
        exp_key[n] = order[base+n][ORDER_W-1:SRC_W];
        exp_src[n] = order[base+n][SRC_W-1:0];
        exp_src_on[n] = 1'b1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Run and compare
  // ---------------------------------------------------------------------------
  int errors;
  int checked_one;
  int checked_two;
  int checked_zf;
  int checked_tie;

  task automatic drive(input int slot);
    if (slot < SLOTS) begin
      in_valid = stim_valid[slot];
      in_two_slot = stim_two_slot[slot];
      in_second = stim_second[slot];
      in_zf = stim_zf[slot];
      in_k = stim_k[slot];
      for (int l = 0; l < PAR; l++) begin
        in_key[l] = stim_key[slot][l];
      end
    end else begin
      in_valid = 1'b0;
      in_two_slot = 1'b0;
      in_second = 1'b0;
      in_zf = 1'b0;
      in_k = '0;
      in_key = '0;
    end
  endtask

  task automatic check(input int slot);
    key_t exp_key   [PAR];
    src_t exp_src   [PAR];
    bit   exp_src_on[PAR];
    bit   bad;

    if (slot < 0 || slot >= SLOTS) begin
      if (out_valid !== 1'b0) begin
        errors++;
        $display("slot %0d: out_valid %b outside the stimulus", slot, out_valid);
      end
      return;
    end
    if (out_valid !== stim_valid[slot]) begin
      errors++;
      $display("slot %0d: out_valid %b, expected %b", slot, out_valid, stim_valid[slot]);
      return;
    end
    if (!stim_valid[slot]) return;

    reference(slot, exp_key, exp_src, exp_src_on);
    bad = (out_two_slot !== stim_two_slot[slot]) || (out_second !== stim_second[slot]);
    for (int n = 0; n < PAR; n++) begin
      if (out_key[n] !== exp_key[n] || (exp_src_on[n] && out_src[n] !== exp_src[n])) begin
        bad = 1'b1;
      end
      if (n > 0 && exp_src_on[n] && exp_key[n] == exp_key[n-1] && !stim_zf[slot]) begin
        checked_tie++;
      end
    end
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display("slot %0d: two_slot %b second %b zf %b k %0d", slot, stim_two_slot[slot],
                 stim_second[slot], stim_zf[slot], stim_k[slot]);
        for (int n = 0; n < PAR; n++) begin
          $display("  survivor %0d: key %h src %h, expected key %h src %h%s", n, out_key[n],
                   out_src[n], exp_key[n], exp_src[n], exp_src_on[n] ? "" : " (any)");
        end
      end
    end
    if (stim_zf[slot]) checked_zf++;
    else if (stim_two_slot[slot]) checked_two++;
    else checked_one++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_stimulus();

    errors = 0;
    checked_one = 0;
    checked_two = 0;
    checked_zf = 0;
    checked_tie = 0;

    rst_n = 1'b0;
    drive(SLOTS);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < SLOTS + LAT_SEL + 2; cycle++) begin
      drive(cycle);
      check(cycle - LAT_SEL);
      @(posedge clk);
      #1;
    end

    $display(
        "K_MAX %0d PAR %0d LAT_SEL %0d: one-slot %0d, two-slot %0d, zero-forcing %0d, ties %0d",
        K_MAX, PAR, LAT_SEL, checked_one, checked_two, checked_zf, checked_tie);
    if (checked_one == 0 || checked_zf == 0 || checked_tie == 0
        || (SLOTS_MAX > 1 && checked_two == 0)) begin
      $error("a class of vectors was never checked");
    end
    if (errors != 0) begin
      $error("%0d slots mismatched", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
