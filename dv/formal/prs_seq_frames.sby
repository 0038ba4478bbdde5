# The prove task is unbounded (pdr). The bmc task is bounded at 12 cycles from reset, enough for two
# frames started and one job issued.
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
timeout 300

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang --top prs_seq_frames prs_pkg.sv prs_seq_frames.sv prs_seq_frames_fv.sv
bmc: read_slang -D PRS_FV_BOUNDED --top prs_seq_frames prs_pkg.sv prs_seq_frames.sv prs_seq_frames_fv.sv
prep -top prs_seq_frames

[files]
../../rtl/prs_pkg.sv
../../rtl/units/seq/prs_seq_frames.sv
prs_seq_frames_fv.sv
