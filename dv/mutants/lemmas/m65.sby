[options]
mode prove

[engines]
abc pdr

[script]
read_slang dmd_pkg.sv dmd_regs_gain.sv m65_gain_read.sv --top dmd_regs_gain
prep -top dmd_regs_gain
async2sync

[files]
rtl/dmd_pkg.sv
rtl/dmd_regs_gain.sv
dv/mutants/lemmas/m65_gain_read.sv
