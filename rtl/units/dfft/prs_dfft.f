rtl/units/dfft/prs_dfft_delay.sv
rtl/units/dfft/prs_dfft_rotate.sv
rtl/units/dfft/prs_dfft_stage.sv
rtl/units/dfft/prs_dfft_fft.sv
rtl/units/dfft/prs_dfft_reader.sv
rtl/units/dfft/prs_dfft_ct.sv
rtl/units/dfft/prs_dfft_feed.sv
rtl/units/dfft/prs_dfft_sched.sv
rtl/units/dfft/prs_dfft_tr.sv
rtl/units/dfft/prs_dfft_writer.sv
rtl/units/dfft/prs_dfft.sv
