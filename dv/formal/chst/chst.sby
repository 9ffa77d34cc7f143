# ==============================================================================
# chst.sby : context states, priorities and the failed generation
# ==============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=2 -DDMD_TONES=64 -DFORMAL dmd_pkg.sv dmd_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dmd_chst.sv chst_formal.sv --top chst_formal
prep -top chst_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_ram_1r1w.sv
rtl/dmd_chst.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
dv/formal/chst/chst_formal.sv
