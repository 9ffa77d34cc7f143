rtl/dmd_pkg.sv
rtl/dmd_apri.sv
dv/chk/dmd_apri_chk.sv
dv/unit/vec/tb_apri.sv
