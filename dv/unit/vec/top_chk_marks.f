rtl/dmd_pkg.sv
dv/chk/dmd_top_chk.sv
dv/unit/vec/tb_top_chk_marks.sv
