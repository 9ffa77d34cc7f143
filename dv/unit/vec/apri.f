rtl/dmd_pkg.sv
rtl/dmd_apri.sv
dv/unit/vec/tb_apri.sv
