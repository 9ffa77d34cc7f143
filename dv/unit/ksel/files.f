rtl/dmd_pkg.sv
rtl/dmd_merge.sv
rtl/dmd_ksel.sv
dv/chk/dmd_ksel_chk.sv
dv/chk/dmd_ksel_fold_chk.sv
dv/unit/ksel/tb_ksel.sv
