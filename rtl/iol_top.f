+incdir+rtl/include
-f rtl/common/common.f
+libext+.v
-y rtl/host
-y rtl/dir
-y rtl/miss
-y rtl/dram
-y rtl/evict
-y rtl/pgw
-y rtl/map
-y rtl/block
-y rtl/gc
-y rtl/sched
-y rtl/regs
-y rtl/power
rtl/iol_top.v
