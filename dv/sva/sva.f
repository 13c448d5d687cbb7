-f dv/sva/common_sva.f
dv/sva/iol_dir_chk.sv
dv/sva/iol_dir_count_chk.sv
dv/sva/iol_dram_chk.sv
dv/sva/iol_dram_rd_chk.sv
dv/sva/iol_dram_wr_chk.sv
dv/sva/iol_evict_chk.sv
dv/sva/iol_page_writer_chk.sv
dv/sva/iol_regs_chk.sv
dv/sva/iol_map_chk.sv
dv/sva/iol_block_chk.sv
dv/sva/iol_sched_chk.sv
dv/sva/iol_sched_die_chk.sv
dv/sva/iol_host_chk.sv
dv/sva/iol_host_split_chk.sv
dv/sva/iol_miss_chk.sv
dv/sva/iol_power_chk.sv
dv/sva/iol_power_drain_sweep_chk.sv
dv/sva/iol_power_drain_send_chk.sv
dv/sva/iol_power_image_reload_chk.sv
dv/sva/iol_gc_chk.sv
dv/sva/iol_release_chk.sv
