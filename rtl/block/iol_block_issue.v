// Block manager operation select

module iol_block_issue (
    clk,
    rst_n,
    init_busy,
    // recovery marks
    pwr_mark_valid,
    blk_pwr_mark_ready,
    pwr_mark_block,
    pwr_mark_kind,
    reg_query_block,
    // block table copies
    tab_dump_valid,
    tab_dump_block,
    tab_dump_take,
    // stage 1 occupancy
    p1_valid,
    p1_code,
    p1_die,
    p1_blk,
    // queue heads
    cpl_valid,
    cpl_data,
    cpl_blk,
    cpl_pop,
    vc_valid,
    vc_data,
    vc_pop,
    pres_pgw_valid,
    pres_pgw_data,
    pres_pgw_pop,
    pres_pwr_valid,
    pres_pwr_data,
    pres_pwr_pop,
    vdone_valid,
    vdone_data,
    vdone_pop,
    alloc_pgw_valid,
    alloc_pgw_data,
    alloc_pgw_pop,
    alloc_pwr_valid,
    alloc_pwr_data,
    alloc_pwr_pop,
    // operations made in stage 1
    reinsert_valid,
    reinsert_die,
    reinsert_blk,
    reinsert_list,
    retry_valid,
    retry_die,
    retry_stream,
    retry_pwr,
    retry_tries,
    // victim pick
    vic_pick_valid,
    vic_die,
    vic_list,
    vic_cold,
    vic_cold_blk,
    pick_head,
    // erases and drain reserves
    erase_candidate,
    erase_die,
    erase_fresh,
    erase_blank,
    erase_blk,
    reserve_candidate,
    reserve_die,
    // grants
    take_retry,
    take_alloc_pgw,
    take_alloc_pwr,
    take_vpick,
    // free pool read
    pool_read,
    pool_die,
    // stage 0 operation
    p0_valid,
    p0_code,
    p0_die,
    p0_blk,
    p0_page,
    p0_flag,
    p0_stream,
    p0_count,
    p0_list,
    p0_tries
);

  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam FREE_CNT_W = BLK_IDX_W + 1;
  localparam LIST_W = 4;
  localparam [LIST_W-1:0] LIST_NONE = 4'd15;

  // Pipeline operations
  localparam OPC_W = 4;
  localparam [OPC_W-1:0] OPC_VC = 4'd0;
  localparam [OPC_W-1:0] OPC_PRES = 4'd1;
  localparam [OPC_W-1:0] OPC_ALLOC = 4'd2;
  localparam [OPC_W-1:0] OPC_ERASE_START = 4'd3;
  localparam [OPC_W-1:0] OPC_ERASE_DONE = 4'd4;
  localparam [OPC_W-1:0] OPC_VIC_PICK = 4'd5;
  localparam [OPC_W-1:0] OPC_VIC_DONE = 4'd6;
  localparam [OPC_W-1:0] OPC_INSERT = 4'd7;
  localparam [OPC_W-1:0] OPC_RESERVE = 4'd8;
  localparam [OPC_W-1:0] OPC_QUERY = 4'd9;
  localparam [OPC_W-1:0] OPC_MARK = 4'd10;
  localparam [OPC_W-1:0] OPC_DUMP = 4'd11;

  // Queue entry widths
  localparam VC_W = BLOCK_ID_W + VCOUNT_W + 1;
  localparam PRES_W = PFA_W + 1;
  localparam CPL_W = NTAG_W + 1;
  localparam ALLOC_W = STREAM_W + DIE_W;
  localparam QUERY_AGE_W = 3;
  localparam [QUERY_AGE_W-1:0] QUERY_PERIOD = 3'd7;

  input clk;
  input rst_n;
  input init_busy;

  input pwr_mark_valid;
  output blk_pwr_mark_ready;
  input [BLOCK_ID_W-1:0] pwr_mark_block;
  input [MARK_W-1:0] pwr_mark_kind;
  input [BLOCK_ID_W-1:0] reg_query_block;

  input tab_dump_valid;
  input [BLOCK_ID_W-1:0] tab_dump_block;
  output tab_dump_take;

  input p1_valid;
  input [OPC_W-1:0] p1_code;
  input [DIE_W-1:0] p1_die;
  input [BLK_IDX_W-1:0] p1_blk;

  input cpl_valid;
  input [CPL_W-1:0] cpl_data;
  input [BLK_IDX_W-1:0] cpl_blk;
  output cpl_pop;
  input vc_valid;
  input [VC_W-1:0] vc_data;
  output vc_pop;
  input pres_pgw_valid;
  input [PRES_W-1:0] pres_pgw_data;
  output pres_pgw_pop;
  input pres_pwr_valid;
  input [PRES_W-1:0] pres_pwr_data;
  output pres_pwr_pop;
  input vdone_valid;
  input [PFA_W-1:0] vdone_data;
  output vdone_pop;
  input alloc_pgw_valid;
  input [ALLOC_W-1:0] alloc_pgw_data;
  output alloc_pgw_pop;
  input alloc_pwr_valid;
  input [ALLOC_W-1:0] alloc_pwr_data;
  output alloc_pwr_pop;

  input reinsert_valid;
  input [DIE_W-1:0] reinsert_die;
  input [BLK_IDX_W-1:0] reinsert_blk;
  input [LIST_W-1:0] reinsert_list;
  input retry_valid;
  input [DIE_W-1:0] retry_die;
  input [STREAM_W-1:0] retry_stream;
  input retry_pwr;
  input [FREE_CNT_W-1:0] retry_tries;

  input vic_pick_valid;
  input [DIE_W-1:0] vic_die;
  input [LIST_W-1:0] vic_list;
  input vic_cold;
  input [BLK_IDX_W-1:0] vic_cold_blk;
  input [BLK_IDX_W-1:0] pick_head;

  input erase_candidate;
  input [DIE_W-1:0] erase_die;
  input erase_fresh;
  input erase_blank;
  input [BLK_IDX_W-1:0] erase_blk;
  input reserve_candidate;
  input [DIE_W-1:0] reserve_die;

  output take_retry;
  output take_alloc_pgw;
  output take_alloc_pwr;
  output take_vpick;

  output pool_read;
  output reg [DIE_W-1:0] pool_die;

  output p0_valid;
  output reg [OPC_W-1:0] p0_code;
  output reg [DIE_W-1:0] p0_die;
  output reg [BLK_IDX_W-1:0] p0_blk;
  output reg [PAGE_IDX_W-1:0] p0_page;
  output reg p0_flag;
  output reg [STREAM_W-1:0] p0_stream;
  output reg [VCOUNT_W-1:0] p0_count;
  output reg [LIST_W-1:0] p0_list;
  output reg [FREE_CNT_W-1:0] p0_tries;

  // Block state from recovery, one at a time
  reg mark_q;
  reg [BLOCK_ID_W-1:0] mark_block_q;
  reg [MARK_W-1:0] mark_kind_q;
  wire take_mark;
  wire [DIE_W-1:0] mark_die = mark_block_q[BLOCK_ID_W-1:BLK_W];
  wire [BLK_IDX_W-1:0] mark_blk = mark_block_q[BLK_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else if (pwr_mark_valid && !mark_q) begin
      mark_q <= 1'b1;
    end else if (take_mark) begin
      mark_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pwr_mark_valid && !mark_q) begin
      mark_block_q <= pwr_mark_block;
      mark_kind_q  <= pwr_mark_kind;
    end
  end

  assign blk_pwr_mark_ready = !mark_q;

  // Same-die operations may follow each other except on one block or on the list heads and free pool
  function conflict;
    input [DIE_W-1:0] die;
    input [BLK_IDX_W-1:0] blk;
    input serial;
    input busy;
    input [DIE_W-1:0] busy_die;
    input [BLK_IDX_W-1:0] busy_blk;
    begin
      conflict = busy && (busy_die == die) && (serial || (busy_blk == blk));
    end
  endfunction

  // Queries and table reads only read, so they hold no die
  wire p1_busy = p1_valid && (p1_code != OPC_QUERY) && (p1_code != OPC_DUMP);

  wire [DIE_W-1:0] vc_die = vc_data[VC_W-1:VC_W-DIE_W];
  wire [DIE_W-1:0] pres_pgw_die = pres_pgw_data[PRES_W-1:PRES_W-DIE_W];
  wire [DIE_W-1:0] pres_pwr_die = pres_pwr_data[PRES_W-1:PRES_W-DIE_W];
  wire [DIE_W-1:0] cpl_die = cpl_data[DIE_W:1];
  wire [DIE_W-1:0] vdone_die = vdone_data[PFA_W-1:PFA_DIE_LSB];
  wire [DIE_W-1:0] alloc_pgw_die = alloc_pgw_data[DIE_W-1:0];
  wire [DIE_W-1:0] alloc_pwr_die = alloc_pwr_data[DIE_W-1:0];
  wire [BLK_IDX_W-1:0] vc_blk = vc_data[VCOUNT_W+1+:BLK_IDX_W];
  wire [BLK_IDX_W-1:0] pres_pgw_blk = pres_pgw_data[PFA_BLK_LSB+1+:BLK_IDX_W];
  wire [BLK_IDX_W-1:0] pres_pwr_blk = pres_pwr_data[PFA_BLK_LSB+1+:BLK_IDX_W];
  wire [BLK_IDX_W-1:0] vdone_blk = vdone_data[PFA_BLK_LSB+:BLK_IDX_W];

  // A query slot is forced every QUERY_PERIOD cycles, so BLOCK_INFO follows BLOCK_SELECT in time
  reg [QUERY_AGE_W-1:0] query_age_q;
  wire force_query = (query_age_q == QUERY_PERIOD);
  wire run = !init_busy && !force_query;
  wire take_reinsert = reinsert_valid;
  wire take_cpl = run && !take_reinsert && cpl_valid && !conflict(
      cpl_die, cpl_blk, 1'b0, p1_busy, p1_die, p1_blk
  );
  wire take_vc = run && !take_reinsert && !take_cpl && vc_valid && !conflict(
      vc_die, vc_blk, 1'b0, p1_busy, p1_die, p1_blk
  );
  wire slot_after_vc = run && !take_reinsert && !take_cpl && !take_vc;
  wire take_pres_pgw = slot_after_vc && pres_pgw_valid && !conflict(
      pres_pgw_die, pres_pgw_blk, 1'b0, p1_busy, p1_die, p1_blk
  );
  wire take_pres_pwr = slot_after_vc && !take_pres_pgw && pres_pwr_valid && !conflict(
      pres_pwr_die, pres_pwr_blk, 1'b0, p1_busy, p1_die, p1_blk
  );
  wire slot_after_pres = slot_after_vc && !take_pres_pgw && !take_pres_pwr;
  wire take_vdone = slot_after_pres && vdone_valid && !conflict(
      vdone_die, vdone_blk, 1'b0, p1_busy, p1_die, p1_blk
  );
  assign take_mark = slot_after_pres && !take_vdone && mark_q && !conflict(
      mark_die, mark_blk, 1'b0, p1_busy, p1_die, p1_blk
  );
  // A new allocation waits for a retry and for the allocation ahead of it, so answers stay in order
  wire alloc_in_p1 = p1_valid && (p1_code == OPC_ALLOC);
  wire alloc_slot = slot_after_pres && !take_vdone && !take_mark;
  wire alloc_open = !retry_valid && !alloc_in_p1;
  wire retry_free = retry_valid && !conflict(retry_die, p1_blk, 1'b1, p1_busy, p1_die, p1_blk);
  wire alloc_pwr_free = alloc_open && alloc_pwr_valid && !conflict(
      alloc_pwr_die, p1_blk, 1'b1, p1_busy, p1_die, p1_blk
  );
  wire alloc_pgw_free = alloc_open && alloc_pgw_valid && !conflict(
      alloc_pgw_die, p1_blk, 1'b1, p1_busy, p1_die, p1_blk
  );
  assign take_retry = alloc_slot && retry_free;
  assign take_alloc_pwr = alloc_slot && alloc_pwr_free;
  assign take_alloc_pgw = alloc_slot && !take_alloc_pwr && alloc_pgw_free;

  // Choose the free pool to read from the allocations alone
  // An allocation or a reserve is taken only in the allocation slot, and then it is the first
  // of these whose die is free. Only those operations use the word, so the read needs neither
  // the slot nor the longer chain of operations ahead of it.

  assign pool_read = !init_busy && (retry_valid || alloc_pwr_valid || alloc_pgw_valid ||
      reserve_candidate);

  always @(*) begin
    if (retry_free) begin
      pool_die = retry_die;
    end else if (alloc_pwr_free) begin
      pool_die = alloc_pwr_die;
    end else if (alloc_pgw_free) begin
      pool_die = alloc_pgw_die;
    end else begin
      pool_die = reserve_die;
    end
  end
  wire slot_after_alloc = alloc_slot && !take_retry && !take_alloc_pwr && !take_alloc_pgw;
  wire vic_list_valid = (vic_list != LIST_NONE);
  assign take_vpick = slot_after_alloc && vic_pick_valid && !conflict(
      vic_die, p1_blk, 1'b1, p1_busy, p1_die, p1_blk
  );
  wire take_erase = slot_after_alloc && !take_vpick && erase_candidate && !conflict(
      erase_die, p1_blk, 1'b1, p1_busy, p1_die, p1_blk
  );
  wire take_reserve = slot_after_alloc && !take_vpick && !take_erase && reserve_candidate &&
      !conflict(
      reserve_die, p1_blk, 1'b1, p1_busy, p1_die, p1_blk
  );
  // Table copies read in slots that no other operation wants, apart from the forced query slot
  wire slot_spare = slot_after_alloc && !take_vpick && !take_erase && !take_reserve;
  assign tab_dump_take = slot_spare && tab_dump_valid;
  wire take_query = (force_query && !take_reinsert) || (slot_spare && !tab_dump_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_age_q <= {QUERY_AGE_W{1'b0}};
    end else if (take_query) begin
      query_age_q <= {QUERY_AGE_W{1'b0}};
    end else if (!force_query) begin
      query_age_q <= query_age_q + 1'b1;
    end
  end

  assign cpl_pop = take_cpl;
  assign vc_pop = take_vc;
  assign pres_pgw_pop = take_pres_pgw;
  assign pres_pwr_pop = take_pres_pwr;
  assign vdone_pop = take_vdone;
  assign alloc_pwr_pop = take_alloc_pwr;
  assign alloc_pgw_pop = take_alloc_pgw;

  // Every cycle carries an operation, a query at the least, but while the table is cleared
  // The valid bit is formed apart from the priority chain, because it enables the RAM reads.
  assign p0_valid = !init_busy || take_reinsert || force_query;

  // Select the operation and its block
  always @(*) begin
    p0_code = OPC_QUERY;
    p0_die = reg_query_block[BLOCK_ID_W-1:BLK_W];
    p0_blk = reg_query_block[BLK_IDX_W-1:0];
    p0_page = pres_pgw_data[PFA_PAGE_LSB+1+:PAGE_IDX_W];
    p0_flag = 1'b0;
    p0_stream = alloc_pgw_data[ALLOC_W-1:DIE_W];
    p0_count = vc_data[VCOUNT_W:1];
    p0_list = reinsert_list;
    p0_tries = {FREE_CNT_W{1'b0}};
    if (take_reinsert) begin
      p0_code = OPC_INSERT;
      p0_die  = reinsert_die;
      p0_blk  = reinsert_blk;
    end else if (take_cpl) begin
      p0_code = OPC_ERASE_DONE;
      p0_die  = cpl_die;
      p0_blk  = cpl_blk;
      p0_flag = cpl_data[0];
    end else if (take_vc) begin
      p0_code = OPC_VC;
      p0_die  = vc_die;
      p0_blk  = vc_blk;
      p0_flag = vc_data[0];
    end else if (take_pres_pgw) begin
      p0_code = OPC_PRES;
      p0_die  = pres_pgw_die;
      p0_blk  = pres_pgw_blk;
      p0_flag = pres_pgw_data[0];
    end else if (take_pres_pwr) begin
      p0_code = OPC_PRES;
      p0_die  = pres_pwr_die;
      p0_blk  = pres_pwr_blk;
      p0_page = pres_pwr_data[PFA_PAGE_LSB+1+:PAGE_IDX_W];
      p0_flag = pres_pwr_data[0];
    end else if (take_vdone) begin
      p0_code = OPC_VIC_DONE;
      p0_die  = vdone_die;
      p0_blk  = vdone_blk;
    end else if (take_mark) begin
      p0_code = OPC_MARK;
      p0_die  = mark_die;
      p0_blk  = mark_blk;
      p0_list = {{(LIST_W - MARK_W) {1'b0}}, mark_kind_q};
    end else if (take_retry) begin
      p0_code   = OPC_ALLOC;
      p0_die    = retry_die;
      p0_flag   = retry_pwr;
      p0_stream = retry_stream;
      p0_tries  = retry_tries;
    end else if (take_alloc_pwr) begin
      p0_code   = OPC_ALLOC;
      p0_die    = alloc_pwr_die;
      p0_flag   = 1'b1;
      p0_stream = alloc_pwr_data[ALLOC_W-1:DIE_W];
    end else if (take_alloc_pgw) begin
      p0_code = OPC_ALLOC;
      p0_die  = alloc_pgw_die;
    end else if (take_vpick) begin
      p0_code = OPC_VIC_PICK;
      p0_die  = vic_die;
      p0_list = vic_list;
      p0_flag = vic_cold;
      if (vic_cold) begin
        p0_blk = vic_cold_blk;
      end else if (vic_list_valid) begin
        p0_blk = pick_head;
      end else begin
        p0_blk = {BLK_IDX_W{1'b0}};
      end
    end else if (take_erase) begin
      p0_code = OPC_ERASE_START;
      p0_die  = erase_die;
      p0_flag = erase_fresh;
      p0_list = {{(LIST_W - 1) {1'b0}}, erase_blank};
      p0_blk  = erase_blk;
    end else if (take_reserve) begin
      p0_code = OPC_RESERVE;
      p0_die  = reserve_die;
    end else if (tab_dump_take) begin
      p0_code = OPC_DUMP;
      p0_die  = tab_dump_block[BLOCK_ID_W-1:BLK_W];
      p0_blk  = tab_dump_block[BLK_IDX_W-1:0];
    end
  end

  // The queue fields below are not needed
  wire unused_fields = ^{
    pres_pgw_data[PFA_PAGE_LSB:1],
    pres_pwr_data[PFA_PAGE_LSB:1],
    cpl_data[CPL_W-1:DIE_W+1],
    vdone_data[PFA_BLK_LSB-1:0]
  };

endmodule
