rtl/units/angle/prs_angle_lane.sv
rtl/units/angle/prs_angle_steer.sv
rtl/units/angle/prs_angle_gather.sv
rtl/units/angle/prs_angle_engine.sv
rtl/units/angle/prs_angle.sv
