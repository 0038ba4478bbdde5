rtl/units/dfe/prs_dfe_coef_pkg.sv
rtl/units/dfe/prs_dfe_pkg.sv
rtl/units/dfe/prs_dfe_fir.sv
rtl/units/dfe/prs_dfe_lane.sv
rtl/units/dfe/prs_dfe.sv
