[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DDMD_LLR_W=8 dmd_pkg.sv dmd_llr_min.sv m67_tie_select.sv --top dmd_llr_min
prep -top dmd_llr_min
async2sync

[files]
rtl/dmd_pkg.sv
rtl/dmd_llr_min.sv
dv/mutants/lemmas/m67_tie_select.sv
