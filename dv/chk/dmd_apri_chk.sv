// =============================================================================
// dmd_apri_chk.sv : prior pair assertions
// =============================================================================

// Every property is one clocked expression, so the formal flow reads them
// unchanged.
module dmd_apri_chk
  import dmd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input slot_meta_t               vin_apri_meta,
    input entry_t                   vin_apri_entry,
    input apri_pos_t  [NSS_MAX-1:0] apri_out_pos
);

  localparam logic [PCOST_W-1:0] COST_MAX = PCOST_W'(
      (((64'd1 << (LLR_W - 1)) - 1) * ((64'd1 << GAIN_W) - 1) + (64'd1 << (GAIN_F - 1))) >> GAIN_F);

  // ---------------------------------------------------------------------------
  // Slot history, LAT_ROT cycles deep
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                          second;
    logic                          ok;
    logic [NSS_W-1:0]              nss;
    logic [NSS_MAX-1:0][MOD_W-1:0] mods;
  } slot_t;

  logic  [LAT_ROT-1:0] hist_valid_q;
  slot_t [LAT_ROT-1:0] hist_slot_q;
  slot_t               slot_in;
  slot_t               own;
  logic                own_valid;

  assign slot_in = '{
          second: vin_apri_meta.second,
          ok: vin_apri_meta.tag.status == ST_OK,
          nss: vin_apri_meta.dmode.nss,
          mods: vin_apri_entry.lat.mods
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hist_valid_q <= '0;
    else hist_valid_q <= {hist_valid_q[LAT_ROT-2:0], vin_apri_meta.valid};
  end

  always_ff @(posedge clk) hist_slot_q <= {hist_slot_q[LAT_ROT-2:0], slot_in};

  assign own_valid = hist_valid_q[LAT_ROT-1];
  assign own       = hist_slot_q[LAT_ROT-1];

  // ---------------------------------------------------------------------------
  // Pairs of the slot now leaving
  // ---------------------------------------------------------------------------
  logic [NSS_MAX-1:0] unused_zero;
  logic [NSS_MAX-1:0] cost_in_range;

  always_comb begin
    for (int p = 0; p < NSS_MAX; p++) begin
      int unsigned bits;
      logic        active;
      bits = axis_bits(own.mods[p]);
      active = own.ok && (NSS_W'(p) >= NSS_W'(NSS_MAX) - own.nss);
      unused_zero[p] = 1'b1;
      cost_in_range[p] = 1'b1;
      for (int a = 0; a < 2; a++) begin
        for (int j = 0; j < BITS_MAX; j++) begin
          if ((!active || j >= bits) && (apri_out_pos[p][a][j] != '0)) unused_zero[p] = 1'b0;
          if (apri_out_pos[p][a][j].cost > COST_MAX) cost_in_range[p] = 1'b0;
        end
      end
    end
  end

  unused_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || own.second || (&unused_zero));

  cost_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !own_valid || (&cost_in_range));

  // The second slot carries the pairs of the first
  second_slot_repeats :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(own_valid && own.second) || (apri_out_pos == $past(
      apri_out_pos
  )));

endmodule

bind dmd_apri dmd_apri_chk u_dmd_apri_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .vin_apri_meta (vin_apri_meta),
    .vin_apri_entry(vin_apri_entry),
    .apri_out_pos  (apri_out_pos)
);
