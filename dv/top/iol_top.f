-f rtl/iol_top.f
-f dv/macro_models/macro_models.f
-f dv/sva/sva.f
dv/top/common.cpp
dv/top/dram_model.cpp
dv/top/nand_model.cpp
dv/top/ref_model.cpp
dv/top/host_master.cpp
dv/top/shadow_map.cpp
dv/top/env.cpp
dv/top/dut_verilated.cpp
dv/top/tests.cpp
dv/top/tests_gc.cpp
dv/top/tests_map.cpp
dv/top/tests_power.cpp
dv/top/tests_regs.cpp
dv/top/tests_path.cpp
dv/top/tests_wear.cpp
dv/top/tests_journal.cpp
dv/top/tests_ports.cpp
dv/top/tests_load.cpp
dv/top/main.cpp
