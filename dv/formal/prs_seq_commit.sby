# unbounded, k-induction at depth 4
[tasks]
prove

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
read_slang --top prs_seq_commit --blackboxed-module prs_seq_crc --blackboxed-module prs_seq_check --blackboxed-module prs_seq_steer prs_pkg.sv prs_secded_enc.sv prs_secded_dec.sv prs_ram_core_flop_1r1w.sv prs_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv prs_seq_crc.sv prs_seq_check.sv prs_seq_steer.sv prs_seq_commit.sv prs_seq_commit_fv.sv
cutpoint -blackbox
prep -top prs_seq_commit

[files]
../../rtl/prs_pkg.sv
../../rtl/prim/prs_secded_enc.sv
../../rtl/prim/prs_secded_dec.sv
../../rtl/prim/prs_ram_core_flop_1r1w.sv
../../rtl/prim/prs_ram_1r1w.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_64x64.sv
../models/fakeregfile_32x46.sv
../../rtl/units/seq/prs_seq_crc.sv
../../rtl/units/seq/prs_seq_check.sv
../../rtl/units/seq/prs_seq_steer.sv
../../rtl/units/seq/prs_seq_commit.sv
prs_seq_commit_fv.sv
