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

    // verilator lint_off UNUSEDSIGNAL
    // Tags, LLR fields and the permutation ride beside the stage chain.
    input slot_meta_t           stage_in_meta,
    input lattice_t             stage_in_lat,
    input surv_t      [PAR-1:0] stage_in_surv,
    // verilator lint_on UNUSEDSIGNAL
    // Prior sums trail the survivors by LAT_PRIOR cycles, the pairs of this
    // position arrive with them
    input ped_t       [PAR-1:0] stage_in_prior,
    input apri_pos_t            stage_in_pair,

    output slot_meta_t           stage_out_meta,
    output lattice_t             stage_out_lat,
    output surv_t      [PAR-1:0] stage_out_surv,
    output ped_t       [PAR-1:0] stage_out_prior,
    output pen_band_t            stage_out_pen
);

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // Slot fields and lattice leave LAT_LEAD cycles ahead of the survivors
  localparam int POS = NSS_MAX - STAGE;
  localparam int LAT = ((STAGE == 1) ? LAT_STAGE1 : LAT_STAGE + LAT_LEAD) - LAT_LEAD;

  // ---------------------------------------------------------------------------
  // Slot fields along the stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   two_slot;
    logic   second;
    dmode_t dmode;
  } slot_t;

  logic  [LAT:0] valid_d;
  slot_t         slot_in;
  slot_t         slot_out;

  assign valid_d[0] = stage_in_meta.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d[LAT:1] <= '0;
    end else begin
      valid_d[LAT:1] <= valid_d[LAT-1:0];
    end
  end

  assign slot_in = '{
          two_slot: stage_in_meta.two_slot,
          second: stage_in_meta.second,
          dmode: stage_in_meta.dmode
      };

  dmd_delay #(
      .WIDTH($bits(slot_t)),
      .DEPTH(LAT)
  ) u_slot_delay (
      .clk           (clk),
      .rst_n         (rst_n),
      .delay_in_data (slot_in),
      .delay_out_data(slot_out)
  );

  always_comb begin
    stage_out_meta          = '0;
    stage_out_meta.valid    = valid_d[LAT];
    stage_out_meta.two_slot = slot_out.two_slot;
    stage_out_meta.second   = slot_out.second;
    stage_out_meta.dmode    = slot_out.dmode;
  end

  // ---------------------------------------------------------------------------
  // Lattice of the positions still to come
  // ---------------------------------------------------------------------------
  if (POS > 0) begin : g_lattice
    localparam int NROFF = POS * (POS - 1) / 2;
    localparam int NROFF_A = (NROFF > 0) ? NROFF : 1;

    typedef struct packed {
      logic [POS-1:0][MOD_W-1:0] mods;
      logic [POS-1:0][RD_W-1:0]  rdiag;
      roff_t [NROFF_A-1:0]       roff;
    } rest_t;

    rest_t rest_in;
    rest_t rest_out;

    always_comb begin
      rest_in = '0;
      for (int p = 0; p < POS; p++) begin
        rest_in.mods[p]  = stage_in_lat.mods[p];
        rest_in.rdiag[p] = stage_in_lat.rdiag[p];
      end
      for (int i = 0; i < NROFF; i++) begin
        rest_in.roff[i] = stage_in_lat.roff[i];
      end
    end

    dmd_delay #(
        .WIDTH($bits(rest_t)),
        .DEPTH(LAT)
    ) u_lattice_delay (
        .clk           (clk),
        .rst_n         (rst_n),
        .delay_in_data (rest_in),
        .delay_out_data(rest_out)
    );

    always_comb begin
      stage_out_lat = '0;
      for (int p = 0; p < POS; p++) begin
        stage_out_lat.mods[p]  = rest_out.mods[p];
        stage_out_lat.rdiag[p] = rest_out.rdiag[p];
      end
      for (int i = 0; i < NROFF; i++) begin
        stage_out_lat.roff[i] = rest_out.roff[i];
      end
    end
  end else begin : g_no_lattice
    assign stage_out_lat = '0;
  end

  // ---------------------------------------------------------------------------
  // Enumeration, selections and update
  // ---------------------------------------------------------------------------
  dmd_ked #(
      .STAGE(STAGE)
  ) u_ked (
      .clk          (clk),
      .rst_n        (rst_n),
      .ked_in_meta  (stage_in_meta),
      .ked_in_lat   (stage_in_lat),
      .ked_in_surv  (stage_in_surv),
      .ked_in_pair  (stage_in_pair),
      .ked_in_prior (stage_in_prior),
      .ked_out_surv (stage_out_surv),
      .ked_out_pen  (stage_out_pen),
      .ked_out_prior(stage_out_prior)
  );

endmodule
