# unbounded (pdr)
[tasks]
prove

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top prs_cfar --blackboxed-module prs_cfar_map --blackboxed-module prs_cfar_fold --blackboxed-module prs_cfar_store --blackboxed-module prs_cfar_eval --blackboxed-module prs_cfar_band --blackboxed-module prs_cfar_fifo --blackboxed-module prs_ecc_merge prs_pkg.sv prs_cfar_pkg.sv prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv prs_ecc_merge.sv prs_cfar_map.sv prs_cfar_fold.sv prs_cfar_store.sv prs_cfar_select.sv prs_cfar_eval.sv prs_cfar_band.sv prs_cfar_fifo.sv prs_cfar_slice.sv prs_cfar.sv prs_cfar_policy_fv.sv
cutpoint -blackbox
prep -top prs_cfar

[files]
../../rtl/prs_pkg.sv
../../rtl/prim/prs_ecc_merge.sv
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_64x64.sv
../models/fakeregfile_32x46.sv
../../rtl/units/cfar/prs_cfar_pkg.sv
../../rtl/units/cfar/prs_cfar_map.sv
../../rtl/units/cfar/prs_cfar_fold.sv
../../rtl/units/cfar/prs_cfar_store.sv
../../rtl/units/cfar/prs_cfar_select.sv
../../rtl/units/cfar/prs_cfar_eval.sv
../../rtl/units/cfar/prs_cfar_band.sv
../../rtl/units/cfar/prs_cfar_fifo.sv
../../rtl/units/cfar/prs_cfar_slice.sv
../../rtl/units/cfar/prs_cfar.sv
prs_cfar_policy_fv.sv
