rtl/dmd_pkg.sv
rtl/dmd_merge.sv
rtl/dmd_ksel.sv
rtl/dmd_sqr.sv
rtl/dmd_candgen.sv
rtl/dmd_kenum.sv
rtl/dmd_zfl.sv
rtl/dmd_ked.sv
rtl/dmd_stage.sv
dv/chk/dmd_ksel_chk.sv
dv/chk/dmd_stage_chk.sv
dv/unit/stage/tb_stage.sv
