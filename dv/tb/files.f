dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/chk/dmd_chk_pkg.sv
dv/chk/dmd_apri_chk.sv
dv/chk/dmd_chin_chk.sv
dv/chk/dmd_chst_chk.sv
dv/chk/dmd_chfail_ref.sv
dv/chk/dmd_chfail_chk.sv
dv/chk/dmd_delay_chk.sv
dv/chk/dmd_ram_1r1w_chk.sv
dv/chk/dmd_ksel_chk.sv
dv/chk/dmd_llr_chk.sv
dv/chk/dmd_llr_min_chk.sv
dv/chk/dmd_out_chk.sv
dv/chk/dmd_qrd_chk.sv
dv/chk/dmd_qrd_mode_chk.sv
dv/chk/dmd_qrd_pe_chk.sv
dv/chk/dmd_qrd_delay_chk.sv
dv/chk/dmd_qrd_front_chk.sv
dv/chk/dmd_regs_chk.sv
dv/chk/dmd_stage_chk.sv
dv/chk/dmd_top_chk.sv
dv/chk/dmd_vin_chk.sv
dv/chk/dmd_vin_prior_ref.sv
dv/chk/dmd_vin_prior_chk.sv
dv/tb/dmd_tb_if.sv
dv/tb/dmd_tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/dmd_tb_deposit.sv
