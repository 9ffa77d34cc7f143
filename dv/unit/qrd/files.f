rtl/dmd_pkg.sv
rtl/dmd_qrd_pkg.sv
rtl/dmd_cordic.sv
rtl/dmd_qrd_front.sv
rtl/dmd_qrd_delay.sv
rtl/dmd_qrd_pe.sv
rtl/dmd_qrd_out.sv
rtl/dmd_qrd.sv
dv/chk/dmd_chk_pkg.sv
dv/chk/dmd_qrd_chk.sv
dv/chk/dmd_qrd_mode_chk.sv
dv/chk/dmd_qrd_out_chk.sv
dv/chk/dmd_qrd_pe_chk.sv
dv/chk/dmd_qrd_delay_chk.sv
dv/chk/dmd_qrd_front_chk.sv
dv/unit/qrd/tb_qrd.sv
