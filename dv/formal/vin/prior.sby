# ==============================================================================
# prior.sby : prior FIFO, pairing, refused mark and late list
# ==============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=16 -DDMD_TONES=64 -DFORMAL dmd_pkg.sv dmd_vin_prior.sv dmd_vin_slot.sv dmd_vin.sv dmd_vin_prior_ref.sv prior_formal.sv --top prior_formal
prep -top prior_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_vin_prior.sv
rtl/dmd_vin_slot.sv
rtl/dmd_vin.sv
dv/chk/dmd_vin_prior_ref.sv
dv/formal/vin/prior_formal.sv
