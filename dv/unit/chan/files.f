rtl/dmd_pkg.sv
rtl/dmd_rst_sync.sv
rtl/dmd_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/dmd_regs_n0.sv
rtl/dmd_regs_gain.sv
rtl/dmd_regs_ctx.sv
rtl/dmd_regs_adapt.sv
rtl/dmd_regs.sv
rtl/dmd_chin.sv
rtl/dmd_chst.sv
dv/chk/dmd_chk_pkg.sv
dv/chk/dmd_regs_chk.sv
dv/chk/dmd_chin_chk.sv
dv/chk/dmd_chst_chk.sv
dv/chk/dmd_chfail_ref.sv
dv/chk/dmd_chfail_chk.sv
dv/chk/dmd_ram_1r1w_chk.sv
dv/unit/chan/tb_chan_qrd.sv
dv/unit/chan/tb_chan.sv
