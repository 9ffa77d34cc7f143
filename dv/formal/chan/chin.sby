# ==============================================================================
# chin.sby : commit condition, tone rate and store bound of the channel input
# ==============================================================================

[tasks]
bmc
prove
prove_full
prove_one

[options]
bmc: mode bmc
bmc: depth 24
~bmc: mode prove
~bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prove: read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prove_full: read_slang -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prove_one: read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=2 -DDMD_TONES=64 -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prep -top chin_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_chin.sv
dv/formal/chan/chin_formal.sv
