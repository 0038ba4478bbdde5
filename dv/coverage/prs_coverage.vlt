`verilator_config

// count the RTL only
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/checkers/*_chk.sv"
