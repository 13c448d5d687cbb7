// Scheduler packet routing and error log

module iol_sched_route (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_first,
    in_client,
    in_beat,
    out_valid,
    out_ready,
    out_beat,
    err_in_valid,
    err_in_ready,
    err_in_code,
    err_in_info,
    err_valid,
    err_code,
    err_info
);

  parameter NUM_CH = 4;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam CH_W = $clog2(NUM_CH);
  localparam CLIENTS = 4;
  localparam CLIENT_W = 2;
  localparam RD_BEAT_W = DATA_W + 1 + NRD_USER_W;

  input clk;
  input rst_n;

  input [NUM_CH-1:0] in_valid;
  output [NUM_CH-1:0] in_ready;
  input [NUM_CH-1:0] in_first;
  input [NUM_CH*CLIENT_W-1:0] in_client;
  input [NUM_CH*RD_BEAT_W-1:0] in_beat;

  output [CLIENTS-1:0] out_valid;
  input [CLIENTS-1:0] out_ready;
  output [CLIENTS*RD_BEAT_W-1:0] out_beat;

  input [NUM_CH-1:0] err_in_valid;
  output [NUM_CH-1:0] err_in_ready;
  input [NUM_CH*ERR_CODE_W-1:0] err_in_code;
  input [NUM_CH*ERR_INFO_W-1:0] err_in_info;

  output err_valid;
  output [ERR_CODE_W-1:0] err_code;
  output [ERR_INFO_W-1:0] err_info;

  // Route packets to their clients, one channel per client at a time
  wire [CLIENTS-1:0] client_in_ready;
  wire [CLIENTS-1:0] client_in_valid;
  wire [CLIENTS*RD_BEAT_W-1:0] client_in_beat;
  wire [CLIENTS*NUM_CH-1:0] client_owns;
  genvar g;
  genvar k;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : g_client
      reg busy_q;
      reg [CH_W-1:0] owner_q;
      wire [NUM_CH-1:0] start;
      wire [NUM_CH-1:0] start_grant;
      for (k = 0; k < NUM_CH; k = k + 1) begin : g_start
        assign start[k] = !busy_q && in_valid[k] && in_first[k] &&
            (in_client[k*CLIENT_W+:CLIENT_W] == g);
        assign client_owns[g*NUM_CH+k] = busy_q && (owner_q == k) &&
            (in_client[k*CLIENT_W+:CLIENT_W] == g);
      end
      iol_rr_arb #(
          .N(NUM_CH)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(start),
          .advance(1'b1),
          .grant(start_grant)
      );

      reg [CH_W-1:0] start_index;
      integer i;
      always @(*) begin
        start_index = {CH_W{1'b0}};
        for (i = 0; i < NUM_CH; i = i + 1) begin
          if (start_grant[i]) begin
            start_index = start_index | i[CH_W-1:0];
          end
        end
      end

      wire [RD_BEAT_W-1:0] owner_beat = in_beat[owner_q*RD_BEAT_W+:RD_BEAT_W];
      assign client_in_valid[g] = |(client_owns[g*NUM_CH+:NUM_CH] & in_valid);
      assign client_in_beat[g*RD_BEAT_W+:RD_BEAT_W] = owner_beat;
      wire end_packet = client_in_valid[g] && client_in_ready[g] && owner_beat[DATA_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q  <= 1'b0;
          owner_q <= {CH_W{1'b0}};
        end else if (!busy_q) begin
          if (|start) begin
            busy_q  <= 1'b1;
            owner_q <= start_index;
          end
        end else if (end_packet) begin
          busy_q <= 1'b0;
        end
      end

      iol_skid #(
          .WIDTH(RD_BEAT_W)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(client_in_valid[g]),
          .in_ready(client_in_ready[g]),
          .in_data(client_in_beat[g*RD_BEAT_W+:RD_BEAT_W]),
          .out_valid(out_valid[g]),
          .out_ready(out_ready[g]),
          .out_data(out_beat[g*RD_BEAT_W+:RD_BEAT_W])
      );
    end

    for (k = 0; k < NUM_CH; k = k + 1) begin : g_ready
      reg ready_c;
      integer i;
      always @(*) begin
        ready_c = 1'b0;
        for (i = 0; i < CLIENTS; i = i + 1) begin
          if (client_owns[i*NUM_CH+k] && client_in_ready[i]) begin
            ready_c = 1'b1;
          end
        end
      end
      assign in_ready[k] = ready_c;
    end
  endgenerate

  // Error log, one entry per cycle
  iol_rr_arb #(
      .N(NUM_CH)
  ) u_err_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(err_in_valid),
      .advance(1'b1),
      .grant(err_in_ready)
  );

  integer p;
  reg [ERR_CODE_W-1:0] err_code_pick;
  reg [ERR_INFO_W-1:0] err_info_pick;
  always @(*) begin
    err_code_pick = {ERR_CODE_W{1'b0}};
    err_info_pick = {ERR_INFO_W{1'b0}};
    for (p = 0; p < NUM_CH; p = p + 1) begin
      if (err_in_ready[p]) begin
        err_code_pick = err_code_pick | err_in_code[p*ERR_CODE_W+:ERR_CODE_W];
        err_info_pick = err_info_pick | err_in_info[p*ERR_INFO_W+:ERR_INFO_W];
      end
    end
  end

  reg err_valid_q;
  reg [ERR_CODE_W-1:0] err_code_q;
  reg [ERR_INFO_W-1:0] err_info_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= |err_in_valid;
    end
  end

  always @(posedge clk) begin
    err_code_q <= err_code_pick;
    err_info_q <= err_info_pick;
  end

  assign err_valid = err_valid_q;
  assign err_code  = err_code_q;
  assign err_info  = err_info_q;

endmodule
