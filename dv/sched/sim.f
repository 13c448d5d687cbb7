+incdir+rtl/include
-f rtl/common/common.f
rtl/sched/iol_sched_pool.v
rtl/sched/iol_sched_die.v
rtl/sched/iol_sched_rd.v
rtl/sched/iol_sched_wr.v
rtl/sched/iol_sched_route.v
rtl/sched/iol_sched.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
dv/sva/iol_sched_chk.sv
