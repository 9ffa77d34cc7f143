# ==============================================================================
# ksel.sby : proof that the selection network keeps the K smallest
# ==============================================================================

[tasks]
k4 network prove
k3 network prove
k4_cover k4 network cover
k3_cover k3 network cover
k10_cover k10 network cover
merge8 merge
merge10 merge
merge16 merge

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
# Traces are written from the witness, which is far faster at K_MAX 10
cover: vcd_sim on
merge: mode bmc
merge: depth 1

[engines]
smtbmc bitwuzla

[script]
k4: read_slang -DDMD_K_MAX=4 -DDMD_NSS_MAX=2 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_merge.sv dmd_ksel.sv dmd_ksel_chk.sv ksel_formal.sv --top ksel_formal
k3: read_slang -DDMD_K_MAX=3 -DDMD_NSS_MAX=2 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_merge.sv dmd_ksel.sv dmd_ksel_chk.sv ksel_formal.sv --top ksel_formal
# The whole network with two-slot vectors, for reachability of the fold only.
# A cover task drops assertions, so the checkers are left out.
k10: read_slang -DDMD_K_MAX=10 -DDMD_NSS_MAX=2 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_merge.sv dmd_ksel.sv ksel_formal.sv --top ksel_formal
merge8: read_slang dmd_merge.sv merge_formal.sv --top merge_formal
# The cell reads keys only through compares, so five bits give two lists of
# up to 16 entries every order they can have
merge10: read_slang -G LEN=10 -G KEY_W=5 dmd_merge.sv merge_formal.sv --top merge_formal
merge16: read_slang -G LEN=16 -G KEY_W=5 dmd_merge.sv merge_formal.sv --top merge_formal
network: prep -top ksel_formal
merge: prep -top merge_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_merge.sv
rtl/dmd_ksel.sv
dv/chk/dmd_ksel_chk.sv
dv/formal/ksel/ksel_formal.sv
dv/formal/ksel/merge_formal.sv
