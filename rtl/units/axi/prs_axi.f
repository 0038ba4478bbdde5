rtl/units/axi/prs_axi_fifo.sv
rtl/units/axi/prs_axi_arb.sv
rtl/units/axi/prs_axi_inflight.sv
rtl/units/axi/prs_axi_err.sv
rtl/units/axi/prs_axi_rd.sv
rtl/units/axi/prs_axi_wr.sv
rtl/units/axi/prs_axi.sv
