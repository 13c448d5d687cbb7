// Port bundles seen by the models
#pragma once

#include "common.h"

namespace iol {

// AXI4 bus with 256-bit data, either side
struct AxiBus {
  uint32_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 5;
  uint8_t awburst = kBurstIncr;
  bool awvalid = false;
  bool awready = false;
  Beat wdata = zero_beat();
  uint32_t wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool wready = false;
  uint32_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool bready = false;
  uint32_t arid = 0;
  uint64_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 5;
  uint8_t arburst = kBurstIncr;
  bool arvalid = false;
  bool arready = false;
  uint32_t rid = 0;
  Beat rdata = zero_beat();
  uint8_t rresp = 0;
  bool rlast = false;
  bool rvalid = false;
  bool rready = false;
};

// One NAND channel
struct NandBus {
  bool cmd_valid = false;
  bool cmd_ready = false;
  uint64_t cmd_data = 0;
  bool cpl_valid = false;
  bool cpl_ready = false;
  uint32_t cpl_data = 0;
  bool wr_tvalid = false;
  bool wr_tready = false;
  Beat wr_tdata = zero_beat();
  bool wr_tlast = false;
  uint32_t wr_tuser = 0;
  bool rd_tvalid = false;
  bool rd_tready = false;
  Beat rd_tdata = zero_beat();
  bool rd_tlast = false;
  uint32_t rd_tuser = 0;
};

struct ApbBus {
  bool psel = false;
  bool penable = false;
  uint32_t paddr = 0;
  bool pwrite = false;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0xf;
  uint32_t pprot = 0;
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
};

struct MiscPins {
  bool rst_n = false;
  bool irq = false;
  bool power_fail = false;
  bool drain_done = false;
  bool flush_req = false;
  bool flush_ack = false;
};

// Every pin of the top level
struct Pins {
  AxiBus host;
  AxiBus dram;
  std::vector<NandBus> nand;
  ApbBus apb;
  MiscPins misc;
};

}  // namespace iol
