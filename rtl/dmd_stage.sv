// =============================================================================
// dmd_stage.sv : detection stage of one stream position
// =============================================================================

module dmd_stage
  import dmd_pkg::*;
#(
    parameter int STAGE = 1
) (
    input logic clk,
    input logic rst_n,

    input slot_meta_t           stage_in_meta,
    input lattice_t             stage_in_lat,
    input surv_t      [PAR-1:0] stage_in_surv,
    input zfpen_t     [PAR-1:0] stage_in_pen,

    output slot_meta_t           stage_out_meta,
    output lattice_t             stage_out_lat,
    output surv_t      [PAR-1:0] stage_out_surv,
    output zfpen_t     [PAR-1:0] stage_out_pen
);

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  localparam int POS = NSS_MAX - STAGE;
  localparam int LAT = (STAGE == 1) ? LAT_STAGE1 : LAT_STAGE;
  localparam int LAT_RE = (STAGE == 1) ? 0 : LAT_SEL;
  localparam int T_COUPLING = LAT_ENUM + LAT_RE - 2;
  localparam int NODD = 32;
  localparam int MUL_W = RO_W + 6;

  // ---------------------------------------------------------------------------
  // Side band along the stage
  // ---------------------------------------------------------------------------
  logic                 valid_d[LAT+1];
  slot_meta_t           meta_d [LAT+1];
  lattice_t             lat_d  [LAT+1];
  zfpen_t     [PAR-1:0] pen_d  [LAT+1];

  assign valid_d[0] = stage_in_meta.valid;
  assign meta_d[0]  = stage_in_meta;
  assign lat_d[0]   = stage_in_lat;
  assign pen_d[0]   = stage_in_pen;

  for (genvar d = 1; d <= LAT; d++) begin : g_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_d[d] <= 1'b0;
      else valid_d[d] <= valid_d[d-1];
    end

    always_ff @(posedge clk) begin
      meta_d[d] <= meta_d[d-1];
      lat_d[d]  <= lat_d[d-1];
      pen_d[d]  <= pen_d[d-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Enumeration, selections and update
  // ---------------------------------------------------------------------------
  logic [PAR-1:0][1:0][5:0] zfl_count;
  logic [PAR-1:0][1:0][C_W:0] zfl_mag;
  logic [2:0] zfl_bits;
  logic [SH_W-1:0] zfl_shift;
  logic [NODD-1:0][MUL_W-1:0] zfl_mult;
  logic [PAR-1:0][1:0][PED_W-1:0] zfl_inc;
  logic [PAR-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] zfl_pen;
  surv_t [PAR-1:0] ked_surv;
  logic [PAR-1:0][1:0][BITS_MAX-1:0][PED_W-1:0] ked_pen;

  dmd_ked #(
      .STAGE(STAGE),
      .NODD (NODD),
      .MUL_W(MUL_W)
  ) u_ked (
      .clk                (clk),
      .rst_n              (rst_n),
      .ked_in_meta        (stage_in_meta),
      .ked_in_lat         (stage_in_lat),
      .ked_in_surv        (stage_in_surv),
      .ked_in_lat_coupling(lat_d[T_COUPLING]),
      .ked_zfl_count      (zfl_count),
      .ked_zfl_mag        (zfl_mag),
      .ked_zfl_bits       (zfl_bits),
      .ked_zfl_shift      (zfl_shift),
      .ked_zfl_mult       (zfl_mult),
      .ked_zfl_inc        (zfl_inc),
      .ked_in_pen         (zfl_pen),
      .ked_out_surv       (ked_surv),
      .ked_out_pen        (ked_pen)
  );

  // ---------------------------------------------------------------------------
  // Flip penalties of every parent axis
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < PAR; j++) begin : g_zfl_parent
    for (genvar axis = 0; axis < 2; axis++) begin : g_zfl_axis
      dmd_zfl #(
          .NODD (NODD),
          .MUL_W(MUL_W)
      ) u_zfl (
          .clk         (clk),
          .zfl_in_count(zfl_count[j][axis]),
          .zfl_in_mag  (zfl_mag[j][axis]),
          .zfl_in_bits (zfl_bits),
          .zfl_in_shift(zfl_shift),
          .zfl_e3_mult (zfl_mult),
          .zfl_e7_inc  (zfl_inc[j][axis]),
          .zfl_out_pen (zfl_pen[j][axis])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs; a position beyond the slot's stream count passes through
  // ---------------------------------------------------------------------------
  logic active;

  assign active = NSS_W'(STAGE) <= meta_d[LAT].dmode.nss;
  always_comb begin
    stage_out_meta       = meta_d[LAT];
    stage_out_meta.valid = valid_d[LAT];
  end

  assign stage_out_lat  = lat_d[LAT];
  assign stage_out_surv = ked_surv;

  always_comb begin
    stage_out_pen = pen_d[LAT];
    if (active) begin
      for (int n = 0; n < PAR; n++) stage_out_pen[n][POS] = ked_pen[n];
    end
  end

endmodule
