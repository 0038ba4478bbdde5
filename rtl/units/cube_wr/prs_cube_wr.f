rtl/units/cube_wr/prs_cube_wr.sv
