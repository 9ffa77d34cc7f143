// =============================================================================
// dmd_apri.sv : a priori costs and hard decisions per natural bit
// =============================================================================

module dmd_apri
  import dmd_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Priors are not yet applied
    input logic clk,
    input logic rst_n,

    input slot_meta_t                    vin_apri_meta,
    input entry_t                        vin_apri_entry,
    input logic       [PRIOR_DATA_W-1:0] vin_apri_prior,
    input logic       [      GAIN_W-1:0] vin_apri_gain,
    // verilator lint_on UNUSEDSIGNAL

    output apri_pos_t [NSS_MAX-1:0] apri_out_pos
);

  assign apri_out_pos = '0;

endmodule
