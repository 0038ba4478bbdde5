# The prove task is unbounded (k-induction) on an eight-entry fifo with a queue of four frames and
# ECC faults injected at will. The cover task reaches the cases named in the harness.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -Werror=port-width-trunc --top prs_cfar_fifo -G DEPTH=8 -G WIDTH=3 -G TAG_W=2 -G MARKER_W=2 -G FRAMES=4 prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv prs_cfar_fifo.sv prs_cfar_fifo_frame_fv.sv
prep -top prs_cfar_fifo
check -assert

[files]
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../../rtl/units/cfar/prs_cfar_fifo.sv
prs_cfar_fifo_frame_fv.sv
