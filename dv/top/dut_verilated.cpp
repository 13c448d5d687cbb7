// Verilated top level behind the pin bundles

#include <type_traits>

#include "Viol_top.h"
#include "dut.h"
#include "verilated.h"

namespace iol {

namespace {

// Read a field of a narrow or wide signal
template <class T>
uint64_t get_bits(const T& s, int lsb, int width) {
  uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
  if constexpr (std::is_integral<T>::value) {
    return (uint64_t(s) >> lsb) & mask;
  } else {
    uint64_t v = 0;
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      if ((s[bit >> 5] >> (bit & 31)) & 1) v |= 1ull << i;
    }
    return v;
  }
}

// Write a field of a narrow or wide signal
template <class T>
void set_bits(T& s, int lsb, int width, uint64_t v) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = (width >= 64 ? ~0ull : (1ull << width) - 1) << lsb;
    s = T((uint64_t(s) & ~mask) | ((v << lsb) & mask));
  } else {
    for (int i = 0; i < width; ++i) {
      int bit = lsb + i;
      uint32_t m = 1u << (bit & 31);
      if ((v >> i) & 1)
        s[bit >> 5] |= m;
      else
        s[bit >> 5] &= ~m;
    }
  }
}

// Copy a 256-bit beat out of a wide signal at a word offset
template <class T>
Beat get_beat(const T& s, int word) {
  Beat x;
  for (int i = 0; i < 8; ++i) {
    uint32_t w = s[word + i];
    std::memcpy(x.b + 4 * i, &w, 4);
  }
  return x;
}

template <class T>
void set_beat(T& s, int word, const Beat& x) {
  for (int i = 0; i < 8; ++i) {
    uint32_t w;
    std::memcpy(&w, x.b + 4 * i, 4);
    s[word + i] = w;
  }
}

class VerilatedDut : public DutPort {
 public:
  VerilatedDut(int argc, char** argv, uint64_t seed, int channels) : channels_(channels) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    context_->commandArgs(argc, argv);

    // Let a failed assertion end the test with its own report
    context_->fatalOnError(false);
    top_ = std::make_unique<Viol_top>(context_.get(), "top");
  }

  void set_clock(bool level) override { top_->clk = level; }

  // Each evaluation advances half of a 1 ns clock in 1 ps steps, so that a
  // checker's #1 delay lasts one clock in builds with a 1 ns time unit
  void eval() override {
    top_->eval();
    context_->timeInc(500);
  }

  uint64_t time() const override { return context_->time(); }

  bool got_error() const override { return context_->gotError() || context_->gotFinish(); }

  void enable_assertions(bool on) override { context_->assertOn(on); }

  void finish() override {
    top_->final();
#if VM_COVERAGE
    // Write line and branch coverage to the file named by +verilator+coverage+file+
    context_->coveragep()->write();
#endif
  }

  void read_outputs(Pins& p) override {
    Viol_top& t = *top_;
    p.host.awready = t.s_axi_awready;
    p.host.wready = t.s_axi_wready;
    p.host.bid = t.s_axi_bid;
    p.host.bresp = t.s_axi_bresp;
    p.host.bvalid = t.s_axi_bvalid;
    p.host.arready = t.s_axi_arready;
    p.host.rid = t.s_axi_rid;
    p.host.rdata = get_beat(t.s_axi_rdata, 0);
    p.host.rresp = t.s_axi_rresp;
    p.host.rlast = t.s_axi_rlast;
    p.host.rvalid = t.s_axi_rvalid;

    p.dram.awid = t.m_axi_awid;
    p.dram.awaddr = t.m_axi_awaddr;
    p.dram.awlen = t.m_axi_awlen;
    p.dram.awsize = t.m_axi_awsize;
    p.dram.awburst = t.m_axi_awburst;
    p.dram.awvalid = t.m_axi_awvalid;
    p.dram.wdata = get_beat(t.m_axi_wdata, 0);
    p.dram.wstrb = t.m_axi_wstrb;
    p.dram.wlast = t.m_axi_wlast;
    p.dram.wvalid = t.m_axi_wvalid;
    p.dram.bready = t.m_axi_bready;
    p.dram.arid = t.m_axi_arid;
    p.dram.araddr = t.m_axi_araddr;
    p.dram.arlen = t.m_axi_arlen;
    p.dram.arsize = t.m_axi_arsize;
    p.dram.arburst = t.m_axi_arburst;
    p.dram.arvalid = t.m_axi_arvalid;
    p.dram.rready = t.m_axi_rready;

    for (int c = 0; c < channels_; ++c) {
      NandBus& n = p.nand[c];
      n.cmd_valid = get_bits(t.nand_cmd_valid, c, 1);
      n.cmd_data = get_bits(t.nand_cmd_data, 64 * c, 64);
      n.cpl_ready = get_bits(t.nand_cpl_ready, c, 1);
      n.wr_tvalid = get_bits(t.nand_wr_tvalid, c, 1);
      n.wr_tdata = get_beat(t.nand_wr_tdata, 8 * c);
      n.wr_tlast = get_bits(t.nand_wr_tlast, c, 1);
      n.wr_tuser = uint32_t(get_bits(t.nand_wr_tuser, 8 * c, 8));
      n.rd_tready = get_bits(t.nand_rd_tready, c, 1);
    }

    p.apb.pready = t.pready;
    p.apb.prdata = t.prdata;
    p.apb.pslverr = t.pslverr;
    p.misc.irq = t.irq;
    p.misc.drain_done = t.drain_done;
    p.misc.flush_ack = t.flush_ack;
  }

  void write_inputs(const Pins& p) override {
    Viol_top& t = *top_;
    t.rst_n = p.misc.rst_n;
    t.s_axi_awid = p.host.awid;
    t.s_axi_awaddr = p.host.awaddr;
    t.s_axi_awlen = p.host.awlen;
    t.s_axi_awsize = p.host.awsize;
    t.s_axi_awburst = p.host.awburst;
    t.s_axi_awvalid = p.host.awvalid;
    set_beat(t.s_axi_wdata, 0, p.host.wdata);
    t.s_axi_wstrb = p.host.wstrb;
    t.s_axi_wlast = p.host.wlast;
    t.s_axi_wvalid = p.host.wvalid;
    t.s_axi_bready = p.host.bready;
    t.s_axi_arid = p.host.arid;
    t.s_axi_araddr = p.host.araddr;
    t.s_axi_arlen = p.host.arlen;
    t.s_axi_arsize = p.host.arsize;
    t.s_axi_arburst = p.host.arburst;
    t.s_axi_arvalid = p.host.arvalid;
    t.s_axi_rready = p.host.rready;

    t.m_axi_awready = p.dram.awready;
    t.m_axi_wready = p.dram.wready;
    t.m_axi_bid = p.dram.bid;
    t.m_axi_bresp = p.dram.bresp;
    t.m_axi_bvalid = p.dram.bvalid;
    t.m_axi_arready = p.dram.arready;
    t.m_axi_rid = p.dram.rid;
    set_beat(t.m_axi_rdata, 0, p.dram.rdata);
    t.m_axi_rresp = p.dram.rresp;
    t.m_axi_rlast = p.dram.rlast;
    t.m_axi_rvalid = p.dram.rvalid;

    for (int c = 0; c < channels_; ++c) {
      const NandBus& n = p.nand[c];
      set_bits(t.nand_cmd_ready, c, 1, n.cmd_ready);
      set_bits(t.nand_cpl_valid, c, 1, n.cpl_valid);
      set_bits(t.nand_cpl_data, 32 * c, 32, n.cpl_data);
      set_bits(t.nand_wr_tready, c, 1, n.wr_tready);
      set_bits(t.nand_rd_tvalid, c, 1, n.rd_tvalid);
      set_beat(t.nand_rd_tdata, 8 * c, n.rd_tdata);
      set_bits(t.nand_rd_tlast, c, 1, n.rd_tlast);
      set_bits(t.nand_rd_tuser, 12 * c, 12, n.rd_tuser);
    }

    t.psel = p.apb.psel;
    t.penable = p.apb.penable;
    t.paddr = p.apb.paddr;
    t.pwrite = p.apb.pwrite;
    t.pwdata = p.apb.pwdata;
    t.pstrb = p.apb.pstrb;
    t.pprot = p.apb.pprot;
    t.power_fail = p.misc.power_fail;
    t.flush_req = p.misc.flush_req;
  }

 private:
  int channels_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Viol_top> top_;
};

}  // namespace

std::unique_ptr<DutPort> make_dut(int argc, char** argv, uint64_t seed, int channels) {
  return std::make_unique<VerilatedDut>(argc, argv, seed, channels);
}

}  // namespace iol
