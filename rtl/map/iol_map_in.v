// Mapping client grant

module iol_map_in (
    clk,
    rst_n,
    map_ready,
    // client ports
    port_valid,
    port_op,
    port_ready,
    // accepted operations in order
    in_valid,
    in_head,
    in_pop,
    // resources for operations not yet resolved
    park_free,
    regs_free,
    bg_regs_free,
    resolve,
    resolve_bg
);

  parameter OP_W = 165;
  parameter PCOUNT_W = 6;
  parameter RCOUNT_W = 5;

  localparam NCLIENT = 4;
  localparam CLIENT_W = 2;
  localparam [CLIENT_W-1:0] CLIENT_MIS = 2'd0;
  localparam PARK_W = CLIENT_W + OP_W;
  localparam IN_DEPTH = 4;
  localparam IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam UNRES_W = 4;
  localparam [IN_COUNT_W-1:0] IN_LIMIT = IN_DEPTH;
  localparam [1:0] SKIP_LIMIT = 2'd3;

  input clk;
  input rst_n;
  input map_ready;

  input [NCLIENT-1:0] port_valid;
  input [NCLIENT*OP_W-1:0] port_op;
  output [NCLIENT-1:0] port_ready;

  output in_valid;
  output [PARK_W-1:0] in_head;
  input in_pop;

  input [PCOUNT_W-1:0] park_free;
  input [RCOUNT_W-1:0] regs_free;
  input [RCOUNT_W-1:0] bg_regs_free;
  input resolve;
  input resolve_bg;

  // Accept from the granted client
  reg [NCLIENT-1:0] grant_q;
  wire [NCLIENT-1:0] port_take = port_valid & grant_q;
  wire take = |port_take;
  wire take_bg = |port_take[NCLIENT-1:1];
  reg [CLIENT_W-1:0] take_client;
  integer take_index;

  always @(*) begin
    take_client = CLIENT_MIS;
    for (take_index = 1; take_index < NCLIENT; take_index = take_index + 1) begin
      if (grant_q[take_index]) begin
        take_client = take_index[CLIENT_W-1:0];
      end
    end
  end

  assign port_ready = grant_q;

  wire in_ready;
  wire [IN_COUNT_W-1:0] in_count;

  iol_fifo #(
      .WIDTH(PARK_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(in_ready),
      .in_data({take_client, port_op[take_client*OP_W+:OP_W]}),
      .out_valid(in_valid),
      .out_ready(in_pop),
      .out_data(in_head),
      .count(in_count)
  );

  // Every accepted operation holds a park entry and a miss register until it
  // resolves, so the execute stage never finds either one missing.
  reg [UNRES_W-1:0] unres_q;
  reg [UNRES_W-1:0] unres_bg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unres_q    <= {UNRES_W{1'b0}};
      unres_bg_q <= {UNRES_W{1'b0}};
    end else begin
      unres_q <= unres_q + {{(UNRES_W - 1) {1'b0}}, take} - {{(UNRES_W - 1) {1'b0}}, resolve};
      unres_bg_q <= unres_bg_q + {{(UNRES_W - 1) {1'b0}}, take_bg} -
          {{(UNRES_W - 1) {1'b0}}, resolve_bg};
    end
  end

  wire [UNRES_W-1:0] unres_after = unres_q + {{(UNRES_W - 1) {1'b0}}, take};
  wire [UNRES_W-1:0] unres_bg_after = unres_bg_q + {{(UNRES_W - 1) {1'b0}}, take_bg};
  wire room_fifo = ({1'b0, in_count} + {{IN_COUNT_W{1'b0}}, take}) < {1'b0, IN_LIMIT};
  wire room_any = map_ready && room_fifo &&
      (park_free > {{(PCOUNT_W - UNRES_W) {1'b0}}, unres_after}) &&
      (regs_free > {{(RCOUNT_W - UNRES_W) {1'b0}}, unres_after});
  wire room_bg = room_any && (bg_regs_free > {{(RCOUNT_W - UNRES_W) {1'b0}}, unres_bg_after});

  // Grant the next cycle, the miss handler first within a bounded skip
  reg [1:0] skip_q;
  wire [NCLIENT-2:0] bg_want = port_valid[NCLIENT-1:1] & {(NCLIENT - 1) {room_bg}};
  wire mis_pick = port_valid[CLIENT_MIS] && room_any && !((|bg_want) && (skip_q == SKIP_LIMIT));
  wire [NCLIENT-2:0] rr_grant;

  iol_rr_arb #(
      .N(NCLIENT - 1)
  ) u_rr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bg_want),
      .advance(!mis_pick && (|bg_want)),
      .grant(rr_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= {NCLIENT{1'b0}};
      skip_q  <= 2'd0;
    end else begin
      if (mis_pick) begin
        grant_q <= {{(NCLIENT - 1) {1'b0}}, 1'b1};
        if ((|bg_want) && (skip_q != SKIP_LIMIT)) begin
          skip_q <= skip_q + 1'b1;
        end
      end else begin
        grant_q <= {rr_grant, 1'b0};
        if (|bg_want) begin
          skip_q <= 2'd0;
        end
      end
    end
  end

  wire unused_in = &{1'b0, in_ready};

endmodule
