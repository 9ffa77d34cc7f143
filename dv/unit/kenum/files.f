rtl/dmd_pkg.sv
rtl/dmd_sqr.sv
rtl/dmd_candgen.sv
rtl/dmd_kmult.sv
rtl/dmd_klevel.sv
rtl/dmd_zfl.sv
rtl/dmd_kenum.sv
dv/unit/kenum/tb_kenum.sv
