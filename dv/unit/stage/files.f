dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
rtl/dmd_pkg.sv
rtl/dmd_ram_1r1w.sv
rtl/dmd_delay.sv
rtl/dmd_slot_pair.sv
rtl/dmd_merge.sv
rtl/dmd_ksel.sv
rtl/dmd_sqr.sv
rtl/dmd_candgen.sv
rtl/dmd_kmult.sv
rtl/dmd_klevel.sv
rtl/dmd_zfl.sv
rtl/dmd_kenum.sv
rtl/dmd_psum.sv
rtl/dmd_kupd.sv
rtl/dmd_ked.sv
rtl/dmd_stage.sv
dv/chk/dmd_delay_chk.sv
dv/chk/dmd_ram_1r1w_chk.sv
dv/chk/dmd_ksel_chk.sv
dv/chk/dmd_stage_chk.sv
dv/unit/stage/tb_stage.sv
