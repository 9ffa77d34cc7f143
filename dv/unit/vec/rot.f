rtl/dmd_pkg.sv
rtl/dmd_rot.sv
dv/unit/vec/tb_rot.sv
