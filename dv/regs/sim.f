+incdir+rtl/include
-f rtl/common/common.f
-f dv/macro_models/macro_models.f
rtl/regs/iol_regs_hist.v
rtl/regs/iol_regs_log.v
rtl/regs/iol_regs.v
dv/sva/iol_regs_chk.sv
