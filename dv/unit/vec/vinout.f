rtl/dmd_pkg.sv
rtl/dmd_ram_1r1w.sv
dv/models/fakeregfile_128x64.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_32x46.sv
rtl/dmd_vin_prior.sv
rtl/dmd_vin_slot.sv
rtl/dmd_vin.sv
rtl/dmd_out.sv
dv/chk/dmd_vin_chk.sv
dv/chk/dmd_vin_formal_chk.sv
dv/chk/dmd_vin_prior_ref.sv
dv/chk/dmd_vin_prior_chk.sv
dv/chk/dmd_out_chk.sv
dv/chk/dmd_ram_1r1w_chk.sv
+incdir+dv/unit/vec
dv/unit/vec/tb_vinout.sv
