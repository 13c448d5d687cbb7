dv/sva/iol_crc32c_256_chk.sv
dv/sva/iol_fifo_chk.sv
dv/sva/iol_ram_1r1w_chk.sv
dv/sva/iol_ram_sp_chk.sv
dv/sva/iol_ram_sp_mask_chk.sv
dv/sva/iol_rr_arb_chk.sv
dv/sva/iol_rst_sync_chk.sv
dv/sva/iol_skid_chk.sv
dv/sva/iol_sync_chk.sv
