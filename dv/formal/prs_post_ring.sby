# bounded at 20 cycles from reset with a four-record ring
[tasks]
bmc

[options]
mode bmc
depth 20
timeout 480

[engines]
abc bmc3

[script]
read_slang --top prs_post --blackboxed-module prs_post_cordic --blackboxed-module prs_post_div --blackboxed-module prs_post_ring prs_pkg.sv prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv prs_post_cordic.sv prs_post_div.sv prs_post_ring.sv prs_post.sv prs_post_ring_fv.sv
cutpoint -blackbox
prep -top prs_post

[files]
../../rtl/prs_pkg.sv
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_64x64.sv
../models/fakeregfile_32x46.sv
../../rtl/units/post/prs_post_cordic.sv
../../rtl/units/post/prs_post_div.sv
../../rtl/units/post/prs_post_ring.sv
../../rtl/units/post/prs_post.sv
prs_post_ring_fv.sv
