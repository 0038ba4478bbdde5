# bounded at 9 cycles from reset with a 16-beat write buffer, so at most eight of the 16 write ids
# are taken
[tasks]
bmc

[options]
mode bmc
depth 9
timeout 180

[engines]
abc bmc3

[script]
read_slang --top prs_axi_wr -G WBUF_DEPTH=16 --blackboxed-module prs_ram_1r1w prs_pkg.sv prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv prs_axi_fifo.sv prs_axi_arb.sv prs_axi_wr.sv prs_axi_ids_fv.sv prs_axi_wr_fv_bind.sv
cutpoint -blackbox
prep -top prs_axi_wr

[files]
../../rtl/prs_pkg.sv
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_64x64.sv
../models/fakeregfile_32x46.sv
../../rtl/units/axi/prs_axi_fifo.sv
../../rtl/units/axi/prs_axi_arb.sv
../../rtl/units/axi/prs_axi_wr.sv
prs_axi_ids_fv.sv
prs_axi_wr_fv_bind.sv
