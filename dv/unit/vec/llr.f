rtl/dmd_pkg.sv
rtl/dmd_llr_min.sv
rtl/dmd_llr.sv
dv/chk/dmd_llr_min_chk.sv
dv/chk/dmd_llr_chk.sv
dv/unit/vec/tb_llr.sv
