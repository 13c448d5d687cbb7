# Units that make pnr lays out, and the sizes they are laid out at

# Each unit is laid out at the product size, except where its tables would need hundreds of
# macros. Those units take the reduced geometry of the small top-level tests, so that their
# macros stay within what the macro placer can arrange.
PNR_UNITS := iol_host iol_power iol_miss iol_dram iol_sched iol_block iol_page_writer iol_map \
	iol_gc iol_dir iol_regs iol_evict iol_rst_sync iol_sync

PNR_PARAMS_iol_dir := NUM_SETS=64
PNR_PARAMS_iol_map := NUM_DIES=8 BLOCKS=16 PAGES=8 LOGICAL_FRAMES=4352
PNR_PARAMS_iol_block := NUM_DIES=8 BLOCKS=16 PAGES=8
PNR_PARAMS_iol_sync := WIDTH=2

# Share of the core that cells fill
PNR_UTILIZATION_DEFAULT := 45
PNR_UTILIZATION_iol_dir := 30
PNR_UTILIZATION_iol_map := 30
PNR_UTILIZATION_iol_power := 35

# The reset synchronizer's two registers need a core wide enough for the power straps
PNR_UTILIZATION_iol_rst_sync := 2

# Reset input of each unit whose reset port has another name
PNR_RESET_iol_rst_sync := rst_n_in

# Margin of hold repair in picoseconds. The inputs of the power-loss unit need long hold buffer
# chains behind its deep clock tree, and the default margin pushed setup paths that share those
# chains over the clock.
PNR_HOLD_MARGIN_DEFAULT := 30
PNR_HOLD_MARGIN_iol_power := 0
