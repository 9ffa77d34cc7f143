# ==============================================================================
# fold.sby : proof of the two-slot fold of the selection network
# ==============================================================================

[tasks]
k10 prove
k16 prove
k10_cover k10 cover
k16_cover k16 cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
k10: read_slang -DDMD_K_MAX=10 -DDMD_NSS_MAX=2 -DDMD_TONES=128 -DFORMAL dmd_pkg.sv dmd_merge.sv dmd_ksel.sv dmd_ksel_fold_chk.sv fold_root_formal.sv fold_formal.sv --top fold_formal
k16: read_slang -DFORMAL dmd_pkg.sv dmd_merge.sv dmd_ksel.sv dmd_ksel_fold_chk.sv fold_root_formal.sv fold_formal.sv --top fold_formal
prep -top fold_formal
flatten
# Keys of five bits give two lists of up to 16 entries every order they can have
k10: tcl fold_cut.tcl 10 19 5 7
k16: tcl fold_cut.tcl 16 19 5 7

[files]
rtl/dmd_pkg.sv
rtl/dmd_merge.sv
rtl/dmd_ksel.sv
dv/chk/dmd_ksel_fold_chk.sv
dv/formal/ksel/fold_root_formal.sv
dv/formal/ksel/fold_formal.sv
dv/formal/ksel/fold_cut.tcl
