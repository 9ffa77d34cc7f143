# ==============================================================================
# out.sby : order, integrity, returns and progress of the output buffer
# ==============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 45

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=4 -DDMD_TONES=64 -DDMD_LLR_W=8 -DFORMAL dmd_pkg.sv dmd_ram_1r1w.sv fakeregfile_32x46.sv dmd_out.sv out_formal.sv --top out_formal
cover: read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=4 -DDMD_TONES=64 -DDMD_LLR_W=8 -DFORMAL dmd_pkg.sv dmd_ram_1r1w.sv fakeregfile_32x46.sv dmd_out.sv out_formal.sv --top out_formal
prep -top out_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_ram_1r1w.sv
rtl/dmd_out.sv
dv/models/fakeregfile_32x46.sv
dv/formal/out/out_formal.sv
