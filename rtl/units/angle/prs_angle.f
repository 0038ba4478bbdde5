rtl/units/angle/prs_angle_pkg.sv
rtl/units/angle/prs_angle_tdm_pkg.sv
rtl/units/angle/prs_angle_lane.sv
rtl/units/angle/prs_angle_steer.sv
rtl/units/angle/prs_angle_gather.sv
rtl/units/angle/prs_angle_land.sv
rtl/units/angle/prs_angle_batch.sv
rtl/units/angle/prs_angle_emit.sv
rtl/units/angle/prs_angle_engine.sv
rtl/units/angle/prs_angle.sv
