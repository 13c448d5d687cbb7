// Top-level reset from unknown state

module tb_gate_reset;

  localparam NUM_CH = 4;
  localparam CONTROLS = 17 + 5 * NUM_CH;

  reg clk;
  reg rst_n;
  integer reset_cycles;
  integer checked_cycles;
  integer cycle;
  integer unknowns;
  integer bit_index;

  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [NUM_CH-1:0] nand_cmd_valid;
  wire [NUM_CH-1:0] nand_cpl_ready;
  wire [NUM_CH-1:0] nand_wr_tvalid;
  wire [NUM_CH-1:0] nand_wr_tlast;
  wire [NUM_CH-1:0] nand_rd_tready;
  wire pready;
  wire pslverr;
  wire irq;
  wire drain_done;
  wire flush_ack;

  // Inputs rest at zero, and the data outputs are left open
  iol_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awid    ('0),
      .s_axi_awaddr  ('0),
      .s_axi_awlen   ('0),
      .s_axi_awsize  ('0),
      .s_axi_awburst ('0),
      .s_axi_awvalid (1'b0),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   ('0),
      .s_axi_wstrb   ('0),
      .s_axi_wlast   (1'b0),
      .s_axi_wvalid  (1'b0),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (),
      .s_axi_bresp   (),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (1'b0),
      .s_axi_arid    ('0),
      .s_axi_araddr  ('0),
      .s_axi_arlen   ('0),
      .s_axi_arsize  ('0),
      .s_axi_arburst ('0),
      .s_axi_arvalid (1'b0),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (),
      .s_axi_rdata   (),
      .s_axi_rresp   (),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (1'b0),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   ('0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .nand_cmd_valid(nand_cmd_valid),
      .nand_cmd_ready('0),
      .nand_cmd_data (),
      .nand_cpl_valid('0),
      .nand_cpl_ready(nand_cpl_ready),
      .nand_cpl_data ('0),
      .nand_wr_tvalid(nand_wr_tvalid),
      .nand_wr_tready('0),
      .nand_wr_tdata (),
      .nand_wr_tlast (nand_wr_tlast),
      .nand_wr_tuser (),
      .nand_rd_tvalid('0),
      .nand_rd_tready(nand_rd_tready),
      .nand_rd_tdata ('0),
      .nand_rd_tlast ('0),
      .nand_rd_tuser ('0),
      .psel          (1'b0),
      .penable       (1'b0),
      .paddr         ('0),
      .pwrite        (1'b0),
      .pwdata        ('0),
      .pstrb         ('0),
      .pprot         ('0),
      .pready        (pready),
      .prdata        (),
      .pslverr       (pslverr),
      .irq           (irq),
      .power_fail    (1'b0),
      .drain_done    (drain_done),
      .flush_req     (1'b0),
      .flush_ack     (flush_ack)
  );

  // Control outputs, one bit each, in the order of their names below
  wire [CONTROLS-1:0] controls = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rlast,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    nand_cmd_valid,
    nand_cpl_ready,
    nand_wr_tvalid,
    nand_wr_tlast,
    nand_rd_tready,
    pready,
    pslverr,
    irq,
    drain_done,
    flush_ack
  };

  // A last flag is checked only while its valid is high, because it rides with the data
  wire [CONTROLS-1:0] checked = {
    4'b1111,
    s_axi_rvalid,
    2'b11,
    m_axi_wvalid,
    4'b1111,
    {(3 * NUM_CH) {1'b1}},
    nand_wr_tvalid,
    {(NUM_CH + 5) {1'b1}}
  };

  // Name one bit of the control vector
  function [8*20-1:0] control_name(input integer index);
    integer position;
    begin
      position = CONTROLS - 1 - index;
      if (position < 12) begin
        case (position)
          0: control_name = "s_axi_awready";
          1: control_name = "s_axi_wready";
          2: control_name = "s_axi_bvalid";
          3: control_name = "s_axi_arready";
          4: control_name = "s_axi_rlast";
          5: control_name = "s_axi_rvalid";
          6: control_name = "m_axi_awvalid";
          7: control_name = "m_axi_wlast";
          8: control_name = "m_axi_wvalid";
          9: control_name = "m_axi_bready";
          10: control_name = "m_axi_arvalid";
          default: control_name = "m_axi_rready";
        endcase
      end else if (position < 12 + 5 * NUM_CH) begin
        case ((position - 12) / NUM_CH)
          0: control_name = "nand_cmd_valid";
          1: control_name = "nand_cpl_ready";
          2: control_name = "nand_wr_tvalid";
          3: control_name = "nand_wr_tlast";
          default: control_name = "nand_rd_tready";
        endcase
      end else begin
        case (position - 12 - 5 * NUM_CH)
          0: control_name = "pready";
          1: control_name = "pslverr";
          2: control_name = "irq";
          3: control_name = "drain_done";
          default: control_name = "flush_ack";
        endcase
      end
    end
  endfunction

  // Give the channel of a per-channel bit
  function integer control_channel(input integer index);
    integer position;
    begin
      position = CONTROLS - 1 - index;
      if (position >= 12 && position < 12 + 5 * NUM_CH) begin
        control_channel = NUM_CH - 1 - (position - 12) % NUM_CH;
      end else begin
        control_channel = -1;
      end
    end
  endfunction

  // Report every unknown control bit of this cycle
  task check_controls;
    begin
      for (bit_index = CONTROLS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (checked[bit_index] === 1'b1 && controls[bit_index] !== 1'b0 &&
            controls[bit_index] !== 1'b1) begin
          unknowns = unknowns + 1;
          if (unknowns <= 20) begin
            if (control_channel(bit_index) >= 0) begin
              $display("ERROR cycle %0d after release: %0s[%0d] is %b", cycle, control_name(
                       bit_index), control_channel(bit_index), controls[bit_index]);
            end else begin
              $display("ERROR cycle %0d after release: %0s is %b", cycle, control_name(bit_index),
                       controls[bit_index]);
            end
          end
        end
      end
    end
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Sequence the test
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 16;
    if (!$value$plusargs("checked_cycles=%d", checked_cycles)) checked_cycles = 2000;
    unknowns = 0;
    cycle = 0;

    // Hold reset with the clock running, then release it between edges
    rst_n = 1'b0;
    $display("tb_gate_reset: reset held for %0d cycles", reset_cycles);
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Check every control output on each falling edge after the release
    for (cycle = 1; cycle <= checked_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls;
      if (cycle % 500 == 0) begin
        $display("tb_gate_reset: %0d cycles after release, %0d unknown bits so far", cycle,
                 unknowns);
      end
    end

    // Name what was checked
    $display("tb_gate_reset: checked %0d control bits on each of %0d cycles:", CONTROLS,
             checked_cycles);
    $display("  (s_axi_rlast, m_axi_wlast and nand_wr_tlast only while their valid is high)");
    $display("  host port: s_axi_awready s_axi_wready s_axi_bvalid s_axi_arready s_axi_rlast");
    $display("    s_axi_rvalid");
    $display("  DRAM port: m_axi_awvalid m_axi_wlast m_axi_wvalid m_axi_bready m_axi_arvalid");
    $display("    m_axi_rready");
    $display("  NAND channels 0 to %0d: nand_cmd_valid nand_cpl_ready nand_wr_tvalid", NUM_CH - 1);
    $display("    nand_wr_tlast nand_rd_tready");
    $display("  register port and status: pready pslverr irq drain_done flush_ack");
    if (unknowns != 0) begin
      $fatal(1, "FAIL tb_gate_reset: %0d unknown control bits after release", unknowns);
    end
    $display("PASS tb_gate_reset: every control output known after release");
    $finish;
  end

endmodule
