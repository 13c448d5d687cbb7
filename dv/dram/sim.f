+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
rtl/dram/iol_dram_wdata.v
rtl/dram/iol_dram_poison.v
rtl/dram/iol_dram_rd.v
rtl/dram/iol_dram_wr.v
rtl/dram/iol_dram.v
dv/sva/iol_dram_chk.sv
dv/sva/iol_dram_rd_chk.sv
dv/sva/iol_dram_wr_chk.sv
