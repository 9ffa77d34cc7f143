rtl/dmd_pkg.sv
rtl/dmd_llr_min.sv
rtl/dmd_llr.sv
dv/unit/vec/tb_llr.sv
