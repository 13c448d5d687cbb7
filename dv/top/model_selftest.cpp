// Harness model self-test

#include <algorithm>
#include <cstdlib>

#include "crc32c.h"
#include "dram_model.h"
#include "nand_model.h"
#include "ref_model.h"

using namespace iol;

namespace {

int checks = 0;
int errors = 0;

void expect(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++errors;
    std::printf("selftest FAIL: %s\n", what.c_str());
  }
}

// Take the failures raised on purpose and report whether any came
bool take_failures() {
  bool any = failures().failed();
  failures().clear();
  return any;
}

void test_crc() {
  std::printf("selftest: CRC-32C\n");
  const char* text = "123456789";
  expect(crc32c(reinterpret_cast<const uint8_t*>(text), 9) == 0xe3069283u, "CRC-32C check value");
  uint8_t zeros[32] = {0};
  expect(crc32c(zeros, 32) == 0x8a9136aau, "CRC-32C of 32 zero bytes");
}

void test_dram() {
  std::printf("selftest: DRAM model\n");
  DramConfig config;
  config.latency = 10;
  config.r_stall = 0.3;
  config.ar_stall = 0.2;
  config.w_stall = 0.2;
  config.b_stall = 0.2;
  DramModel dram(config, 5);
  int snooped = 0;
  dram.snoopers.push_back([&](const DramWrite&) { ++snooped; });
  AxiBus bus;
  Rng rng(9);
  uint64_t now = 0;

  // Write two bursts, then read them back with several IDs
  std::vector<Beat> data(24);
  for (auto& d : data) d = rng.beat();
  Beat before = dram.peek(0x1000);
  expect(before == dram.peek(0x1000), "unwritten DRAM reads stay stable");
  int aw_sent = 0, w_sent = 0, b_seen = 0;
  const int bursts = 3;
  while (b_seen < bursts && now < 2000) {
    bool aw_fire = bus.awvalid && bus.awready;
    bool w_fire = bus.wvalid && bus.wready;
    if (bus.bvalid && bus.bready) ++b_seen;
    if (aw_fire) ++aw_sent;
    if (w_fire) ++w_sent;
    dram.cycle(bus, now++);
    if (!(bus.awvalid && !aw_fire && !bus.awready) || aw_fire) {
      bus.awvalid = aw_sent < bursts;
      bus.awaddr = 0x1000 + uint64_t(aw_sent) * 256;
      bus.awlen = 7;
      bus.awid = 0;
    }
    bus.wvalid = w_sent < bursts * 8;
    bus.wdata = data[std::min(w_sent, bursts * 8 - 1)];
    bus.wstrb = 0xffffffffu;
    bus.wlast = (w_sent % 8) == 7;
    bus.bready = true;
  }
  expect(b_seen == bursts, "DRAM write responses arrive");
  expect(snooped == bursts * 8, "DRAM writes are snooped");
  expect(dram.peek(0x1000 + 32 * 9) == data[9], "DRAM keeps written data");

  std::vector<int> got(4, 0);
  int ar_sent = 0;
  std::vector<std::deque<int>> order(4);
  int beats_seen = 0;
  bool ok = true;
  bool whole = true;
  int open_id = -1;
  while (beats_seen < 4 * 8 && now < 6000) {
    if (bus.arvalid && bus.arready) ++ar_sent;
    if (bus.rvalid && bus.rready) {
      int id = int(bus.rid);
      int n = got[id]++;
      if (bus.rdata != data[id * 8 % 24 + n % 8]) ok = false;
      if (open_id >= 0 && open_id != id) whole = false;
      open_id = bus.rlast ? -1 : id;
      ++beats_seen;
    }
    dram.cycle(bus, now++);
    bus.arvalid = ar_sent < 4;
    bus.arid = uint32_t(ar_sent);
    bus.araddr = 0x1000 + uint64_t(ar_sent * 8 % 24) * 32;
    bus.arlen = 7;
    bus.rready = rng.chance(0.7);
  }
  expect(beats_seen == 32 && ok, "DRAM read data matches per ID");
  expect(whole && dram.interleave_switches == 0, "DRAM returns each burst whole unless asked to interleave");
  expect(dram.last_read_latency >= 10, "DRAM latency is at least the configured value");

  // A 4 KiB crossing is a protocol error
  bus.arvalid = true;
  bus.arready = true;
  bus.araddr = 0xfe0;
  bus.arlen = 1;
  dram.cycle(bus, now++);
  expect(take_failures(), "DRAM flags a burst crossing 4 KiB");
}

void test_dram_faults() {
  std::printf("selftest: DRAM error responses and latency spread\n");
  DramConfig config;
  config.latency = 10;
  config.latency_max = 40;
  DramModel dram(config, 7);
  dram.inject = [](bool write, uint32_t, uint64_t addr, int, uint64_t) {
    DramFault fault;
    if (write && addr == 0x2000) fault.resp = kRespSlvErr;
    if (!write && addr == 0x3000) {
      fault.resp = kRespDecErr;
      fault.beat = 1;
    }
    return fault;
  };
  AxiBus bus;
  uint64_t now = 0;

  // Write two single-beat bursts, the second answered SLVERR
  std::vector<uint8_t> bresp;
  int aw_sent = 0, w_sent = 0;
  while (bresp.size() < 2 && now < 500) {
    bool aw_fire = bus.awvalid && bus.awready;
    bool w_fire = bus.wvalid && bus.wready;
    if (bus.bvalid && bus.bready) bresp.push_back(bus.bresp);
    if (aw_fire) ++aw_sent;
    if (w_fire) ++w_sent;
    dram.cycle(bus, now++);
    bus.awvalid = aw_sent < 2;
    bus.awaddr = aw_sent == 0 ? 0x1000 : 0x2000;
    bus.awlen = 0;
    bus.wvalid = w_sent < 2;
    bus.wstrb = 0xffffffffu;
    bus.wlast = true;
    bus.bready = true;
  }
  expect(bresp.size() == 2 && bresp[0] == kRespOkay && bresp[1] == kRespSlvErr, "DRAM answers a chosen write SLVERR");

  // Read one burst at a time: three beats with DECERR on the second, then 32 single beats
  std::vector<uint8_t> rresp;
  int ar_sent = 0;
  size_t beats = 0;
  bool open = false;
  while (beats < 35 && now < 5000) {
    if (bus.arvalid && bus.arready) {
      ++ar_sent;
      open = true;
    }
    if (bus.rvalid && bus.rready) {
      if (bus.rid == 1) rresp.push_back(bus.rresp);
      if (bus.rlast) open = false;
      ++beats;
    }
    dram.cycle(bus, now++);
    bus.arvalid = ar_sent < 33 && !open;
    bus.arid = ar_sent == 0 ? 1 : 2;
    bus.araddr = ar_sent == 0 ? 0x3000 : 0x4000;
    bus.arlen = ar_sent == 0 ? 2 : 0;
    bus.rready = true;
  }
  expect(rresp.size() == 3 && rresp[0] == kRespOkay && rresp[1] == kRespDecErr && rresp[2] == kRespOkay,
         "DRAM answers the chosen beat of a read DECERR");
  expect(dram.error_bursts.size() == 2, "DRAM records both erroring bursts");
  uint64_t shortest = ~0ull, longest = 0;
  for (const auto& r : dram.read_log) {
    shortest = std::min(shortest, r.first_valid - r.accepted);
    longest = std::max(longest, r.first_valid - r.accepted);
  }
  expect(shortest >= 10 && longest <= 40 && longest > shortest, "DRAM read latency spreads from 10 to 40 cycles");
}

void test_dram_interleave() {
  std::printf("selftest: DRAM read interleaving\n");
  DramConfig config;
  config.latency = 10;
  config.latency_max = 40;
  config.interleave = 0.5;
  DramModel dram(config, 11);
  AxiBus bus;
  uint64_t now = 0;

  // Issue three 4-beat bursts on each of four IDs and take every beat. A second burst of one ID
  // that started inside the first would break the per-ID order of addresses.
  const int ids = 4;
  const int per_id = 3;
  const int beats = 4;
  std::vector<std::deque<uint64_t>> expected(ids);
  int ar_sent = 0;
  int taken = 0;
  int open_id = -1;
  bool in_order = true;
  bool last_ok = true;
  int mixed = 0;
  std::vector<int> burst_beats(ids, 0);
  while (taken < ids * per_id * beats && now < 5000) {
    if (bus.arvalid && bus.arready) {
      for (int k = 0; k < beats; ++k) expected[bus.arid].push_back(bus.araddr + uint64_t(k) * kBeatBytes);
      ++ar_sent;
    }
    if (bus.rvalid && bus.rready) {
      int id = int(bus.rid);
      if (expected[id].empty() || bus.rdata != dram.peek(expected[id].front())) in_order = false;
      if (!expected[id].empty()) expected[id].pop_front();
      if (open_id >= 0 && open_id != id) ++mixed;
      if (bus.rlast != (++burst_beats[id] % beats == 0)) last_ok = false;
      open_id = bus.rlast ? -1 : id;
      ++taken;
    }
    dram.cycle(bus, now++);
    bus.arvalid = ar_sent < ids * per_id;
    bus.arid = uint32_t(ar_sent % ids);
    bus.araddr = 0x8000 + uint64_t(ar_sent) * 0x100;
    bus.arlen = beats - 1;
    bus.arsize = 5;
    bus.arburst = kBurstIncr;
    bus.rready = true;
  }
  expect(taken == ids * per_id * beats, "DRAM returns every interleaved beat");
  expect(in_order, "interleaved DRAM keeps per-ID order and each ID's bursts whole");
  expect(last_ok, "interleaved DRAM marks the last beat of each burst");
  expect(mixed > 0 && dram.interleave_switches > 0, "DRAM interleaves beats of different IDs when asked");
  std::printf("selftest: %d beats taken inside another ID's burst, %llu switches\n", mixed,
              (unsigned long long)dram.interleave_switches);
}

// Build one program packet set with correct spare beats and CRCs
std::vector<Beat> make_pair(uint32_t first_lfn, uint64_t seq, Rng& rng) {
  std::vector<Beat> beats(kFramesPerPair * kPacketBeats);
  for (int f = 0; f < kFramesPerPair; ++f) {
    Beat* p = &beats[f * kPacketBeats];
    p[0] = zero_beat();
    p[0].set_field(0, 32, first_lfn + f);
    p[0].set_field(32, 64, seq);
    p[0].set_field(96, 8, kPageData);
    p[1] = zero_beat();
    for (int i = 2; i < kPacketBeats; ++i) p[i] = rng.beat();
    uint32_t crc = 0xffffffffu;
    for (int i = 0; i < kPacketBeats; ++i) crc = crc32c_update(crc, p[i].b, kBeatBytes);
    p[1].set_field(224, 32, ~crc);
  }
  return beats;
}

struct NandDriver {
  NandModel& nand;
  std::vector<NandBus> buses;
  std::deque<std::pair<int, uint64_t>> commands;
  std::deque<std::pair<int, Beat>> data;
  std::vector<uint32_t> completions;
  std::vector<std::vector<std::pair<uint32_t, Beat>>> packets;
  uint64_t now = 0;
  int data_index = 0;

  explicit NandDriver(NandModel& n) : nand(n), buses(n.config().channels), packets(n.config().channels) {}

  void cycle() {
    for (int c = 0; c < int(buses.size()); ++c) {
      NandBus& b = buses[c];
      if (b.cpl_valid && b.cpl_ready) completions.push_back(b.cpl_data);
      if (b.rd_tvalid && b.rd_tready) packets[c].push_back({b.rd_tuser, b.rd_tdata});
    }
    bool cmd_fire[8] = {false};
    bool wr_fire[8] = {false};
    for (int c = 0; c < int(buses.size()); ++c) {
      cmd_fire[c] = buses[c].cmd_valid && buses[c].cmd_ready;
      wr_fire[c] = buses[c].wr_tvalid && buses[c].wr_tready;
    }
    nand.cycle(buses, now++);
    for (int c = 0; c < int(buses.size()); ++c) {
      NandBus& b = buses[c];
      if (cmd_fire[c]) {
        commands.pop_front();
        b.cmd_valid = false;
      }
      if (wr_fire[c]) {
        data.pop_front();
        b.wr_tvalid = false;
      }
      b.cpl_ready = true;
      b.rd_tready = true;
    }
    if (!commands.empty()) {
      NandBus& b = buses[commands.front().first];
      b.cmd_valid = true;
      b.cmd_data = commands.front().second;
    }
    if (!data.empty()) {
      NandBus& b = buses[data.front().first];
      b.wr_tvalid = true;
      b.wr_tdata = data.front().second;
      b.wr_tuser = 0;
    }
  }

  void send(int channel, uint64_t word) { commands.push_back({channel, word}); }
  void program_data(int channel, int tag, const std::vector<Beat>& beats) {
    for (const auto& x : beats) data.push_back({channel, x});
    (void)tag;
  }
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
      cycle();
      // Mark TLAST by position for the program stream
      for (auto& b : buses) {
        (void)b;
      }
    }
  }
  int count(int op) const {
    int n = 0;
    for (auto w : completions)
      if (int((w >> 8) & 0xf) == op) ++n;
    return n;
  }
};

uint64_t command(int op, int die, int block, int page, int planes, int mask, int retry, bool host, int tag) {
  return uint64_t(op) | (uint64_t(die) << 4) | (uint64_t(block) << 8) | (uint64_t(page) << 19) |
         (uint64_t(planes) << 30) | (uint64_t(mask) << 32) | (uint64_t(retry) << 40) | (uint64_t(host) << 43) |
         (uint64_t(tag) << 48);
}

void test_nand() {
  std::printf("selftest: NAND model\n");
  NandConfig config;
  config.dies = 4;
  config.channels = 2;
  config.blocks = 8;
  config.pages = 8;
  config.t_read = 50;
  config.t_program = 300;
  config.t_erase = 600;
  config.t_suspend = 20;
  config.min_run = 0;
  NandModel nand(config, 3);
  NandDriver drv(nand);
  Rng rng(4);

  // Program data carries TLAST on each frame's last beat
  auto with_last = [&](int channel, int tag, const std::vector<Beat>& beats) {
    drv.program_data(channel, tag, beats);
  };

  // Erase, program page 0 of die 1, read it back
  drv.send(1, command(kNandErase, 1, 2, 0, 3, 0, 0, false, 1));
  auto pair0 = make_pair(100, 7, rng);
  drv.send(1, command(kNandProgram, 1, 2, 0, 3, 0, 0, false, 2));
  with_last(1, 2, pair0);

  // TLAST must follow the frame boundaries, so drive it from the bus index
  int sent = 0;
  for (int i = 0; i < 3000 && drv.count(kNandProgram) == 0; ++i) {
    for (auto& b : drv.buses) b.wr_tlast = false;
    if (!drv.data.empty()) {
      drv.buses[drv.data.front().first].wr_tlast = (sent % kPacketBeats) == kPacketBeats - 1;
      drv.buses[drv.data.front().first].wr_tuser = 2;
    }
    bool fire = drv.buses[1].wr_tvalid && drv.buses[1].wr_tready;
    drv.cycle();
    if (fire) ++sent;
  }
  expect(!take_failures(), "clean program raises no failure");
  expect(drv.count(kNandErase) == 1 && drv.count(kNandProgram) == 1, "erase and program complete");
  const FrameInfo* info = nand.frame_info(Pfa::make(1, 2, 0, 1, 2));
  expect(info && info->lfn == 106 && info->seq == 7 && info->type == kPageData, "spare fields recorded");

  drv.send(1, command(kNandRead, 1, 2, 0, 3, 0x21, 0, true, 3));
  drv.run(2000);
  expect(drv.count(kNandRead) == 1, "read completes");
  expect(drv.packets[1].size() == 2 * kPacketBeats, "two frame packets returned");
  if (drv.packets[1].size() == 2 * kPacketBeats) {
    expect(((drv.packets[1][0].first >> 8) & 7) == 0 && ((drv.packets[1][kPacketBeats].first >> 8) & 7) == 5,
           "frame packets in frame index order");
    expect(drv.packets[1][kPacketBeats + 10].second == pair0[5 * kPacketBeats + 10], "read data matches program");
    expect(!((drv.packets[1][0].first >> 11) & 1), "correct read not flagged");
  }

  // Erased page reads as all ones
  drv.packets[1].clear();
  drv.send(1, command(kNandRead, 1, 2, 3, 1, 0x01, 0, false, 4));
  drv.run(1000);
  Beat ones;
  ones.fill(0xff);
  expect(drv.packets[1].size() == kPacketBeats && drv.packets[1][0].second == ones, "erased page reads all ones");

  // Uncorrectable below level 2
  nand.set_read_fault(Pfa::make(1, 2, 0, 0, 0), 2);
  for (int level = 0; level < 3; ++level) {
    drv.packets[1].clear();
    drv.completions.clear();
    drv.send(1, command(kNandRead, 1, 2, 0, 1, 0x01, level, true, 10 + level));
    drv.run(1000);
    bool flagged = !drv.packets[1].empty() && ((drv.packets[1][0].first >> 11) & 1);
    bool cpl_uncorr = !drv.completions.empty() && ((drv.completions.back() >> 18) & 1);
    expect(flagged == (level < 2) && cpl_uncorr == (level < 2), strf("retry level %d uncorrectable flag", level));
  }

  // Programming page 0 again is a violation and fails
  drv.completions.clear();
  sent = 0;
  drv.send(1, command(kNandProgram, 1, 2, 0, 3, 0, 0, false, 20));
  drv.program_data(1, 20, make_pair(200, 8, rng));
  for (int i = 0; i < 3000 && drv.count(kNandProgram) == 0; ++i) {
    for (auto& b : drv.buses) b.wr_tlast = false;
    if (!drv.data.empty()) {
      drv.buses[1].wr_tlast = (sent % kPacketBeats) == kPacketBeats - 1;
      drv.buses[1].wr_tuser = 20;
    }
    bool fire = drv.buses[1].wr_tvalid && drv.buses[1].wr_tready;
    drv.cycle();
    if (fire) ++sent;
  }
  expect(failures().invariant_count() == 1, "double program reported as an invariant failure");
  take_failures();
  expect(drv.count(kNandProgram) == 1 && ((drv.completions.back() >> 17) & 1), "double program fails");

  // Suspend an erase, read, resume
  drv.completions.clear();
  drv.send(0, command(kNandErase, 0, 1, 0, 3, 0, 0, false, 30));
  drv.run(100);
  drv.send(0, command(kNandSuspend, 0, 0, 0, 0, 0, 0, false, 31));
  drv.run(25);
  expect(drv.count(kNandSuspend) == 1 && ((drv.completions.back() >> 19) & 1), "suspend of an erase is flagged");
  drv.send(0, command(kNandStatus, 0, 0, 0, 0, 0, 0, false, 32));
  drv.run(5);
  expect(!drv.completions.empty() && ((drv.completions.back() >> 20) & 0xf) == 5, "status shows erase suspended");
  drv.send(0, command(kNandRead, 0, 1, 0, 1, 0x01, 0, true, 33));
  drv.run(300);
  expect(drv.count(kNandRead) == 1, "read runs while an erase is suspended");
  uint64_t resumed = drv.now;
  drv.send(0, command(kNandResume, 0, 0, 0, 0, 0, 0, false, 34));
  drv.run(600);
  expect(drv.count(kNandErase) == 1, "resumed erase completes under its own tag");
  expect(drv.now - resumed >= 480, "resume continues with the remaining time");
  drv.send(0, command(kNandSuspend, 0, 0, 0, 0, 0, 0, false, 35));
  drv.run(5);
  expect(drv.count(kNandSuspend) == 2 && !((drv.completions.back() >> 19) & 1), "suspend of an idle die is not flagged");

  // Factory bad block fails its erase
  nand.set_factory_bad(2, 5);
  drv.completions.clear();
  drv.send(0, command(kNandErase, 2, 5, 0, 3, 0, 0, false, 40));
  drv.run(800);
  expect(drv.count(kNandErase) == 1 && ((drv.completions.back() >> 17) & 1), "factory bad block fails erase");

  // Host-class packets go first at packet boundaries
  for (auto& p : drv.packets) p.clear();
  drv.send(0, command(kNandRead, 0, 1, 0, 3, 0xff, 0, false, 50));
  drv.send(0, command(kNandRead, 2, 1, 0, 1, 0x01, 0, true, 51));
  drv.run(3000);
  int host_position = -1;
  for (size_t i = 0; i < drv.packets[0].size(); i += kPacketBeats)
    if ((drv.packets[0][i].first & 0xff) == 51) host_position = int(i / kPacketBeats);
  expect(host_position >= 0 && host_position < 8, strf("host packet overtakes background packets (position %d)", host_position));
  expect(!take_failures(), "no unexpected NAND failures");

  // An erase cut by reset leaves its block unreadable and programmed
  drv.send(1, command(kNandErase, 3, 4, 0, 3, 0, 0, false, 60));
  drv.run(100);
  nand.reset();
  uint32_t cut = Pfa::make(3, 4, 5, 1, 2);
  expect(nand.interrupted == 1, "erase in flight at reset counted as cut");
  expect(nand.page_programmed(3, 4, 5) && nand.read_fault_level(cut) == 8, "cut erase leaves the block unreadable");
}

HostBurst burst(uint64_t uid, bool write, uint64_t addr, int beats, Rng& rng, uint32_t strb = 0xffffffffu) {
  HostBurst b;
  b.uid = uid;
  b.write = write;
  b.addr = addr;
  b.beats = beats;
  if (write) {
    for (int i = 0; i < beats; ++i) {
      b.data.push_back(rng.beat());
      b.strb.push_back(strb);
    }
  }
  return b;
}

void test_ref() {
  std::printf("selftest: reference model\n");
  RefModel ref(1000);
  Rng rng(11);

  // Unwritten memory reads zero
  auto r0 = burst(1, false, 0x5000, 2, rng);
  auto e0 = ref.read_op(r0, 1);
  ref.read_beat(e0, 0, zero_beat(), kRespOkay);
  ref.read_beat(e0, 1, zero_beat(), kRespOkay);
  expect(!take_failures(), "zero read accepted");

  // Write, then read the data back
  auto w1 = burst(2, true, 0x5000, 2, rng);
  ref.write_op(w1, 2);
  ref.write_ack(2, kRespOkay);
  auto e1 = ref.read_op(burst(3, false, 0x5000, 2, rng), 3);
  ref.read_beat(e1, 0, w1.data[0], kRespOkay);
  ref.read_beat(e1, 1, w1.data[1], kRespOkay);
  expect(!take_failures(), "written data accepted");
  auto e2 = ref.read_op(burst(4, false, 0x5000, 1, rng), 4);
  ref.read_beat(e2, 0, zero_beat(), kRespOkay);
  expect(take_failures(), "stale data rejected");

  // Same-cycle AR and AW: old or new, whole line
  auto w2 = burst(5, true, 0x5000, 2, rng);
  ref.write_op(w2, 10);
  auto e3 = ref.read_op(burst(6, false, 0x5000, 2, rng), 10);
  ref.read_beat(e3, 0, w1.data[0], kRespOkay);
  ref.read_beat(e3, 1, w2.data[1], kRespOkay);
  expect(take_failures(), "mixed old and new line rejected");
  auto e4 = ref.read_op(burst(7, false, 0x5000, 2, rng), 10);
  ref.read_beat(e4, 0, w1.data[0], kRespOkay);
  ref.read_beat(e4, 1, w1.data[1], kRespOkay);
  expect(!take_failures(), "old line accepted in the same cycle");
  ref.write_ack(5, kRespOkay);

  // Error precedence
  HostBurst oob = burst(8, false, uint64_t(1000) << 12, 1, rng);
  expect(ref.burst_error(oob) == kRespDecErr, "LFN at capacity decodes as DECERR");
  HostBurst fixed = burst(9, false, 0x100, 2, rng);
  fixed.burst = kBurstFixed;
  expect(ref.burst_error(fixed) == kRespSlvErr, "FIXED burst is SLVERR");
  fixed.addr = 1ull << 41;
  expect(ref.burst_error(fixed) == kRespDecErr, "DECERR wins over SLVERR");
  auto wrap = RefModel::beat_addresses(0x1060, 4, 5, kBurstWrap);
  expect(wrap[0] == 0x1060 && wrap[1] == 0x1000 && wrap[3] == 0x1040, "WRAP addresses");

  // Reset without flush: any value since the last flush
  auto w3 = burst(10, true, 0x9000, 2, rng);
  ref.write_op(w3, 20);
  ref.write_ack(10, kRespOkay);
  ref.flush_begin();
  ref.flush_end();
  auto w4 = burst(11, true, 0x9000, 2, rng);
  ref.write_op(w4, 30);
  ref.write_ack(11, kRespOkay);
  ref.reset_lost();
  auto e5 = ref.read_op(burst(12, false, 0x9000, 2, rng), 40);
  ref.read_beat(e5, 0, w3.data[0], kRespOkay);
  ref.read_beat(e5, 1, w3.data[1], kRespOkay);
  expect(!take_failures(), "flushed value accepted after reset");
  auto e6 = ref.read_op(burst(13, false, 0x9000, 2, rng), 41);
  ref.read_beat(e6, 0, w4.data[0], kRespOkay);
  expect(take_failures(), "line stays on the value first seen after reset");
  auto e7 = ref.read_op(burst(14, false, 0x9000, 2, rng), 42);
  ref.read_beat(e7, 0, zero_beat(), kRespOkay);
  expect(take_failures(), "value before the flush rejected after reset");

  // Drain: acknowledged writes survive
  auto w5 = burst(15, true, 0xa000, 2, rng);
  ref.write_op(w5, 50);
  ref.write_ack(15, kRespOkay);
  auto w6 = burst(16, true, 0xa000, 2, rng);
  ref.write_op(w6, 51);
  ref.reset_after_drain();
  auto e8 = ref.read_op(burst(17, false, 0xa000, 2, rng), 60);
  ref.read_beat(e8, 0, w6.data[0], kRespOkay);
  ref.read_beat(e8, 1, w6.data[1], kRespOkay);
  expect(!take_failures(), "unacknowledged write may survive a drain");
  auto w7 = burst(18, true, 0xb000, 2, rng);
  ref.write_op(w7, 61);
  ref.write_ack(18, kRespOkay);
  ref.reset_after_drain();
  auto e9 = ref.read_op(burst(19, false, 0xb000, 1, rng), 70);
  ref.read_beat(e9, 0, zero_beat(), kRespOkay);
  expect(take_failures(), "acknowledged write lost in a drain rejected");

  // Drain: an acknowledged write survives behind an unacknowledged one on the same line
  auto w10 = burst(30, true, 0xc000, 2, rng);
  ref.write_op(w10, 90);
  auto w11 = burst(31, true, 0xc000, 1, rng);
  ref.write_op(w11, 91);
  ref.write_ack(31, kRespOkay);
  ref.reset_after_drain();
  auto e13 = ref.read_op(burst(32, false, 0xc000, 1, rng), 100);
  ref.read_beat(e13, 0, w10.data[0], kRespOkay);
  expect(take_failures(), "acknowledged write behind an unacknowledged one lost in a drain rejected");
  auto e14 = ref.read_op(burst(33, false, 0xc000, 2, rng), 101);
  ref.read_beat(e14, 0, w11.data[0], kRespOkay);
  ref.read_beat(e14, 1, zero_beat(), kRespOkay);
  expect(!take_failures(), "unacknowledged write may be dropped whole in a drain");

  // A read after a drain narrows the persistence point for a later plain reset
  ref.reset_lost();
  auto e15 = ref.read_op(burst(34, false, 0xc000, 2, rng), 110);
  ref.read_beat(e15, 0, w11.data[0], kRespOkay);
  ref.read_beat(e15, 1, w10.data[1], kRespOkay);
  expect(take_failures(), "value other than the one read after the drain rejected after a plain reset");

  // Flush: a write acknowledged before flush_req rose is durable behind an unacknowledged one
  auto w12 = burst(35, true, 0xd000, 2, rng);
  ref.write_op(w12, 120);
  ref.write_ack(35, kRespOkay);
  ref.flush_begin();
  ref.flush_end();
  auto w13 = burst(36, true, 0xd000, 2, rng);
  ref.write_op(w13, 121);
  auto w14 = burst(37, true, 0xd000, 1, rng);
  ref.write_op(w14, 122);
  ref.write_ack(37, kRespOkay);
  ref.flush_begin();
  ref.flush_end();
  ref.reset_lost();
  auto e16 = ref.read_op(burst(38, false, 0xd000, 2, rng), 130);
  ref.read_beat(e16, 0, w12.data[0], kRespOkay);
  expect(take_failures(), "flushed write behind an unacknowledged one lost in a plain reset rejected");
  auto e17 = ref.read_op(burst(39, false, 0xd000, 2, rng), 131);
  ref.read_beat(e17, 0, w14.data[0], kRespOkay);
  ref.read_beat(e17, 1, w12.data[1], kRespOkay);
  expect(!take_failures(), "unacknowledged write may be missing from a flush");

  // Poison only where the model allows it
  auto e10 = ref.read_op(burst(20, false, 0x5000, 1, rng), 80);
  ref.read_beat(e10, 0, zero_beat(), kRespSlvErr);
  expect(take_failures(), "SLVERR on a clean beat rejected");
  ref.mark_suspect_frame(5);
  auto e11 = ref.read_op(burst(21, false, 0x5000, 2, rng), 81);
  ref.read_beat(e11, 0, zero_beat(), kRespSlvErr);
  ref.read_beat(e11, 1, w2.data[1], kRespOkay);
  expect(!take_failures(), "suspect beats may be poisoned or correct");
  auto w8 = burst(22, true, 0x5000, 1, rng, 0x0000ffffu);
  ref.write_op(w8, 82);
  ref.write_ack(22, kRespSlvErr);
  expect(!take_failures(), "partial write to a suspect beat may be SLVERR");
  auto w9 = burst(23, true, 0x5000, 1, rng);
  ref.write_op(w9, 83);
  ref.write_ack(23, kRespOkay);
  auto e12 = ref.read_op(burst(24, false, 0x5000, 1, rng), 84);
  ref.read_beat(e12, 0, zero_beat(), kRespSlvErr);
  expect(take_failures(), "full-beat write clears the poison");
}

}  // namespace

int main() {
  // Failures provoked on purpose are counted, not printed
  failures().quiet = true;
  test_crc();
  test_dram();
  test_dram_faults();
  test_dram_interleave();
  test_nand();
  test_ref();
  if (errors) {
    std::printf("FAIL model_selftest: %d of %d checks failed\n", errors, checks);
    return 1;
  }
  std::printf("PASS model_selftest (%d checks)\n", checks);
  return 0;
}
