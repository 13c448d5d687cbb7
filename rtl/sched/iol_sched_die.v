// Scheduler die state

module iol_sched_die (
    clk,
    rst_n,
    reg_min_run,
    pwr_stop,
    queue_host,
    queue_host_count,
    queue_background,
    queue_program,
    queue_erase,
    want_valid,
    want_kind,
    want_host,
    issue_valid,
    issue_kind,
    issue_block,
    issue_page,
    issue_fmask,
    issue_tag,
    issue_source,
    retry_block,
    retry_page,
    retry_fmask,
    retry_level,
    retry_host,
    retry_tag,
    slot_live,
    slot_tag,
    slot_level,
    slot_block,
    slot_page,
    drop_valid,
    drop_slot,
    drop_frame,
    cpl_valid,
    cpl_op,
    cpl_tag,
    cpl_suspended,
    data_done,
    start_seen,
    program_seen,
    read_seen,
    read_seen_tag,
    read_end_seen,
    read_end_tag,
    lat_valid,
    lat_cycles,
    program_source,
    program_tag,
    erase_tag,
    resume_erase,
    die_idle
);

  parameter COUNT_W = 7;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

  // Command kinds, highest priority first
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_SUSPEND = 3'd0;
  localparam [KIND_W-1:0] KIND_RESUME = 3'd1;
  localparam [KIND_W-1:0] KIND_RETRY = 3'd2;
  localparam [KIND_W-1:0] KIND_HREAD = 3'd3;
  localparam [KIND_W-1:0] KIND_BREAD = 3'd4;
  localparam [KIND_W-1:0] KIND_PROGRAM = 3'd5;
  localparam [KIND_W-1:0] KIND_ERASE = 3'd6;

  localparam SLOTS = 2;
  localparam TIMER_W = 16;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};
  localparam [NCMD_RETRY_W-1:0] LEVEL_ONE = 1;
  localparam [1:0] PCOUNT_ONE = 2'd1;
  localparam [HIST_LAT_W-1:0] LAT_MAX = {HIST_LAT_W{1'b1}};
  localparam [HIST_LAT_W-1:0] LAT_ONE = 1;

  input clk;
  input rst_n;
  input [TIMER_W-1:0] reg_min_run;
  input pwr_stop;

  input queue_host;
  input [COUNT_W-1:0] queue_host_count;
  input queue_background;
  input queue_program;
  input queue_erase;

  output want_valid;
  output [KIND_W-1:0] want_kind;
  output want_host;

  input issue_valid;
  input [KIND_W-1:0] issue_kind;
  input [BLK_W-1:0] issue_block;
  input [PAGE_W-1:0] issue_page;
  input [FRAMES_PER_PAIR-1:0] issue_fmask;
  input [NTAG_W-1:0] issue_tag;
  input issue_source;

  output [BLK_W-1:0] retry_block;
  output [PAGE_W-1:0] retry_page;
  output [FRAMES_PER_PAIR-1:0] retry_fmask;
  output [NCMD_RETRY_W-1:0] retry_level;
  output retry_host;
  output [NTAG_W-1:0] retry_tag;

  output [SLOTS-1:0] slot_live;
  output [SLOTS*NTAG_W-1:0] slot_tag;
  output [SLOTS*NCMD_RETRY_W-1:0] slot_level;
  output [SLOTS*BLK_W-1:0] slot_block;
  output [SLOTS*PAGE_W-1:0] slot_page;

  input drop_valid;
  input drop_slot;
  input [FRAME_IDX_W-1:0] drop_frame;

  input cpl_valid;
  input [NCMD_OP_W-1:0] cpl_op;
  input [NTAG_W-1:0] cpl_tag;
  input cpl_suspended;

  input data_done;
  input start_seen;
  input program_seen;
  input read_seen;
  input [NTAG_W-1:0] read_seen_tag;
  input read_end_seen;
  input [NTAG_W-1:0] read_end_tag;

  output lat_valid;
  output [HIST_LAT_W-1:0] lat_cycles;

  output program_source;
  output [NTAG_W-1:0] program_tag;
  output [NTAG_W-1:0] erase_tag;
  output resume_erase;
  output die_idle;

  // Read slots
  reg [SLOTS-1:0] slot_valid_q;
  reg [SLOTS-1:0] slot_wait_q;
  reg [SLOTS-1:0] slot_host_q;
  reg [SLOTS*NTAG_W-1:0] slot_tag_q;
  reg [SLOTS*BLK_W-1:0] slot_block_q;
  reg [SLOTS*PAGE_W-1:0] slot_page_q;
  reg [SLOTS*FRAMES_PER_PAIR-1:0] slot_fmask_q;
  reg [SLOTS*FRAMES_PER_PAIR-1:0] slot_redo_q;
  reg [SLOTS*NCMD_RETRY_W-1:0] slot_level_q;

  // Array operations: one erase and up to two programs
  reg erase_valid_q;
  reg erase_suspended_q;
  reg [1:0] program_count_q;
  reg [1:0] program_source_q;
  reg [1:0] program_loaded_q;
  reg [2*NTAG_W-1:0] program_tag_q;
  reg [NTAG_W-1:0] erase_tag_q;
  reg program_suspended_q;
  reg suspend_pending_q;
  reg suspend_erase_q;
  reg resume_erase_q;
  reg [TIMER_W-1:0] timer_q;
  reg [COUNT_W-1:0] serve_q;
  reg prefer_array_q;
  reg prefer_erase_q;

  reg [SLOTS-1:0] slot_valid_n;
  reg [SLOTS-1:0] slot_wait_n;
  reg [SLOTS-1:0] slot_host_n;
  reg [SLOTS*NTAG_W-1:0] slot_tag_n;
  reg [SLOTS*BLK_W-1:0] slot_block_n;
  reg [SLOTS*PAGE_W-1:0] slot_page_n;
  reg [SLOTS*FRAMES_PER_PAIR-1:0] slot_fmask_n;
  reg [SLOTS*FRAMES_PER_PAIR-1:0] slot_redo_n;
  reg [SLOTS*NCMD_RETRY_W-1:0] slot_level_n;
  reg erase_valid_n;
  reg erase_suspended_n;
  reg [1:0] program_count_n;
  reg [1:0] program_source_n;
  reg [1:0] program_loaded_n;
  reg [2*NTAG_W-1:0] program_tag_n;
  reg [NTAG_W-1:0] erase_tag_n;
  reg program_suspended_n;
  reg suspend_pending_n;
  reg suspend_erase_n;
  reg resume_erase_n;
  reg timer_clear;
  reg [COUNT_W-1:0] serve_n;
  reg prefer_array_n;
  reg prefer_erase_n;

  // Slot summaries
  wire [SLOTS-1:0] slot_out = slot_valid_q & ~slot_wait_q;
  wire [SLOTS-1:0] slot_redo = slot_valid_q & slot_wait_q;
  wire any_out = |slot_out;
  wire any_host_slot = |(slot_valid_q & slot_host_q);
  wire free_slot = ~&slot_valid_q;
  wire free_index = slot_valid_q[0];
  wire redo_any = |slot_redo;

  // Retry a host slot first, because a background retry must not run on a suspended die
  wire [SLOTS-1:0] redo_host_mask = slot_redo & slot_host_q;
  wire redo_host = |redo_host_mask;
  wire redo_index = redo_host ? ~redo_host_mask[0] : ~slot_redo[0];

  // Array summaries
  wire program_any = (program_count_q != 2'd0);
  wire program_running = program_any && !program_suspended_q;
  wire program_started = program_running && program_loaded_q[0] && !erase_valid_q;
  // The first run of a program is counted from the channel taking its command, so
  // that a host read arriving while the page data moves waits at most the minimum
  // run or the transfer. Every resumed run is pure array time and gets the whole
  // minimum.
  wire program_counted = program_running && !erase_valid_q;
  wire erase_running = erase_valid_q && !erase_suspended_q;
  wire array_busy = erase_running || program_running || suspend_pending_q;
  wire array_idle = !erase_valid_q && !program_any && !suspend_pending_q;

  // Count programs issued whose command the channel has not yet taken. A program is suspended
  // only when there is none, because the die runs its commands in order and takes no program
  // while one is suspended, so a program command landing behind the suspend would hold the
  // resume behind it for ever.
  reg [1:0] unsent_q;
  wire program_issue = issue_valid && (issue_kind == KIND_PROGRAM);
  wire program_unsent = (unsent_q != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_q <= 2'd0;
    end else if (program_issue && !program_seen) begin
      unsent_q <= unsent_q + 2'd1;
    end else if (!program_issue && program_seen && program_unsent) begin
      unsent_q <= unsent_q - 2'd1;
    end
  end

  // Suspend and resume
  wire timer_done = (timer_q >= reg_min_run);
  wire host_waiting = queue_host || (redo_any && redo_host);
  wire suspend_host = !pwr_stop && host_waiting && !suspend_pending_q &&
      (erase_running || (program_started && !program_unsent)) && timer_done;
  wire suspend_power = pwr_stop && erase_running && !suspend_pending_q;
  wire want_suspend = suspend_host || suspend_power;
  wire serve_left = (serve_q != {COUNT_W{1'b0}});
  wire hosts_served = (!queue_host || !serve_left) && !any_host_slot;
  wire resume_program = program_suspended_q && !suspend_pending_q && (pwr_stop || hosts_served);
  wire resume_erase_ok = erase_suspended_q && !pwr_stop && !program_any &&
      !suspend_pending_q && hosts_served;
  wire want_resume = resume_program || resume_erase_ok;

  // Reads run on an idle die, host reads also on a suspended one. A suspension serves
  // only the host reads that waited when it began, so the operation cannot starve.
  // After pwr_stop reads keep running on a die whose erase is parked, because the
  // drain waits for the fills and hole reads already queued.
  wire host_path = !array_busy;
  wire suspended_any = erase_suspended_q || program_suspended_q;
  wire want_host_retry = host_path && redo_any && redo_host;
  wire want_host_read = host_path && queue_host && free_slot &&
      (!suspended_any || serve_left || pwr_stop);
  // A background read takes only one slot, so a host read always finds the other
  wire back_path = pwr_stop ? !array_busy && !program_any : array_idle;
  wire any_back_slot = |(slot_valid_q & ~slot_host_q);
  wire want_back_retry = back_path && redo_any && !redo_host;
  wire want_back_read = back_path && queue_background && free_slot && !any_back_slot;
  wire want_back = want_back_retry || want_back_read;

  // Programs and erases. In normal operation a die takes its next program only after
  // the last one has completed, because a program queued behind another at power_fail
  // would add a whole tPROG to the drain. After pwr_stop the drain's own programs go
  // in as a cache program behind the one in the array, so the image stream starts at once.
  wire program_room = !program_any || (pwr_stop && (program_count_q == PCOUNT_ONE) && !queue_host);
  wire erase_allows = !erase_valid_q || (pwr_stop && erase_suspended_q);
  wire want_program = queue_program && !suspend_pending_q && !program_suspended_q && !redo_host &&
      !any_out && program_room && erase_allows;
  wire want_erase = queue_erase && !pwr_stop && array_idle && !any_out;
  wire want_array = want_program || want_erase;

  // Pick this die's next command
  reg want_valid_c;
  reg [KIND_W-1:0] want_kind_c;
  reg want_host_c;
  always @(*) begin
    want_valid_c = 1'b1;
    want_host_c  = 1'b0;
    want_kind_c  = KIND_SUSPEND;
    if (want_suspend) begin
      want_host_c = 1'b1;
    end else if (want_resume) begin
      want_kind_c = KIND_RESUME;
    end else if (want_host_retry) begin
      want_kind_c = KIND_RETRY;
      want_host_c = 1'b1;
    end else if (want_host_read) begin
      want_kind_c = KIND_HREAD;
      want_host_c = 1'b1;
    end else if (want_array && (prefer_array_q || !want_back)) begin
      if (want_program && (!prefer_erase_q || !want_erase)) begin
        want_kind_c = KIND_PROGRAM;
      end else begin
        want_kind_c = KIND_ERASE;
      end
    end else if (want_back_retry) begin
      want_kind_c = KIND_RETRY;
    end else if (want_back_read) begin
      want_kind_c = KIND_BREAD;
    end else begin
      want_valid_c = 1'b0;
    end
  end

  // Next state
  integer s;
  reg cpl_read;
  reg cpl_program;
  reg cpl_erase;
  reg [SLOTS-1:0] cpl_hit;
  always @(*) begin
    slot_valid_n = slot_valid_q;
    slot_wait_n = slot_wait_q;
    slot_host_n = slot_host_q;
    slot_tag_n = slot_tag_q;
    slot_block_n = slot_block_q;
    slot_page_n = slot_page_q;
    slot_fmask_n = slot_fmask_q;
    slot_redo_n = slot_redo_q;
    slot_level_n = slot_level_q;
    erase_valid_n = erase_valid_q;
    erase_suspended_n = erase_suspended_q;
    program_count_n = program_count_q;
    program_source_n = program_source_q;
    program_loaded_n = program_loaded_q;
    program_tag_n = program_tag_q;
    erase_tag_n = erase_tag_q;
    program_suspended_n = program_suspended_q;
    suspend_pending_n = suspend_pending_q;
    suspend_erase_n = suspend_erase_q;
    resume_erase_n = resume_erase_q;
    prefer_array_n = prefer_array_q;
    prefer_erase_n = prefer_erase_q;
    serve_n = serve_q;
    timer_clear = 1'b0;

    // Decode the completion
    cpl_read = cpl_valid && (cpl_op == NOP_READ);
    cpl_program = cpl_valid && ((cpl_op == NOP_PROGRAM) ||
        ((cpl_op == NOP_RESUME) && !resume_erase_q));
    cpl_erase = cpl_valid && ((cpl_op == NOP_ERASE) || ((cpl_op == NOP_RESUME) && resume_erase_q));
    for (s = 0; s < SLOTS; s = s + 1) begin
      cpl_hit[s] = cpl_read && slot_out[s] && (slot_tag_q[s*NTAG_W+:NTAG_W] == cpl_tag);
    end
    if (cpl_hit[0]) begin
      cpl_hit[1] = 1'b0;
    end

    // Mark dropped frames for another try
    if (drop_valid) begin
      slot_redo_n[drop_slot*FRAMES_PER_PAIR+drop_frame] = 1'b1;
    end

    // Finish or requeue a read
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (cpl_hit[s]) begin
        if (slot_redo_n[s*FRAMES_PER_PAIR+:FRAMES_PER_PAIR] != {FRAMES_PER_PAIR{1'b0}}) begin
          slot_wait_n[s] = 1'b1;
          slot_fmask_n[s*FRAMES_PER_PAIR+:FRAMES_PER_PAIR] =
              slot_redo_n[s*FRAMES_PER_PAIR+:FRAMES_PER_PAIR];
          slot_redo_n[s*FRAMES_PER_PAIR+:FRAMES_PER_PAIR] = {FRAMES_PER_PAIR{1'b0}};
          slot_level_n[s*NCMD_RETRY_W+:NCMD_RETRY_W] =
              slot_level_q[s*NCMD_RETRY_W+:NCMD_RETRY_W] + LEVEL_ONE;
        end else begin
          slot_valid_n[s] = 1'b0;
        end
      end
    end

    // Retire a program
    if (cpl_program && program_any) begin
      program_count_n = program_count_q - 2'd1;
      program_source_n = {1'b0, program_source_q[1]};
      program_loaded_n = {1'b0, program_loaded_q[1]};
      program_tag_n = {{NTAG_W{1'b0}}, program_tag_q[NTAG_W+:NTAG_W]};
      program_suspended_n = 1'b0;
      timer_clear = 1'b1;
    end

    // Retire an erase
    if (cpl_erase) begin
      erase_valid_n = 1'b0;
      erase_suspended_n = 1'b0;
    end

    // Take the suspend answer
    if (cpl_valid && (cpl_op == NOP_SUSPEND)) begin
      suspend_pending_n = 1'b0;
      if (cpl_suspended) begin
        serve_n = queue_host_count;
        if (suspend_erase_q) begin
          erase_suspended_n = erase_valid_n;
        end else begin
          program_suspended_n = (program_count_n != 2'd0);
        end
      end
    end

    // Note program data on the channel, oldest unloaded first
    if (data_done) begin
      if ((program_count_n != 2'd0) && !program_loaded_n[0]) begin
        program_loaded_n[0] = 1'b1;
      end else begin
        program_loaded_n[1] = 1'b1;
      end
    end

    // Restart the run when an erase or resume reaches the channel, because the die
    // starts it there and not when it was queued
    if (start_seen) begin
      timer_clear = 1'b1;
    end

    // Start the first run of the only program when the channel takes its command
    if (program_seen && (program_count_q == PCOUNT_ONE)) begin
      timer_clear = 1'b1;
    end

    // Commit the issued command
    if (issue_valid) begin
      case (issue_kind)
        KIND_SUSPEND: begin
          suspend_pending_n = 1'b1;
          suspend_erase_n   = erase_running;
        end
        KIND_RESUME: begin
          timer_clear = 1'b1;
          serve_n = {COUNT_W{1'b0}};
          if (program_suspended_q) begin
            program_suspended_n = 1'b0;
            resume_erase_n = 1'b0;
          end else begin
            erase_suspended_n = 1'b0;
            resume_erase_n = 1'b1;
          end
        end
        KIND_RETRY: begin
          slot_wait_n[redo_index] = 1'b0;
          if (!slot_host_q[redo_index]) begin
            prefer_array_n = 1'b1;
          end
        end
        KIND_HREAD, KIND_BREAD: begin
          if ((issue_kind == KIND_HREAD) && serve_left) begin
            serve_n = serve_q - 1'b1;
          end
          slot_valid_n[free_index] = 1'b1;
          slot_wait_n[free_index] = 1'b0;
          slot_host_n[free_index] = (issue_kind == KIND_HREAD);
          slot_tag_n[free_index*NTAG_W+:NTAG_W] = issue_tag;
          slot_block_n[free_index*BLK_W+:BLK_W] = issue_block;
          slot_page_n[free_index*PAGE_W+:PAGE_W] = issue_page;
          slot_fmask_n[free_index*FRAMES_PER_PAIR+:FRAMES_PER_PAIR] = issue_fmask;
          slot_redo_n[free_index*FRAMES_PER_PAIR+:FRAMES_PER_PAIR] = {FRAMES_PER_PAIR{1'b0}};
          slot_level_n[free_index*NCMD_RETRY_W+:NCMD_RETRY_W] = {NCMD_RETRY_W{1'b0}};
          if (issue_kind == KIND_BREAD) begin
            prefer_array_n = 1'b1;
          end
        end
        KIND_PROGRAM: begin
          prefer_array_n = 1'b0;
          prefer_erase_n = 1'b1;
          if (program_count_n == 2'd0) begin
            program_source_n[0] = issue_source;
            program_loaded_n[0] = 1'b0;
            program_tag_n[0+:NTAG_W] = issue_tag;
          end else begin
            program_source_n[1] = issue_source;
            program_loaded_n[1] = 1'b0;
            program_tag_n[NTAG_W+:NTAG_W] = issue_tag;
          end
          program_count_n = program_count_n + 2'd1;
        end
        default: begin
          prefer_array_n = 1'b0;
          prefer_erase_n = 1'b0;
          erase_valid_n = 1'b1;
          erase_suspended_n = 1'b0;
          erase_tag_n = issue_tag;
          timer_clear = 1'b1;
        end
      endcase
    end
  end

  // Register state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {SLOTS{1'b0}};
      slot_wait_q <= {SLOTS{1'b0}};
      slot_redo_q <= {SLOTS * FRAMES_PER_PAIR{1'b0}};
      slot_level_q <= {SLOTS * NCMD_RETRY_W{1'b0}};
      slot_host_q <= {SLOTS{1'b0}};
      erase_valid_q <= 1'b0;
      erase_suspended_q <= 1'b0;
      program_count_q <= 2'd0;
      program_source_q <= 2'd0;
      program_loaded_q <= 2'd0;
      program_suspended_q <= 1'b0;
      suspend_pending_q <= 1'b0;
      suspend_erase_q <= 1'b0;
      resume_erase_q <= 1'b0;
      timer_q <= {TIMER_W{1'b0}};
      serve_q <= {COUNT_W{1'b0}};
      prefer_array_q <= 1'b0;
      prefer_erase_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_n;
      slot_wait_q <= slot_wait_n;
      slot_redo_q <= slot_redo_n;
      slot_level_q <= slot_level_n;
      slot_host_q <= slot_host_n;
      erase_valid_q <= erase_valid_n;
      erase_suspended_q <= erase_suspended_n;
      program_count_q <= program_count_n;
      program_source_q <= program_source_n;
      program_loaded_q <= program_loaded_n;
      program_suspended_q <= program_suspended_n;
      suspend_pending_q <= suspend_pending_n;
      suspend_erase_q <= suspend_erase_n;
      resume_erase_q <= resume_erase_n;
      prefer_array_q <= prefer_array_n;
      prefer_erase_q <= prefer_erase_n;
      serve_q <= serve_n;
      if (timer_clear) begin
        timer_q <= {TIMER_W{1'b0}};
      end else if ((erase_running || program_counted) && (timer_q != TIMER_MAX)) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // Slot fields
  always @(posedge clk) begin
    slot_tag_q <= slot_tag_n;
    slot_block_q <= slot_block_n;
    slot_page_q <= slot_page_n;
    slot_fmask_q <= slot_fmask_n;
    program_tag_q <= program_tag_n;
    erase_tag_q <= erase_tag_n;
  end

  // Time each read command from the channel taking it to its completion handshake.
  // Both events arrive one cycle late, so the count starts at one.
  reg [SLOTS*HIST_LAT_W-1:0] lat_q;
  reg [SLOTS-1:0] lat_run_q;
  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_q <= {SLOTS * HIST_LAT_W{1'b0}};
      lat_run_q <= {SLOTS{1'b0}};
    end else begin
      for (l = 0; l < SLOTS; l = l + 1) begin
        if (read_seen && slot_valid_q[l] && (slot_tag_q[l*NTAG_W+:NTAG_W] == read_seen_tag)) begin
          lat_q[l*HIST_LAT_W+:HIST_LAT_W] <= LAT_ONE;
          lat_run_q[l] <= 1'b1;
        end else if (read_end_seen && lat_run_q[l] &&
                     (slot_tag_q[l*NTAG_W+:NTAG_W] == read_end_tag)) begin
          lat_run_q[l] <= 1'b0;
        end else if (lat_run_q[l] && (lat_q[l*HIST_LAT_W+:HIST_LAT_W] != LAT_MAX)) begin
          lat_q[l*HIST_LAT_W+:HIST_LAT_W] <= lat_q[l*HIST_LAT_W+:HIST_LAT_W] + LAT_ONE;
        end
      end
    end
  end

  assign lat_valid = |cpl_hit;
  assign lat_cycles = cpl_hit[1] ? lat_q[HIST_LAT_W+:HIST_LAT_W] : lat_q[0+:HIST_LAT_W];

  assign want_valid = want_valid_c;
  assign want_kind = want_kind_c;
  assign want_host = want_host_c;

  assign retry_block = slot_block_q[redo_index*BLK_W+:BLK_W];
  assign retry_page = slot_page_q[redo_index*PAGE_W+:PAGE_W];
  assign retry_fmask = slot_fmask_q[redo_index*FRAMES_PER_PAIR+:FRAMES_PER_PAIR];
  assign retry_level = slot_level_q[redo_index*NCMD_RETRY_W+:NCMD_RETRY_W];
  assign retry_host = redo_host;
  assign retry_tag = slot_tag_q[redo_index*NTAG_W+:NTAG_W];

  assign slot_live = slot_out;
  assign slot_tag = slot_tag_q;
  assign slot_level = slot_level_q;
  assign slot_block = slot_block_q;
  assign slot_page = slot_page_q;

  assign program_source = program_source_q[0];
  assign program_tag = program_tag_q[0+:NTAG_W];
  assign erase_tag = erase_tag_q;
  assign resume_erase = resume_erase_q;

  // Report a die that would take a program at once
  reg die_idle_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      die_idle_q <= 1'b0;
    end else begin
      die_idle_q <= !program_any && !suspend_pending_q && !erase_running &&
          (slot_valid_q == {SLOTS{1'b0}}) && !queue_host && !queue_background && !queue_program;
    end
  end

  assign die_idle = die_idle_q;

endmodule
