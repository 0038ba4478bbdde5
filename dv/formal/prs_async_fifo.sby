# The prove task is unbounded (pdr) on a two-entry fifo. The bmc task is bounded at 30 steps with
# both clocks free. The synchronizers are the stand-in that lets each bit take a change one edge
# late.
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
multiclock on
timeout 600

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_verilog -formal -sv prs_sync_meta.sv
read_slang --top prs_async_fifo_fv --blackboxed-module prs_sync prs_sync.sv prs_async_fifo.sv prs_async_fifo_fv.sv
prep -top prs_async_fifo_fv

[files]
../../rtl/prim/prs_sync.sv
prs_sync_meta.sv
../../rtl/prim/prs_async_fifo.sv
prs_async_fifo_fv.sv
