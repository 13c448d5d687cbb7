+incdir+rtl/include
-f rtl/common/common.f
rtl/block/iol_block_victim.v
rtl/block/iol_block_lists.v
rtl/block/iol_block_pool.v
rtl/block/iol_block_wear.v
rtl/block/iol_block_inputs.v
rtl/block/iol_block_issue.v
rtl/block/iol_block_pace.v
rtl/block/iol_block_table.v
rtl/block/iol_block.v
-f dv/macro_models/macro_models.f
-f dv/sva/common_sva.f
dv/sva/iol_block_chk.sv
