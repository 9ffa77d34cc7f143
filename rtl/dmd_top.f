rtl/dmd_pkg.sv
rtl/dmd_rst_sync.sv
rtl/dmd_ram_1r1w.sv
rtl/dmd_delay.sv
rtl/dmd_slot_pair.sv
rtl/dmd_merge.sv
rtl/dmd_ksel.sv
rtl/dmd_regs_n0.sv
rtl/dmd_regs_gain.sv
rtl/dmd_regs_ctx.sv
rtl/dmd_regs_adapt.sv
rtl/dmd_regs.sv
rtl/dmd_chin.sv
rtl/dmd_qrd_pkg.sv
rtl/dmd_cordic.sv
rtl/dmd_qrd_front.sv
rtl/dmd_qrd_delay.sv
rtl/dmd_qrd_pe.sv
rtl/dmd_qrd_out.sv
rtl/dmd_qrd.sv
rtl/dmd_chst.sv
rtl/dmd_vin_prior.sv
rtl/dmd_vin.sv
rtl/dmd_rot.sv
rtl/dmd_apri.sv
rtl/dmd_sqr.sv
rtl/dmd_candgen.sv
rtl/dmd_kmult.sv
rtl/dmd_klevel.sv
rtl/dmd_zfl.sv
rtl/dmd_kenum.sv
rtl/dmd_psum.sv
rtl/dmd_kupd.sv
rtl/dmd_ked.sv
rtl/dmd_stage.sv
rtl/dmd_llr_min.sv
rtl/dmd_llr.sv
rtl/dmd_out.sv
rtl/dmd_top.sv
