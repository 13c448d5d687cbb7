rtl/common/iol_crc32c_256.v
rtl/common/iol_fifo.v
rtl/common/iol_ram_1r1w.v
rtl/common/iol_ram_sp.v
rtl/common/iol_ram_sp_mask.v
rtl/common/iol_rr_arb.v
rtl/common/iol_rst_sync.v
rtl/common/iol_skid.v
rtl/common/iol_sync.v
