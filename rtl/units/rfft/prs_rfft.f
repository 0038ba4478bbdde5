rtl/units/rfft/prs_rfft_delay.sv
rtl/units/rfft/prs_rfft_stage.sv
rtl/units/rfft/prs_rfft_twiddle.sv
rtl/units/rfft/prs_rfft_sdf.sv
rtl/units/rfft/prs_rfft_reorder.sv
rtl/units/rfft/prs_rfft.sv
