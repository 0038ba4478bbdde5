rtl/units/cfar/prs_cfar_map.sv
rtl/units/cfar/prs_cfar_select.sv
rtl/units/cfar/prs_cfar_eval.sv
rtl/units/cfar/prs_cfar_fifo.sv
rtl/units/cfar/prs_cfar.sv
