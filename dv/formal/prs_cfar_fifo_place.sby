# unbounded (k-induction) on a four-entry fifo with a queue of two frames and no ECC faults
[tasks]
prove

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=port-width-trunc --top prs_cfar_fifo -G DEPTH=4 -G WIDTH=3 -G TAG_W=2 -G MARKER_W=2 -G FRAMES=2 prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv prs_cfar_fifo.sv prs_cfar_fifo_place_fv.sv
prep -top prs_cfar_fifo
check -assert

[files]
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../../rtl/units/cfar/prs_cfar_fifo.sv
prs_cfar_fifo_place_fv.sv
