rtl/prim/prs_secded_enc.sv
rtl/prim/prs_secded_dec.sv
rtl/prim/prs_ram_core_flop.sv
rtl/prim/prs_ram_core_flop_1r1w.sv
rtl/prim/prs_ram_1p.sv
rtl/prim/prs_ram_1r1w.sv
rtl/prim/prs_ecc_merge.sv
rtl/prim/prs_sync.sv
rtl/prim/prs_rst_sync.sv
rtl/prim/prs_async_fifo.sv
rtl/prim/prs_ecc_hold.sv
rtl/prim/prs_twiddle_rom.sv
