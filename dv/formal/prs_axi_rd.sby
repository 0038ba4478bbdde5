# bounded at 9 cycles from reset, so at most eight of the 16 read ids are taken
[tasks]
bmc

[options]
mode bmc
depth 9
timeout 180

[engines]
abc bmc3

[script]
read_slang --top prs_axi_rd prs_pkg.sv prs_axi_fifo.sv prs_axi_arb.sv prs_axi_rd.sv prs_axi_ids_fv.sv prs_axi_rd_fv_bind.sv
prep -top prs_axi_rd

[files]
../../rtl/prs_pkg.sv
../../rtl/units/axi/prs_axi_fifo.sv
../../rtl/units/axi/prs_axi_arb.sv
../../rtl/units/axi/prs_axi_rd.sv
prs_axi_ids_fv.sv
prs_axi_rd_fv_bind.sv
