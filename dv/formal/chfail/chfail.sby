# ==============================================================================
# chfail.sby : channel write events and failed generations against the document
# ==============================================================================

[tasks]
prove_one one prove
prove_two two prove
prove_reduced reduced prove
cover_one one cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
one: read_slang -DDMD_NSS_MAX=1 -DDMD_K_MAX=2 -DDMD_TONES=64 -DFORMAL dmd_pkg.sv dmd_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dmd_chin.sv dmd_chst.sv dmd_chfail_ref.sv chfail_formal.sv --top chfail_formal
two: read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=64 -DFORMAL dmd_pkg.sv dmd_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dmd_chin.sv dmd_chst.sv dmd_chfail_ref.sv chfail_formal.sv --top chfail_formal
reduced: read_slang -DDMD_NSS_MAX=2 -DDMD_K_MAX=4 -DDMD_TONES=128 -DDMD_LLR_W=8 -DDMD_NRX_MAX=8 -DFORMAL dmd_pkg.sv dmd_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv dmd_chin.sv dmd_chst.sv dmd_chfail_ref.sv chfail_formal.sv --top chfail_formal
prep -top chfail_formal

[files]
rtl/dmd_pkg.sv
rtl/dmd_ram_1r1w.sv
rtl/dmd_chin.sv
rtl/dmd_chst.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
dv/chk/dmd_chfail_ref.sv
dv/formal/chfail/chfail_formal.sv
