rtl/dmd_pkg.sv
rtl/dmd_regs_gain.sv
dv/unit/chan/tb_regs_gain.sv
