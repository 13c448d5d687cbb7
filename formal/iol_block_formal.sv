// Block manager proof harness

module iol_block_formal (
    input logic clk,
    input logic [11:0] reg_gc_low,
    input logic [11:0] reg_gc_high,
    input logic [11:0] reg_gc_reserve,
    input logic [15:0] reg_wear_delta,
    input logic reg_wear_enable,
    input logic reg_gc_enable,
    input logic pgw_alloc_valid,
    input logic [1:0] pgw_alloc_stream,
    input logic pwr_alloc_valid,
    input logic [1:0] pwr_alloc_stream,
    input logic pgw_pres_valid,
    input logic pgw_pres_pass,
    input logic pwr_pres_valid,
    input logic pwr_pres_pass,
    input logic [2:0] pres_blk_pick,
    input logic map_blk_vc_valid,
    input logic [2:0] vc_blk,
    input logic [14:0] map_blk_vc_count,
    input logic map_blk_vc_idle,
    input logic sch_ers_ready,
    input logic sch_blk_cpl_valid,
    input logic sch_blk_cpl_pass,
    input logic sch_blk_cpl_die,
    input logic gc_vic_valid,
    input logic gc_vic_policy,
    input logic gc_vic_done_valid,
    input logic [2:0] vdone_blk,
    input logic [2:0] query_blk
);

  localparam int NUM_DIES = 2;
  localparam int BLOCKS = 4;
  localparam int PAGES = 4;
  // Two-bit erase counts, which saturate at 3, keep the wear-leveling state small
  localparam int ECOUNT_W = 2;
  localparam int BLK_IDX_W = 2;
  localparam int PAGE_IDX_W = 2;
  localparam int STREAMS = 4;
  localparam int KEYS = NUM_DIES * BLOCKS;
  localparam int KEY_W = 3;

  // Reset in the first cycle only
  logic init_q;
  initial init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  // The harness samples the reset the unit takes asynchronously
  /* verilator lint_off SYNCASYNCNET */
  wire rst_n = !init_q;
  /* verilator lint_on SYNCASYNCNET */

  // Name the next page to report in each result
  logic [PAGE_IDX_W:0] reported_q[KEYS];
  logic [PAGE_IDX_W:0] handed_q[KEYS];

  function automatic logic [28:0] key_pfa(input logic [KEY_W-1:0] key,
                                          input logic [PAGE_IDX_W-1:0] page);
    key_pfa = {3'd0, key[KEY_W-1], 9'd0, key[BLK_IDX_W-1:0], 9'd0, page, 3'd0};
  endfunction

  // Only the die and block fields name a block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] pfa_key(input logic [28:0] pfa);
    pfa_key = {pfa[25], pfa[14+:BLK_IDX_W]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [28:0] pres_pfa = key_pfa(pres_blk_pick, reported_q[pres_blk_pick][PAGE_IDX_W-1:0]);
  wire [28:0] vdone_pfa = key_pfa(vdone_blk, '0);

  wire blk_map_vc_ready;
  wire blk_pgw_alloc_ready;
  wire blk_pgw_alloc_rsp_valid;
  wire blk_pgw_alloc_rsp_ok;
  wire [28:0] blk_pgw_alloc_rsp_pfa;
  wire blk_pwr_alloc_ready;
  wire blk_pwr_alloc_rsp_valid;
  wire blk_pwr_alloc_rsp_ok;
  wire [28:0] blk_pwr_alloc_rsp_pfa;
  wire blk_ers_valid;
  wire [28:0] blk_ers_pfa;
  wire [7:0] blk_ers_tag;
  wire blk_gc_vic_ready;
  wire blk_gc_vic_rsp_valid;
  wire blk_gc_vic_rsp_ok;
  wire [28:0] blk_gc_vic_rsp_pfa;
  wire [NUM_DIES-1:0] blk_gc_need;
  wire [NUM_DIES-1:0] blk_gc_room;
  wire [NUM_DIES-1:0] blk_gc_slot;
  wire [15:0] blk_free_blocks;
  wire blk_ready;
  wire [3:0] blk_query_state;
  wire [11:0] blk_query_ecount;
  wire blk_err_valid;
  wire [3:0] blk_err_code;
  wire [31:0] blk_err_info;

  iol_block #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES),
      .ECOUNT_W(ECOUNT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_low(reg_gc_low),
      .reg_gc_high(reg_gc_high),
      .reg_gc_reserve(reg_gc_reserve),
      .reg_wear_delta(reg_wear_delta),
      .reg_wear_enable(reg_wear_enable),
      .reg_gc_enable(reg_gc_enable),
      .pgw_alloc_valid(pgw_alloc_valid),
      .blk_pgw_alloc_ready(blk_pgw_alloc_ready),
      .pgw_alloc_stream(pgw_alloc_stream),
      .pgw_alloc_die(4'd0),
      .blk_pgw_alloc_rsp_valid(blk_pgw_alloc_rsp_valid),
      .blk_pgw_alloc_rsp_ok(blk_pgw_alloc_rsp_ok),
      .blk_pgw_alloc_rsp_pfa(blk_pgw_alloc_rsp_pfa),
      .pgw_pres_valid(pgw_pres_valid),
      .pgw_pres_pfa(pres_pfa),
      .pgw_pres_pass(pgw_pres_pass),
      .pwr_alloc_valid(pwr_alloc_valid),
      .blk_pwr_alloc_ready(blk_pwr_alloc_ready),
      .pwr_alloc_stream(pwr_alloc_stream),
      .pwr_alloc_die(4'd0),
      .blk_pwr_alloc_rsp_valid(blk_pwr_alloc_rsp_valid),
      .blk_pwr_alloc_rsp_ok(blk_pwr_alloc_rsp_ok),
      .blk_pwr_alloc_rsp_pfa(blk_pwr_alloc_rsp_pfa),
      .pwr_pres_valid(pwr_pres_valid),
      .pwr_pres_pfa(pres_pfa),
      .pwr_pres_pass(pwr_pres_pass),
      .map_blk_vc_valid(map_blk_vc_valid),
      .map_blk_vc_block({3'd0, vc_blk[KEY_W-1], 9'd0, vc_blk[BLK_IDX_W-1:0]}),
      .map_blk_vc_count(map_blk_vc_count),
      .map_blk_vc_idle(map_blk_vc_idle),
      .blk_map_vc_ready(blk_map_vc_ready),
      .blk_ers_valid(blk_ers_valid),
      .sch_ers_ready(sch_ers_ready),
      .blk_ers_pfa(blk_ers_pfa),
      .blk_ers_tag(blk_ers_tag),
      .sch_blk_cpl_valid(sch_blk_cpl_valid),
      .sch_blk_cpl_tag({7'b1100000, sch_blk_cpl_die}),
      .sch_blk_cpl_pass(sch_blk_cpl_pass),
      .gc_vic_valid(gc_vic_valid),
      .blk_gc_vic_ready(blk_gc_vic_ready),
      .gc_vic_die(4'd0),
      .gc_vic_policy(gc_vic_policy),
      .blk_gc_vic_rsp_valid(blk_gc_vic_rsp_valid),
      .blk_gc_vic_rsp_ok(blk_gc_vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(blk_gc_vic_rsp_pfa),
      .gc_vic_done_valid(gc_vic_done_valid),
      .gc_vic_done_pfa(vdone_pfa),
      .blk_gc_need(blk_gc_need),
      .blk_gc_room(blk_gc_room),
      .blk_gc_slot(blk_gc_slot),
      .pgw_host_busy('0),
      .blk_free_blocks(blk_free_blocks),
      .blk_ready(blk_ready),
      .reg_query_block({3'd0, query_blk[KEY_W-1], 9'd0, query_blk[BLK_IDX_W-1:0]}),
      .blk_query_state(blk_query_state),
      .blk_query_ecount(blk_query_ecount),
      .blk_err_valid(blk_err_valid),
      .blk_err_code(blk_err_code),
      .blk_err_info(blk_err_info)
  );

  // Outputs that no property reads
  wire unused_outputs = ^{
    blk_ers_tag,
    blk_ers_pfa,
    blk_gc_need,
    blk_gc_room,
    blk_gc_slot,
    blk_free_blocks,
    blk_ready,
    blk_query_state,
    blk_query_ecount,
    blk_err_valid,
    blk_err_code,
    blk_err_info
  };

  // Hold registers constant and a request until it is taken
  logic past_valid_q;
  initial past_valid_q = 1'b0;
  logic [53:0] regs_q;
  logic pgw_wait_q;
  logic [1:0] pgw_req_q;
  logic pwr_wait_q;
  logic [1:0] pwr_req_q;
  logic vic_wait_q;
  logic vic_req_q;
  logic vc_wait_q;
  logic [18:0] vc_req_q;

  always @(posedge clk) begin
    past_valid_q <= 1'b1;
    regs_q <= {
      reg_gc_low, reg_gc_high, reg_gc_reserve, reg_wear_delta, reg_wear_enable, reg_gc_enable
    };
    pgw_wait_q <= pgw_alloc_valid && !blk_pgw_alloc_ready;
    pgw_req_q <= pgw_alloc_stream;
    pwr_wait_q <= pwr_alloc_valid && !blk_pwr_alloc_ready;
    pwr_req_q <= pwr_alloc_stream;
    vic_wait_q <= gc_vic_valid && !blk_gc_vic_ready;
    vic_req_q <= gc_vic_policy;
    vc_wait_q <= map_blk_vc_valid && !blk_map_vc_ready;
    vc_req_q <= {vc_blk, map_blk_vc_count, map_blk_vc_idle};
  end

  always_comb begin
    if (past_valid_q) begin
      assume (regs_q == {
        reg_gc_low, reg_gc_high, reg_gc_reserve, reg_wear_delta, reg_wear_enable, reg_gc_enable
      });
      assume (!vc_wait_q ||
              (map_blk_vc_valid && vc_req_q == {vc_blk, map_blk_vc_count, map_blk_vc_idle}));
      assume (!pgw_wait_q || (pgw_alloc_valid && pgw_req_q == pgw_alloc_stream));
      assume (!pwr_wait_q || (pwr_alloc_valid && pwr_req_q == pwr_alloc_stream));
      assume (!vic_wait_q || (gc_vic_valid && vic_req_q == gc_vic_policy));
    end
  end

  // Send queued events only into room, except count events, which wait for ready
  always_comb begin
    assume (!pgw_pres_valid || u_dut.unused_pres_pgw_in_ready);
    assume (!pwr_pres_valid || u_dut.unused_pres_pwr_in_ready);
    assume (!sch_blk_cpl_valid || u_dut.unused_cpl_in_ready);
    assume (!gc_vic_done_valid || u_dut.unused_vdone_in_ready);
  end

  // Keep counts small, and zero when idle
  always_comb begin
    assume (!map_blk_vc_idle || map_blk_vc_count == 15'd0);
    assume (map_blk_vc_count < 15'd16);
  end

  // Complete only an erase the scheduler has taken, one per die
  logic [NUM_DIES-1:0] erase_out_q;
  logic [BLK_IDX_W-1:0] erase_blk_q[NUM_DIES];
  wire erase_take = blk_ers_valid && sch_ers_ready;
  wire erase_take_die = blk_ers_pfa[25];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erase_out_q <= '0;
    end else begin
      if (sch_blk_cpl_valid) begin
        erase_out_q[sch_blk_cpl_die] <= 1'b0;
      end
      if (erase_take) begin
        erase_out_q[erase_take_die] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (erase_take) begin
      erase_blk_q[erase_take_die] <= blk_ers_pfa[14+:BLK_IDX_W];
    end
  end

  always_comb begin
    assume (!sch_blk_cpl_valid || erase_out_q[sch_blk_cpl_die]);
  end

  // Report only a page handed out, in page order, on one port at a time
  always_comb begin
    assume (!(pgw_pres_valid && pwr_pres_valid));
    assume (!(pgw_pres_valid || pwr_pres_valid) || reported_q[pres_blk_pick] < handed_q[pres_blk_pick]);
  end

  // Finish only a victim that was given out
  logic [KEYS-1:0] victim_q;
  always_comb assume (!gc_vic_done_valid || victim_q[vdone_blk]);

  // Track erases and the pages handed out and reported per block
  wire pgw_grant = blk_pgw_alloc_rsp_valid && blk_pgw_alloc_rsp_ok;
  wire pwr_grant = blk_pwr_alloc_rsp_valid && blk_pwr_alloc_rsp_ok;
  wire [28:0] grant_pfa = pgw_grant ? blk_pgw_alloc_rsp_pfa : blk_pwr_alloc_rsp_pfa;
  wire [KEY_W-1:0] grant_key = pfa_key(grant_pfa);
  wire [PAGE_IDX_W-1:0] grant_page = grant_pfa[3+:PAGE_IDX_W];
  wire erase_done = sch_blk_cpl_valid && sch_blk_cpl_pass;
  wire [KEY_W-1:0] erase_key = {sch_blk_cpl_die, erase_blk_q[sch_blk_cpl_die]};
  wire [KEY_W-1:0] victim_key = pfa_key(blk_gc_vic_rsp_pfa);
  logic [KEYS-1:0] erased_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erased_q <= '0;
      victim_q <= '0;
      for (int k = 0; k < KEYS; k++) begin
        reported_q[k] <= '0;
        handed_q[k]   <= '0;
      end
    end else begin
      if (pgw_grant || pwr_grant) begin
        handed_q[grant_key] <= handed_q[grant_key] + 1'b1;
      end
      if (pgw_pres_valid || pwr_pres_valid) begin
        reported_q[pres_blk_pick] <= reported_q[pres_blk_pick] + 1'b1;
      end
      if (erase_done) begin
        erased_q[erase_key]   <= 1'b1;
        handed_q[erase_key]   <= '0;
        reported_q[erase_key] <= '0;
      end
      if (blk_gc_vic_rsp_valid && blk_gc_vic_rsp_ok) begin
        victim_q[victim_key] <= 1'b1;
      end
      if (gc_vic_done_valid) begin
        victim_q[vdone_blk] <= 1'b0;
      end
    end
  end

  // Check grants against the shadow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(pgw_grant && pwr_grant));
      if (pgw_grant || pwr_grant) begin
        assert (grant_pfa[28:26] == 3'd0);
        assert (erased_q[grant_key]);
        assert (handed_q[grant_key] < (PAGE_IDX_W + 1)'(PAGES));
        assert (grant_page == handed_q[grant_key][PAGE_IDX_W-1:0]);
      end
    end
  end

  // Collect the free and open blocks of each die
  logic [KEYS-1:0] free_set;
  logic [KEYS-1:0] open_set;
  logic [BLK_IDX_W-1:0] pool_head;
  logic [BLK_IDX_W:0] pool_count;

  always_comb begin
    free_set = '0;
    open_set = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      pool_head  = u_dut.u_pool.head_q[d];
      pool_count = u_dut.u_pool.count_q[d];
      for (int i = 0; i < BLOCKS; i++) begin
        if ((BLK_IDX_W + 1)'(i) < pool_count) begin
          free_set[{
            d[0],
            u_dut.u_pool.u_free_ram.g_flop.storage[{d[0], pool_head+i[BLK_IDX_W-1:0]}][BLK_IDX_W-1:0]
          }] = 1'b1;
        end
      end
      if (u_dut.u_pool.reserve_valid_q[d]) begin
        free_set[{d[0], u_dut.u_pool.reserve_entry_q[d][BLK_IDX_W-1:0]}] = 1'b1;
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (u_dut.open_valid_q[d*STREAMS+s]) begin
          open_set[{d[0], u_dut.open_blk_q[d*STREAMS+s]}] = 1'b1;
        end
      end
    end
  end

  // Reach a second page of one block
  // The cover solver does not get this deep within minutes, so the reach task asserts that the
  // grant never happens and expects the fast engine to find the counterexample.
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef REACH_CHECK
      assert (!((pgw_grant || pwr_grant) && grant_page == PAGE_IDX_W'(1)));
`else
      cover ((pgw_grant || pwr_grant) && grant_page == PAGE_IDX_W'(1));
`endif
    end
  end

  // Check free against open
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((free_set & open_set) == '0);
    end
  end

endmodule
