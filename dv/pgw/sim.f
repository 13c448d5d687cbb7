+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
rtl/pgw/iol_pgw_frame.v
rtl/pgw/iol_pgw_stream.v
rtl/pgw/iol_page_writer.v
dv/sva/iol_page_writer_chk.sv
