// =============================================================================
// dmd_qrd_pkg.sv : QR unit working formats and types
// =============================================================================

package dmd_qrd_pkg;

  import dmd_pkg::*;

  // ---------------------------------------------------------------------------
  // Working formats
  // ---------------------------------------------------------------------------
  localparam int RW_W = 29;
  localparam int RW_F = 10;
  localparam int ZW_W = 21;
  localparam int ZW_F = 18;
  // A full-scale sample gives 2^31 per antenna
  localparam int NORM_W = 2 * H_W + $clog2(NRX_MAX);
  localparam int SIGMA_F = 4;

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  localparam int CORDIC_STEPS = 16;
  localparam int CORDIC_SKIP_W = CORDIC_STEPS + 1;
  localparam int CORDIC_LAT = CORDIC_STEPS + 2;
  localparam int KINV_W = 24;
  localparam logic [KINV_W-1:0] KINV = 24'd10188014;

  // KINV as three signed parts of three signed digits each, so no partial
  // product adds more than three shifted words
  localparam int KINV_PARTS = 3;
  localparam int KINV_PART_W = 9;
  localparam int KINV_SHIFT_W = 5;
  localparam logic [KINV_PARTS-1:0][KINV_PART_W-1:0] KINV_PART = {9'd39, -9'sd35, 9'd238};
  localparam logic [KINV_PARTS-1:0][KINV_SHIFT_W-1:0] KINV_SHIFT = {5'd18, 5'd10, 5'd0};

  // ---------------------------------------------------------------------------
  // Level scaling
  // ---------------------------------------------------------------------------
  localparam int D_W = 17;
  localparam int D_PARTS = 6;
  localparam int D_PART_W = 3;
  localparam int D_F = 16;
  localparam logic [D_W-1:0] D_INACTIVE = D_W'(1 << D_F);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  localparam int FRAME = 4;
  // Flops that one strobe copy may enable
  localparam int STROBE_LOAD = 512;
  localparam int FRONT_LAT = 8;
  localparam int STEP_LAT = CORDIC_LAT + 1;
  // Input register, both steps and the trailing words
  localparam int PE_LAT = 2 * STEP_LAT + 2;
  localparam int ROW_LAST = NRX_MAX - 1;
  localparam int ROW_W = (NRX_MAX > 4) ? 3 : 2;
  localparam int POS_W = 2;

  // Elements per state row, each taking up to four consecutive rows
  localparam int ELEM_ROWS = 4;
  localparam int ELEM_ROW_W = $clog2(ELEM_ROWS);
  localparam int NELEM = (NRX_MAX + ELEM_ROWS - 1) / ELEM_ROWS;
  // Step from column e - 1 to e, over two registers for the state row
  localparam int ELEM_SHIFT = ELEM_ROWS * STEP_LAT + 2;

  // Frame phase of a tone's row 0 at the array input
  localparam int PHASE_T0 = FRONT_LAT % FRAME;

  // Cycle in which row r enters the array, counted from row 0
  function automatic int row_arrival(input int r);
    return (r / ELEM_ROWS) * ELEM_SHIFT + (r % ELEM_ROWS) * STEP_LAT;
  endfunction

  // Z columns that element column e can hold nonzero
  function automatic int elem_zcols(input int e);
    return (ELEM_ROWS * (e + 1) < NRX_MAX) ? ELEM_ROWS * (e + 1) : NRX_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [RW_W-1:0] im;
    logic signed [RW_W-1:0] re;
  } rcpx_t;

  typedef struct packed {
    logic signed [ZW_W-1:0] im;
    logic signed [ZW_W-1:0] re;
  } zcpx_t;

  typedef rcpx_t [NSS_MAX-1:0] rrow_t;
  typedef zcpx_t [NRX_MAX-1:0] zrow_t;
  typedef qh_t [NRX_MAX-1:0] qrow_t;
  typedef cpx16_t [NSS_MAX-1:0] hrow_t;
  typedef hrow_t [NRX_MAX-1:0] hrows_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic             live;
  } qrd_meta_t;

  typedef struct packed {
    logic [CTX_W-1:0]              ctx;
    logic [ADDR_W-1:0]             addr;
    logic                          last;
    logic [NSS_W-1:0]              nss;
    logic [NSS_MAX-1:0][POS_W-1:0] perm;
    logic [NSS_MAX-1:0][MOD_W-1:0] mods;
  } qrd_tag_t;

endpackage
