# ==============================================================================
# chin.sby : commit condition, tone rate and store bound of the channel input
# ==============================================================================

[tasks]
bmc small
prove small induction
prove_full induction
prove_one induction
cover small

[options]
bmc: mode bmc
bmc: depth 24
induction: mode prove
induction: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prove_full: read_slang -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prove_one: read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=2 -DDMD_TONES=64 -DFORMAL dmd_pkg.sv dmd_chin.sv chin_formal.sv --top chin_formal
prep -top chin_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_chin.sv
dv/formal/chan/chin_formal.sv
