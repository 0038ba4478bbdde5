# unbounded (pdr) for the four-port read arbiter and the three-port write arbiter
[tasks]
read
write

[options]
mode prove
timeout 60

[engines]
abc pdr

[script]
read: read_slang --top prs_axi_arb -G PORTS=4 prs_axi_arb.sv prs_axi_arb_fv.sv prs_axi_arb_fv_bind.sv
write: read_slang --top prs_axi_arb -G PORTS=3 prs_axi_arb.sv prs_axi_arb_fv.sv prs_axi_arb_fv_bind.sv
prep -top prs_axi_arb

[files]
../../rtl/units/axi/prs_axi_arb.sv
prs_axi_arb_fv.sv
prs_axi_arb_fv_bind.sv
