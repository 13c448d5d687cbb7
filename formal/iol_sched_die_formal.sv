// Die scheduler host read bound harness

module iol_sched_die_formal (
    input logic clk,
    input logic grant_in,
    input logic take_in,
    input logic host_arrive,
    input logic track_arrive,
    input logic queue_background,
    input logic queue_program_in,
    input logic queue_erase,
    input logic [1:0] read_done_in,
    input logic suspend_done_in,
    input logic array_done_in
);

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

  // Proof sizes in cycles
  localparam int CHANNEL_WAIT = `CHANNEL_WAIT;
  localparam int READ_TIME = `READ_TIME;
  localparam int SUSPEND_TIME = `SUSPEND_TIME;
  localparam int MIN_RUN = `MIN_RUN;
  localparam int HOST_AHEAD = `HOST_AHEAD;
  localparam int HOST_LIMIT = HOST_AHEAD + 1;
  localparam int BOUND = `HOST_READ_BOUND;
  localparam int COUNT_W = 7;
  localparam int AGE_W = 6;
  localparam int TIME_W = 3;
  localparam int ISSUE_TAG_W = 3;
  localparam logic [COUNT_W-1:0] AHEAD_MAX = COUNT_W'(HOST_AHEAD);
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(HOST_LIMIT);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(BOUND);

  localparam logic [2:0] KIND_SUSPEND = 3'd0;
  localparam logic [2:0] KIND_RESUME = 3'd1;
  localparam logic [2:0] KIND_HREAD = 3'd3;
  localparam logic [2:0] KIND_BREAD = 3'd4;
  localparam logic [2:0] KIND_PROGRAM = 3'd5;
  localparam logic [2:0] KIND_ERASE = 3'd6;

  // Tell whether a wait of this many cycles has reached its limit
  function automatic logic due(input logic [TIME_W-1:0] waited, input int limit);
    due = int'(waited) + 1 >= limit;
  endfunction

  // Count a wait, holding at the top
  function automatic logic [TIME_W-1:0] step(input logic [TIME_W-1:0] waited);
    step = (waited == '1) ? waited : waited + 1'b1;
  endfunction

  // Reset in the first cycle only
  logic init_q;
  initial init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  // The harness samples the reset the unit takes asynchronously
  /* verilator lint_off SYNCASYNCNET */
  wire rst_n = !init_q;
  /* verilator lint_on SYNCASYNCNET */

  wire want_valid;
  wire [2:0] want_kind;
  logic [COUNT_W-1:0] host_count_q;
  logic issue_q;
  logic [2:0] issue_kind_q;
  logic [ISSUE_TAG_W-1:0] issue_tag_q;
  logic cpl_valid;
  logic [NCMD_OP_W-1:0] cpl_op;
  logic [NTAG_W-1:0] cpl_tag;
  logic cpl_suspended;
  logic data_done_q;
  logic start_seen_q;
  logic program_seen_q;
  wire unused_lat_valid;
  wire [HIST_LAT_W-1:0] unused_lat_cycles;
  logic program_out_q;
  wire queue_program = queue_program_in && !program_out_q;

  wire [BLK_W-1:0] unused_retry_block;
  wire [PAGE_W-1:0] unused_retry_page;
  wire [FRAMES_PER_PAIR-1:0] unused_retry_fmask;
  wire [NCMD_RETRY_W-1:0] unused_retry_level;
  wire unused_retry_host;
  wire [NTAG_W-1:0] unused_retry_tag;
  wire [1:0] unused_slot_live;
  wire [2*NTAG_W-1:0] unused_slot_tag;
  wire [2*NCMD_RETRY_W-1:0] unused_slot_level;
  wire [2*BLK_W-1:0] unused_slot_block;
  wire [2*PAGE_W-1:0] unused_slot_page;
  wire unused_program_source;
  wire [NTAG_W-1:0] unused_program_tag;
  wire [NTAG_W-1:0] unused_erase_tag;
  wire unused_resume_erase;
  wire unused_want_host;

  iol_sched_die #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_min_run(16'(MIN_RUN)),
      .pwr_stop(1'b0),
      .queue_host(host_count_q != '0),
      .queue_host_count(host_count_q),
      .queue_background(queue_background),
      .queue_program(queue_program),
      .queue_erase(queue_erase),
      .want_valid(want_valid),
      .want_kind(want_kind),
      .want_host(unused_want_host),
      .issue_valid(issue_q),
      .issue_kind(issue_kind_q),
      .issue_block('0),
      .issue_page('0),
      .issue_fmask(8'h01),
      .issue_tag({5'd0, issue_tag_q}),
      .issue_source(1'b0),
      .retry_block(unused_retry_block),
      .retry_page(unused_retry_page),
      .retry_fmask(unused_retry_fmask),
      .retry_level(unused_retry_level),
      .retry_host(unused_retry_host),
      .retry_tag(unused_retry_tag),
      .slot_live(unused_slot_live),
      .slot_tag(unused_slot_tag),
      .slot_level(unused_slot_level),
      .slot_block(unused_slot_block),
      .slot_page(unused_slot_page),
      .drop_valid(1'b0),
      .drop_slot(1'b0),
      .drop_frame('0),
      .cpl_valid(cpl_valid),
      .cpl_op(cpl_op),
      .cpl_tag(cpl_tag),
      .cpl_suspended(cpl_suspended),
      .data_done(data_done_q),
      .start_seen(start_seen_q),
      .program_seen(program_seen_q),
      .read_seen(1'b0),
      .read_seen_tag('0),
      .read_end_seen(1'b0),
      .read_end_tag('0),
      .lat_valid(unused_lat_valid),
      .lat_cycles(unused_lat_cycles),
      .program_source(unused_program_source),
      .program_tag(unused_program_tag),
      .erase_tag(unused_erase_tag),
      .resume_erase(unused_resume_erase)
  );

  // Choose the die within CHANNEL_WAIT cycles, then issue one cycle later
  logic [TIME_W-1:0] grant_wait_q;
  wire choose = want_valid && !issue_q && grant_in;

  always_comb begin
    if (rst_n && want_valid && !issue_q && due(grant_wait_q, CHANNEL_WAIT)) begin
      assume (grant_in);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      issue_kind_q <= KIND_SUSPEND;
      issue_tag_q <= '0;
      grant_wait_q <= '0;
    end else begin
      issue_q <= choose;
      issue_kind_q <= want_kind;
      if (issue_q) begin
        issue_tag_q <= issue_tag_q + 1'b1;
      end
      grant_wait_q <= (want_valid && !issue_q && !choose) ? step(grant_wait_q) : '0;
    end
  end

  // Take the channel queue head within CHANNEL_WAIT cycles
  localparam int CMDQ = 4;
  logic [2:0] cmdq_kind_q[CMDQ];
  logic [ISSUE_TAG_W-1:0] cmdq_tag_q[CMDQ];
  logic [2:0] cmdq_count_q;
  logic [TIME_W-1:0] head_age_q;
  wire head_valid = cmdq_count_q != '0;
  wire take = head_valid && take_in;
  wire [2:0] head_kind = cmdq_kind_q[0];
  wire [ISSUE_TAG_W-1:0] head_tag = cmdq_tag_q[0];
  wire [1:0] tail_slot = take ? cmdq_count_q[1:0] - 1'b1 : cmdq_count_q[1:0];

  always_comb begin
    if (rst_n && head_valid && due(head_age_q, CHANNEL_WAIT)) begin
      assume (take_in);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmdq_count_q <= '0;
      head_age_q   <= '0;
    end else begin
      head_age_q <= take || !head_valid ? '0 : step(head_age_q);
      if (take) begin
        for (int i = 0; i < CMDQ - 1; i++) begin
          cmdq_kind_q[i] <= cmdq_kind_q[i+1];
          cmdq_tag_q[i]  <= cmdq_tag_q[i+1];
        end
      end
      if (issue_q) begin
        cmdq_kind_q[tail_slot] <= issue_kind_q;
        cmdq_tag_q[tail_slot]  <= issue_tag_q;
      end
      cmdq_count_q <= cmdq_count_q + issue_q - take;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (cmdq_count_q <= 3'(CMDQ));
    end
  end

  // Answer reads and suspends in time, programs and erases at will
  logic [1:0] read_busy_q;
  logic [ISSUE_TAG_W-1:0] read_tag_q[2];
  logic [TIME_W-1:0] read_age_q[2];
  logic suspend_busy_q;
  logic [TIME_W-1:0] suspend_age_q;
  logic array_run_q;
  logic array_held_q;
  logic [NCMD_OP_W-1:0] array_op_q;

  wire [1:0] read_fire = read_busy_q & (read_done_in | {due(
      read_age_q[1], READ_TIME
  ), due(
      read_age_q[0], READ_TIME
  )});
  wire suspend_fire = suspend_busy_q && (suspend_done_in || due(suspend_age_q, SUSPEND_TIME));
  wire array_fire = array_run_q && array_done_in;
  wire read_take = take && (head_kind == KIND_HREAD || head_kind == KIND_BREAD);

  always_comb begin
    cpl_valid = 1'b0;
    cpl_op = NOP_READ;
    cpl_tag = '0;
    cpl_suspended = 1'b0;
    if (suspend_fire) begin
      cpl_valid = 1'b1;
      cpl_op = NOP_SUSPEND;
      cpl_suspended = array_run_q;
    end else if (read_fire[0]) begin
      cpl_valid = 1'b1;
      cpl_tag   = {5'd0, read_tag_q[0]};
    end else if (read_fire[1]) begin
      cpl_valid = 1'b1;
      cpl_tag   = {5'd0, read_tag_q[1]};
    end else if (array_fire) begin
      cpl_valid = 1'b1;
      cpl_op = array_op_q;
    end
  end

  wire suspend_out = suspend_fire;
  wire read0_out = !suspend_fire && read_fire[0];
  wire read1_out = !suspend_fire && !read_fire[0] && read_fire[1];
  wire array_out = !suspend_fire && !(|read_fire) && array_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy_q <= '0;
      suspend_busy_q <= 1'b0;
      array_run_q <= 1'b0;
      array_held_q <= 1'b0;
      array_op_q <= NOP_PROGRAM;
      data_done_q <= 1'b0;
      start_seen_q <= 1'b0;
      program_seen_q <= 1'b0;
      program_out_q <= 1'b0;
      read_age_q[0] <= '0;
      read_age_q[1] <= '0;
      suspend_age_q <= '0;
    end else begin
      data_done_q  <= take && head_kind == KIND_PROGRAM;
      start_seen_q <= take && (head_kind == KIND_ERASE || head_kind == KIND_RESUME);
      program_seen_q <= take && head_kind == KIND_PROGRAM;
      for (int r = 0; r < 2; r++) begin
        read_age_q[r] <= read_busy_q[r] ? step(read_age_q[r]) : '0;
      end
      suspend_age_q <= suspend_busy_q ? step(suspend_age_q) : '0;
      if (read0_out) begin
        read_busy_q[0] <= 1'b0;
      end
      if (read1_out) begin
        read_busy_q[1] <= 1'b0;
      end
      if (read_take) begin
        if (!read_busy_q[0] || read0_out) begin
          read_busy_q[0] <= 1'b1;
          read_tag_q[0]  <= head_tag;
          read_age_q[0]  <= '0;
        end else begin
          read_busy_q[1] <= 1'b1;
          read_tag_q[1]  <= head_tag;
          read_age_q[1]  <= '0;
        end
      end
      if (suspend_out) begin
        suspend_busy_q <= 1'b0;
        if (array_run_q) begin
          array_run_q  <= 1'b0;
          array_held_q <= 1'b1;
        end
      end
      if (array_out) begin
        array_run_q <= 1'b0;
        if (array_op_q == NOP_PROGRAM || (array_op_q == NOP_RESUME && program_out_q)) begin
          program_out_q <= 1'b0;
        end
      end
      if (take) begin
        case (head_kind)
          KIND_SUSPEND: begin
            suspend_busy_q <= 1'b1;
            suspend_age_q  <= '0;
          end
          KIND_RESUME: begin
            array_run_q  <= array_held_q;
            array_held_q <= 1'b0;
            array_op_q   <= NOP_RESUME;
          end
          KIND_PROGRAM: begin
            array_run_q <= 1'b1;
            array_op_q  <= NOP_PROGRAM;
          end
          KIND_ERASE: begin
            array_run_q <= 1'b1;
            array_op_q  <= NOP_ERASE;
          end
          default: begin
          end
        endcase
      end
      if (issue_q && issue_kind_q == KIND_PROGRAM) begin
        program_out_q <= 1'b1;
      end
    end
  end

  // Check the commands the die receives
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(read_take && read_busy_q[0] && read_busy_q[1] && !read0_out && !read1_out));
      assert (!(take && (head_kind == KIND_PROGRAM || head_kind == KIND_ERASE) &&
                (array_run_q || array_held_q)));
    end
  end

  // Track the host queue, oldest first
  logic tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [AGE_W-1:0] age_q;
  wire host_issue = issue_q && issue_kind_q == KIND_HREAD;
  wire arrive = host_arrive || track_arrive;

  always_comb begin
    if (rst_n) begin
      assume (!(host_arrive && track_arrive));
      assume (!arrive || host_count_q < COUNT_MAX);
      assume (!track_arrive || (!tracking_q && host_count_q <= AHEAD_MAX));
    end else begin
      assume (!arrive);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_count_q <= '0;
      tracking_q <= 1'b0;
      ahead_q <= '0;
      age_q <= '0;
    end else begin
      host_count_q <= host_count_q + arrive - host_issue;
      if (tracking_q) begin
        age_q <= (age_q == '1) ? age_q : age_q + 1'b1;
        if (host_issue) begin
          if (ahead_q == '0) begin
            tracking_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
      if (track_arrive) begin
        tracking_q <= 1'b1;
        ahead_q <= host_count_q - host_issue;
        age_q <= '0;
      end
    end
  end

  // Reach a late issue after a suspension
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (host_issue && tracking_q && ahead_q == '0 && age_q >= AGE_W'(BOUND - 8));
    end
  end

  // Check the issue bound
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!host_issue || host_count_q != '0);
      assert (!tracking_q || age_q <= AGE_MAX);
    end
  end

endmodule
