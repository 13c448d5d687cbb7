// Die scheduler checker

module iol_sched_chk #(
    parameter int NUM_DIES = 16,
    parameter int NUM_CH   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic pwr_stop,
    input logic [2:0] reg_retry_limit,

    input logic sch_mis_nrd_ready,
    input logic sch_pgw_nrd_ready,
    input logic sch_gc_nrd_ready,
    input logic sch_pwr_nrd_ready,
    input logic sch_pgw_prg_ready,
    input logic sch_pwr_prg_ready,
    input logic sch_ers_ready,

    input logic sch_mis_rd_valid,
    input logic mis_rd_ready,
    input logic [255:0] sch_mis_rd_data,
    input logic sch_mis_rd_last,
    input logic [11:0] sch_mis_rd_user,
    input logic sch_gc_rd_valid,
    input logic gc_rd_ready,
    input logic [255:0] sch_gc_rd_data,
    input logic [11:0] sch_gc_rd_user,

    input logic sch_pgw_pull_valid,
    input logic [7:0] sch_pgw_pull_tag,
    input logic pgw_pull_ready,
    input logic sch_pwr_pull_valid,
    input logic [7:0] sch_pwr_pull_tag,
    input logic pwr_pull_ready,
    input logic sch_pgw_wd_ready,
    input logic sch_pwr_wd_ready,
    input logic sch_pgw_cpl_valid,
    input logic sch_pwr_cpl_valid,
    input logic sch_blk_cpl_valid,
    input logic sch_err_valid,

    input logic [NUM_CH-1:0] nand_cmd_valid,
    input logic [NUM_CH-1:0] nand_cmd_ready,
    input logic [NUM_CH*64-1:0] nand_cmd_data,
    input logic [NUM_CH-1:0] nand_cpl_valid,
    input logic [NUM_CH-1:0] nand_cpl_ready,
    input logic [NUM_CH*32-1:0] nand_cpl_data,
    input logic [NUM_CH-1:0] nand_wr_tvalid,
    input logic [NUM_CH-1:0] nand_wr_tready,
    input logic [NUM_CH*256-1:0] nand_wr_tdata,
    input logic [NUM_CH-1:0] nand_wr_tlast,
    input logic [NUM_CH*8-1:0] nand_wr_tuser,
    input logic [NUM_CH-1:0] nand_rd_tvalid,
    input logic [NUM_CH-1:0] nand_rd_tready,
    input logic [NUM_CH-1:0] nand_rd_tlast,
    input logic [NUM_CH*12-1:0] nand_rd_tuser,

    input logic s1_valid_q,
    input logic [2:0] s1_kind_q,
    input logic [3:0] s1_die_q,
    input logic [63:0] s1_word,
    input logic [NUM_CH-1:0] cmd_push,
    input logic [NUM_CH-1:0] cmd_in_ready,
    input logic [6:0] pool_free,
    input logic [NUM_DIES-1:0] die_eligible,
    input logic [NUM_DIES-1:0] die_grant,
    input logic [NUM_CH-1:0] rd_out_valid,
    input logic [NUM_CH-1:0] rd_out_ready,
    input logic [NUM_CH-1:0] rd_out_first,
    input logic [NUM_CH*269-1:0] rd_out_beat,
    input logic c1_valid_q,
    input logic [3:0] c1_op,
    input logic sch_lat_valid,
    input logic [NUM_DIES-1:0] die_lat_valid
);

  localparam logic [2:0] KIND_SUSPEND = 3'd0;
  localparam logic [2:0] KIND_RESUME = 3'd1;
  localparam logic [2:0] KIND_RETRY = 3'd2;
  localparam logic [2:0] KIND_HREAD = 3'd3;
  localparam logic [2:0] KIND_BREAD = 3'd4;
  localparam logic [2:0] KIND_PROGRAM = 3'd5;
  localparam logic [2:0] KIND_ERASE = 3'd6;
  localparam int POOL_ENTRIES = 64;

  // Nothing is accepted or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sch_mis_nrd_ready && !sch_pgw_nrd_ready &&
      !sch_gc_nrd_ready && !sch_pwr_nrd_ready && !sch_pgw_prg_ready && !sch_pwr_prg_ready &&
      !sch_ers_ready && !sch_mis_rd_valid && !sch_gc_rd_valid && !sch_pgw_pull_valid &&
      !sch_pwr_pull_valid && !sch_pgw_wd_ready && !sch_pwr_wd_ready && !sch_pgw_cpl_valid &&
      !sch_pwr_cpl_valid && !sch_blk_cpl_valid && !sch_err_valid && nand_cmd_valid == '0 &&
      nand_cpl_ready == '0 && nand_wr_tvalid == '0 && nand_rd_tready == '0);

  // Client read streams hold while stalled
  a_mis_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_mis_rd_valid && !mis_rd_ready |=> sch_mis_rd_valid && $stable(
      sch_mis_rd_data
  ) && $stable(
      sch_mis_rd_last
  ) && $stable(
      sch_mis_rd_user
  ));
  a_gc_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_gc_rd_valid && !gc_rd_ready |=> sch_gc_rd_valid && $stable(
      sch_gc_rd_data
  ) && $stable(
      sch_gc_rd_user
  ));

  // Pull requests hold until taken
  a_pgw_pull_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pgw_pull_valid && !pgw_pull_ready |=> sch_pgw_pull_valid && $stable(
      sch_pgw_pull_tag
  ));
  a_pwr_pull_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pwr_pull_valid && !pwr_pull_ready |=> sch_pwr_pull_valid && $stable(
      sch_pwr_pull_tag
  ));

  // One completion or log entry per cycle on each output, as registered pulses
  a_one_program_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) !(sch_pgw_cpl_valid && sch_pwr_cpl_valid));

  // A latency event follows a read completion, one die at a time
  a_lat_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) sch_lat_valid |-> $past(
      c1_valid_q && c1_op == 4'd1
  ));
  a_lat_one_die :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(die_lat_valid));

  // Issue stage
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(die_grant));
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (die_grant & ~die_eligible) == '0);
  a_issue_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> s1_kind_q <= KIND_ERASE);
  a_issue_die_range :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> int'(s1_die_q) < NUM_DIES);
  // A retry never goes past level 7, where its level would wrap to a first read
  a_retry_below_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && s1_kind_q == KIND_RETRY |-> s1_word[42:40] != 3'd0);
  a_no_erase_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_stop && $past(
      pwr_stop
  ) && s1_valid_q |-> s1_kind_q != KIND_ERASE);
  a_pool_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pool_free) <= POOL_ENTRIES);

  // Dies with a program sent and not yet completed. A resumed program completes with
  // the resume's opcode, so a resume completion also closes it.
  logic [NUM_DIES-1:0] program_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_open_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (nand_cpl_valid[ch] && nand_cpl_ready[ch] &&
            (nand_cpl_data[ch*32+8+:4] == 4'd2 || nand_cpl_data[ch*32+8+:4] == 4'd5))
          program_open_q[nand_cpl_data[ch*32+12+:4]] <= 1'b0;
        if (nand_cmd_valid[ch] && nand_cmd_ready[ch] && nand_cmd_data[ch*64+:4] == 4'd2)
          program_open_q[nand_cmd_data[ch*64+4+:4]] <= 1'b1;
      end
    end
  end

  // Blocks whose program failed, kept until the block's next erase. A program is
  // known by its die and tag, because a resumed program completes under its own tag.
  localparam int BLOCKS = 2048;
  localparam int TAGS = 256;
  logic [BLOCKS-1:0] failed_block_q[NUM_DIES];
  logic [10:0] program_block_q[NUM_DIES][TAGS];
  logic [TAGS-1:0] program_tag_open_q[NUM_DIES];
  logic program_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int die = 0; die < NUM_DIES; die++) begin
        failed_block_q[die] <= '0;
        program_tag_open_q[die] <= '0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        logic [31:0] cpl;
        logic [63:0] cmd;
        cpl = nand_cpl_data[ch*32+:32];
        cmd = nand_cmd_data[ch*64+:64];
        if (nand_cpl_valid[ch] && nand_cpl_ready[ch] && (cpl[11:8] == 4'd2 || cpl[11:8] == 4'd5) &&
            program_tag_open_q[cpl[15:12]][cpl[7:0]]) begin
          program_tag_open_q[cpl[15:12]][cpl[7:0]] <= 1'b0;
          if (!cpl[16] || cpl[17])
            failed_block_q[cpl[15:12]][program_block_q[cpl[15:12]][cpl[7:0]]] <= 1'b1;
        end
        if (nand_cmd_valid[ch] && nand_cmd_ready[ch] && cmd[3:0] == 4'd2) begin
          program_tag_open_q[cmd[7:4]][cmd[55:48]] <= 1'b1;
          program_block_q[cmd[7:4]][cmd[55:48]] <= cmd[18:8];
        end
        if (nand_cmd_valid[ch] && nand_cmd_ready[ch] && cmd[3:0] == 4'd3)
          failed_block_q[cmd[7:4]][cmd[18:8]] <= 1'b0;
      end
    end
  end

  always_comb begin
    program_failed = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (nand_cpl_valid[ch] && nand_cpl_ready[ch] && (nand_cpl_data[ch*32+8+:4] == 4'd2 || nand_cpl_data[ch*32+8+:4] == 4'd5) &&
          program_tag_open_q[nand_cpl_data[ch*32+12+:4]][nand_cpl_data[ch*32+:8]] &&
          (!nand_cpl_data[ch*32+16] || nand_cpl_data[ch*32+17]))
        program_failed = 1'b1;
    end
  end

  // Read-retry chains, followed at the channel ports by channel and tag. A retry is decided
  // on the first beat of an uncorrectable packet, against the limit of the cycle in which
  // the channel hands that beat over. The retry goes one level up and carries the frames
  // decided for it, however the limit changes before it leaves.
  localparam int READ_TAGS = 256;
  logic [NUM_CH-1:0] rd_packet_q;
  logic [READ_TAGS-1:0] read_open_q[NUM_CH];
  logic [2:0] read_level_q[NUM_CH][READ_TAGS];
  logic [7:0] redo_frames_q[NUM_CH][READ_TAGS];
  logic [2:0] redo_limit_q[NUM_CH][READ_TAGS];
  logic [NUM_CH-1:0] retry_decided;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [11:0] user;
      user = nand_rd_tuser[ch*12+:12];
      retry_decided[ch] = nand_rd_tvalid[ch] && nand_rd_tready[ch] && !rd_packet_q[ch] &&
          user[11] && read_open_q[ch][user[7:0]] && read_level_q[ch][user[7:0]] < reg_retry_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_packet_q <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        read_open_q[ch] <= '0;
        for (int t = 0; t < READ_TAGS; t++) redo_frames_q[ch][t] <= '0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        logic [11:0] user;
        logic [31:0] cpl;
        logic [63:0] cmd;
        user = nand_rd_tuser[ch*12+:12];
        cpl  = nand_cpl_data[ch*32+:32];
        cmd  = nand_cmd_data[ch*64+:64];

        // Track packet boundaries and record each decided frame with its limit
        if (nand_rd_tvalid[ch] && nand_rd_tready[ch]) rd_packet_q[ch] <= !nand_rd_tlast[ch];
        if (retry_decided[ch]) begin
          redo_frames_q[ch][user[7:0]][user[10:8]] <= 1'b1;
          if (redo_frames_q[ch][user[7:0]] == '0 || reg_retry_limit < redo_limit_q[ch][user[7:0]])
            redo_limit_q[ch][user[7:0]] <= reg_retry_limit;
        end

        // Close a read at its completion, and open one at its command
        if (nand_cpl_valid[ch] && nand_cpl_ready[ch] && cpl[11:8] == 4'd1)
          read_open_q[ch][cpl[7:0]] <= 1'b0;
        if (nand_cmd_valid[ch] && nand_cmd_ready[ch] && cmd[3:0] == 4'd1) begin
          read_open_q[ch][cmd[55:48]]   <= 1'b1;
          read_level_q[ch][cmd[55:48]]  <= cmd[42:40];
          redo_frames_q[ch][cmd[55:48]] <= '0;
        end
      end
    end
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CH; c++) begin : g_ch
      logic [63:0] word;
      assign word = nand_cmd_data[c*64+:64];

      // Command queue never overflows
      a_cmd_room :
      assert property (@(posedge clk) disable iff (!rst_n) cmd_push[c] |-> cmd_in_ready[c]);

      // Commands hold while stalled and are well formed
      a_cmd_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] && !nand_cmd_ready[c] |=> nand_cmd_valid[c] &&
          $stable(
          nand_cmd_data[c*64+:64]
      ));
      a_cmd_channel :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] |-> (int'(word[7:4]) % NUM_CH) == c && int'(word[7:4]) < NUM_DIES);
      a_cmd_opcode :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] |-> word[3:0] >= 4'd1 && word[3:0] <= 4'd5);
      a_cmd_reserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] |-> word[63:56] == '0 && word[47:44] == '0);
      a_read_has_frames :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] && word[3:0] == 4'd1 |-> word[39:32] != '0 &&
          word[31:30] == {|word[39:36], |word[35:32]});

      // Every retry was decided, goes one level up and carries exactly the frames decided
      // for it, and a new read never replaces a decided retry
      logic read_taken;
      logic [2:0] read_level;
      logic [7:0] read_tag;
      logic [7:0] read_frames;
      assign read_taken = nand_cmd_valid[c] && nand_cmd_ready[c] && word[3:0] == 4'd1;
      assign read_level = word[42:40];
      assign read_tag = word[55:48];
      assign read_frames = word[39:32];

      a_retry_decided :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level != 3'd0 |-> redo_frames_q[c][read_tag] != '0);
      a_retry_one_level_up :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level != 3'd0 |-> read_level == read_level_q[c][read_tag] + 3'd1);
      a_retry_frames :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level != 3'd0 |-> read_frames == redo_frames_q[c][read_tag]);
      a_retry_within_decided_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level != 3'd0 |-> read_level <= redo_limit_q[c][read_tag]);
      a_new_read_keeps_retry :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level == 3'd0 |-> redo_frames_q[c][read_tag] == '0);
      a_read_tag_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level == 3'd0 |-> !read_open_q[c][read_tag]);

      // A packet decided for a retry never reaches its client
      logic [11:0] out_user;
      assign out_user = rd_out_beat[c*269+257+:12];
      a_retry_not_forwarded :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_out_valid[c] && rd_out_ready[c] && rd_out_first[c] |->
          !redo_frames_q[c][out_user[7:0]][out_user[10:8]]);
      c_retry_above_limit :
      cover property (@(posedge clk) disable iff (!rst_n)
          read_taken && read_level != 3'd0 && read_level > reg_retry_limit);
      // Before pwr_stop a die takes its next program only after the previous one has
      // completed. The drain may queue behind it.
      a_one_program_per_die :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] && word[3:0] == 4'd2 && !pwr_stop |-> !program_open_q[word[7:4]]);
      // A block whose program failed takes no further program until it is erased
      a_no_program_after_fail :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] && nand_cmd_ready[c] && word[3:0] == 4'd2 |->
          !failed_block_q[word[7:4]][word[18:8]]);
      a_array_planes :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_cmd_valid[c] && (word[3:0] == 4'd2 || word[3:0] == 4'd3) |-> word[31:30] == 2'b11);

      // Program data holds while stalled
      a_wr_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          nand_wr_tvalid[c] && !nand_wr_tready[c] |=> nand_wr_tvalid[c] &&
          $stable(
          nand_wr_tdata[c*256+:256]
      ) && $stable(
          nand_wr_tlast[c]
      ) && $stable(
          nand_wr_tuser[c*8+:8]
      ));
    end
  endgenerate

  c_suspend_issued :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid_q && s1_kind_q == KIND_SUSPEND);
  c_resume_issued :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid_q && s1_kind_q == KIND_RESUME);
  c_retry_decided :
  cover property (@(posedge clk) disable iff (!rst_n) retry_decided != '0);
  c_retry_issued :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid_q && s1_kind_q == KIND_RETRY);
  c_program_issued :
  cover property (@(posedge clk) disable iff (!rst_n) s1_valid_q && s1_kind_q == KIND_PROGRAM);
  c_program_failed :
  cover property (@(posedge clk) disable iff (!rst_n) program_failed);
  c_resume_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      pwr_stop && s1_valid_q && s1_kind_q == KIND_RESUME);

endmodule

bind iol_sched iol_sched_chk #(
    .NUM_DIES(NUM_DIES),
    .NUM_CH  (NUM_CH)
) u_iol_sched_chk (.*);
