rtl/units/cfar/prs_cfar_pkg.sv
rtl/units/cfar/prs_cfar_slice.sv
rtl/units/cfar/prs_cfar_map.sv
rtl/units/cfar/prs_cfar_fold.sv
rtl/units/cfar/prs_cfar_store.sv
rtl/units/cfar/prs_cfar_select.sv
rtl/units/cfar/prs_cfar_eval.sv
rtl/units/cfar/prs_cfar_band.sv
rtl/units/cfar/prs_cfar_fifo.sv
rtl/units/cfar/prs_cfar.sv
