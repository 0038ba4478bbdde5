# bounded at 16 cycles from reset, enough for three frames through the four-entry fifo and its
# two-frame queue, and a wrap of its pointers
[tasks]
bmc

[options]
mode bmc
depth 16
timeout 480

[engines]
abc bmc3

[script]
read_slang --top prs_cfar_fifo_place_fv prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv prs_cfar_fifo.sv prs_cfar_fifo_place_fv.sv
prep -top prs_cfar_fifo_place_fv

[files]
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../../rtl/units/cfar/prs_cfar_fifo.sv
prs_cfar_fifo_place_fv.sv
