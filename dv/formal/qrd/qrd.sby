# ==============================================================================
# qrd.sby : tone bin, K and M of the QR output stage
# ==============================================================================

[tasks]
prove_reduced reduced prove
prove_default full prove
cover_reduced reduced cover
cover_default full cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
reduced: read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DDMD_LLR_W=8 -DDMD_NRX_MAX=8 -DFORMAL dmd_pkg.sv dmd_qrd_pkg.sv dmd_qrd_out.sv dmd_qrd_out_chk.sv qrd_out_formal.sv --top qrd_out_formal
full: read_slang -DFORMAL dmd_pkg.sv dmd_qrd_pkg.sv dmd_qrd_out.sv dmd_qrd_out_chk.sv qrd_out_formal.sv --top qrd_out_formal
prep -top qrd_out_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_qrd_pkg.sv
rtl/dmd_qrd_out.sv
dv/chk/dmd_qrd_out_chk.sv
dv/formal/qrd/qrd_out_formal.sv
