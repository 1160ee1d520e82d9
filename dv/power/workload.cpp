#include <verilated.h>
#include <verilated_vcd_c.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdfh_top.h"

namespace {

constexpr int NUM_PORTS = 8;
constexpr uint64_t PTP_BASE_NS = 1700000000000000000ull;
constexpr uint64_t HEARTBEAT_CYCLES = 38400;
constexpr uint64_t CSR_TIMEOUT = 20000;

// register map
constexpr uint32_t REG_STATUS = 0x00010;
constexpr uint32_t REG_LKP_KEY_SRC = 0x00040;
constexpr uint32_t REG_LKP_KEY_DST = 0x00044;
constexpr uint32_t REG_LKP_KEY_PORT = 0x00048;
constexpr uint32_t REG_LKP_VALUE = 0x0004C;
constexpr uint32_t REG_LKP_COMMAND = 0x00050;
constexpr uint32_t REG_PMU_CONTROL = 0x00080;
constexpr uint32_t REG_PMU_IDLE = 0x00088;
constexpr uint32_t BASE_PORT_COUNTERS = 0x01000;
constexpr uint32_t BASE_DESCRIPTORS = 0x08000;
constexpr uint32_t BASE_CHANNELS = 0x10000;

struct Failure {
  std::string text;
};

struct Frame {
  uint64_t cycle;
  std::vector<uint8_t> bytes;
  int messages;
};

struct Mac {
  std::deque<Frame> queue;
  bool active = false;
  Frame frame;
  size_t offset = 0;
  uint64_t sent = 0;
};

uint16_t ones_sum(const uint8_t* data, size_t length, uint32_t sum = 0) {
  for (size_t i = 0; i < length; i += 2) {
    sum += uint32_t(data[i]) << 8 | (i + 1 < length ? data[i + 1] : 0);
  }
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return uint16_t(sum);
}

void put16(std::vector<uint8_t>& bytes, size_t offset, uint32_t value) {
  bytes[offset] = uint8_t(value >> 8);
  bytes[offset + 1] = uint8_t(value);
}

// lookup key of a channel's line on a port, as the feed generator of the top-level tests writes it
uint32_t source_ip(int line, int port) { return 0x0A000001u | line << 16 | port << 8; }
uint32_t group_ip(int channel, int line) {
  return 0xE9000000u | (channel >> 8) << 16 | (channel & 0xFF) << 8 | (1 + line);
}

// ethernet, ipv4 and udp around a payload
std::vector<uint8_t> udp_frame(int channel, int line, int port, const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> f(42 + payload.size());
  const uint8_t head[14] = {0x01, 0x00, 0x5e, 0x00, 0x00, 0x01, 0x02, 0x00,
                            0x00, 0x00, uint8_t(line), uint8_t(port), 0x08, 0x00};
  memcpy(f.data(), head, sizeof head);
  uint32_t src = source_ip(line, port), dst = group_ip(channel, line);
  f[14] = 0x45;
  put16(f, 16, 28 + payload.size());
  f[22] = 64;
  f[23] = 17;
  for (int i = 0; i < 4; i++) {
    f[26 + i] = uint8_t(src >> (24 - 8 * i));
    f[30 + i] = uint8_t(dst >> (24 - 8 * i));
  }
  put16(f, 24, ~ones_sum(&f[14], 20) & 0xFFFF);
  put16(f, 34, 30000 + port);
  put16(f, 36, 20000 + channel);
  put16(f, 38, 8 + payload.size());
  memcpy(&f[42], payload.data(), payload.size());
  uint32_t pseudo = ones_sum(&f[26], 8) + 17 + 8 + uint32_t(payload.size());
  uint16_t sum = ~ones_sum(&f[34], 8 + payload.size(), pseudo) & 0xFFFF;
  put16(f, 40, sum ? sum : 0xFFFF);
  if (f.size() < 60) f.resize(60, 0);
  return f;
}

// per-message numbering: 64-bit sequence, 16-bit count, messages with a 16-bit length in front
std::vector<uint8_t> payload(uint64_t seq, int count, std::mt19937_64& rng) {
  std::vector<uint8_t> p(10);
  for (int i = 0; i < 8; i++) p[i] = uint8_t(seq >> (8 * i));
  p[8] = uint8_t(count);
  p[9] = uint8_t(count >> 8);
  for (int m = 0; m < count; m++) {
    int body = 8 + int(rng() % 57);
    p.push_back(uint8_t(body + 2));
    p.push_back(0);
    for (int b = 0; b < body; b++) p.push_back(uint8_t(rng()));
  }
  return p;
}

// cycles that a frame holds a 25GbE wire, with preamble, gap and fcs
uint64_t wire_cycles(size_t bytes) { return ((bytes + 24) * 8 * 384 + 24999) / 25000; }

class Workload {
 public:
  Workload(int argc, char** argv);
  int run();

 private:
  void tick();
  void wait(uint64_t cycles);
  void drive();
  void csr_write(uint32_t addr, uint32_t data);
  uint32_t csr_read(uint32_t addr);
  void setup(int channels);
  void full_load();
  void session_closed();
  void drain();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdfh_top> top_;
  std::unique_ptr<VerilatedVcdC> vcd_;
  std::mt19937_64 rng_{1};
  std::string workload_;
  std::string vcd_path_;
  uint64_t window_ = 0;
  uint64_t cycle_ = 0;
  bool tracing_ = false;
  Mac mac_[NUM_PORTS];
  uint64_t messages_sent_ = 0;
  uint64_t messages_out_ = 0;
  bool out_in_record_ = false;
};

Workload::Workload(int argc, char** argv) : context_(new VerilatedContext) {
  context_->commandArgs(argc, argv);
  context_->traceEverOn(true);
  top_.reset(new Vdfh_top(context_.get()));
  const char* arg = context_->commandArgsPlusMatch("workload=");
  workload_ = *arg ? arg + strlen("+workload=") : "full";
  arg = context_->commandArgsPlusMatch("vcd=");
  vcd_path_ = *arg ? arg + strlen("+vcd=") : workload_ + ".vcd";
  arg = context_->commandArgsPlusMatch("window=");
  window_ = *arg ? strtoull(arg + strlen("+window="), nullptr, 0) : 0;
}

void Workload::drive() {
  Vdfh_top& t = *top_;
  t.i_ptp_time_ns = PTP_BASE_NS + cycle_ * 1000 / 384;
  uint32_t valid = 0, last = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    Mac& mac = mac_[p];
    if (!mac.active && !mac.queue.empty() && mac.queue.front().cycle <= cycle_) {
      mac.frame = std::move(mac.queue.front());
      mac.queue.pop_front();
      mac.active = true;
      mac.offset = 0;
    }
    uint32_t keep = 0;
    for (int w = 0; w < 4; w++) t.i_rx_tdata[p * 4 + w] = 0;
    if (mac.active) {
      size_t count = std::min<size_t>(16, mac.frame.bytes.size() - mac.offset);
      for (size_t b = 0; b < count; b++) {
        t.i_rx_tdata[p * 4 + b / 4] |= uint32_t(mac.frame.bytes[mac.offset + b]) << (8 * (b % 4));
      }
      keep = count == 16 ? 0xFFFF : (1u << count) - 1;
      valid |= 1u << p;
      mac.offset += count;
      if (mac.offset == mac.frame.bytes.size()) {
        last |= 1u << p;
        mac.active = false;
        mac.sent++;
        messages_sent_ += mac.frame.messages;
      }
    }
    uint32_t& keep_word = t.i_rx_tkeep[p / 2];
    keep_word = (keep_word & ~(0xFFFFu << (16 * (p % 2)))) | keep << (16 * (p % 2));
  }
  t.i_rx_tvalid = valid;
  t.i_rx_tlast = last;
  t.i_rx_tuser = 0;
  t.i_out_tready = 1;
  t.i_req_tready = 1;
  t.i_axi_awready = 1;
  t.i_axi_wready = 1;
  t.i_axi_bvalid = 0;
}

void Workload::tick() {
  drive();
  top_->i_clk = 0;
  top_->eval();
  if (tracing_) vcd_->dump(context_->time());
  if (top_->o_out_tvalid) {
    if (!out_in_record_ && (top_->o_out_tdata[0] & 0xFF) == 0x01) messages_out_++;
    out_in_record_ = !top_->o_out_tlast;
  }
  context_->timeInc(1302);
  top_->i_clk = 1;
  top_->eval();
  if (tracing_) vcd_->dump(context_->time());
  context_->timeInc(1302);
  cycle_++;
}

void Workload::wait(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

void Workload::csr_write(uint32_t addr, uint32_t data) {
  Vdfh_top& t = *top_;
  bool addr_done = false, data_done = false;
  uint64_t start = cycle_;
  t.i_csr_awaddr = addr;
  t.i_csr_wdata = data;
  t.i_csr_wstrb = 0xF;
  t.i_csr_bready = 1;
  while (true) {
    t.i_csr_awvalid = !addr_done;
    t.i_csr_wvalid = !data_done;
    top_->i_clk = 0;
    top_->eval();
    bool aw = t.o_csr_awready && !addr_done, w = t.o_csr_wready && !data_done;
    bool b = t.o_csr_bvalid;
    tick();
    addr_done |= aw;
    data_done |= w;
    if (b) break;
    if (cycle_ - start > CSR_TIMEOUT) throw Failure{"AXI4-Lite write timed out"};
  }
  t.i_csr_awvalid = 0;
  t.i_csr_wvalid = 0;
}

uint32_t Workload::csr_read(uint32_t addr) {
  Vdfh_top& t = *top_;
  bool addr_done = false;
  uint64_t start = cycle_;
  t.i_csr_araddr = addr;
  t.i_csr_rready = 1;
  while (true) {
    t.i_csr_arvalid = !addr_done;
    top_->i_clk = 0;
    top_->eval();
    bool ar = t.o_csr_arready && !addr_done;
    bool r = t.o_csr_rvalid;
    uint32_t data = t.o_csr_rdata;
    tick();
    addr_done |= ar;
    if (r) {
      t.i_csr_arvalid = 0;
      return data;
    }
    if (cycle_ - start > CSR_TIMEOUT) throw Failure{"AXI4-Lite read timed out"};
  }
}

// one descriptor, a first-arrival channel per A/B pair, and both keys
void Workload::setup(int channels) {
  top_->i_rst_n = 0;
  top_->i_test_mode = 0;
  wait(8);
  top_->i_rst_n = 1;
  uint64_t start = cycle_;
  while (!(csr_read(REG_STATUS) & 1)) {
    if (cycle_ - start > 20000) throw Failure{"initialization did not complete"};
  }
  const uint32_t descriptor[8] = {0 | 1u << 8 | 1u << 10 | 8u << 16 | 1u << 24, 1u << 1, 0,
                                  10 | 0u << 8 | 1u << 16, 0, 0, 0, 0};
  for (int w = 0; w < 8; w++) csr_write(BASE_DESCRIPTORS + 4 * w, descriptor[w]);
  for (int channel = 0; channel < channels; channel++) {
    const uint32_t words[8] = {1u | 1u << 10, 0, 0, 0, 0, 0, 0xFFFFFFFFu, 1};
    for (int w = 7; w >= 0; w--) csr_write(BASE_CHANNELS + 0x20 * channel + 4 * w, words[w]);
    for (int line = 0; line < 2; line++) {
      int port = 2 * (channel % (NUM_PORTS / 2)) + line;
      csr_write(REG_LKP_KEY_SRC, source_ip(line, port));
      csr_write(REG_LKP_KEY_DST, group_ip(channel, line));
      csr_write(REG_LKP_KEY_PORT, (20000 + channel) | port << 16);
      csr_write(REG_LKP_VALUE, channel | line << 16);
      csr_write(REG_LKP_COMMAND, 1);
      start = cycle_;
      while (csr_read(REG_STATUS) & 2) {
        if (cycle_ - start > 5000) throw Failure{"lookup insert stayed busy"};
      }
    }
  }
  csr_write(REG_PMU_IDLE, 256);
  csr_write(REG_PMU_CONTROL, 3);
}

// every port at line rate, A on even ports and the B copy on the odd port beside it
void Workload::full_load() {
  const int channels = 64;
  setup(channels);
  std::vector<uint64_t> next_seq(channels, 1);
  uint64_t horizon = cycle_ + 2000 + window_ + 2000;
  for (int pair = 0; pair < NUM_PORTS / 2; pair++) {
    uint64_t at = cycle_ + 20 + 3 * pair;
    while (at < horizon) {
      int channel = pair + (NUM_PORTS / 2) * int(rng_() % (channels / (NUM_PORTS / 2)));
      int pick = int(rng_() % 100);
      int count = pick < 50 ? 1 : pick < 80 ? 2 + int(rng_() % 3) : 5 + int(rng_() % 12);
      std::vector<uint8_t> body = payload(next_seq[channel], count, rng_);
      next_seq[channel] += count;
      std::vector<uint8_t> a = udp_frame(channel, 0, 2 * pair, body);
      std::vector<uint8_t> b = udp_frame(channel, 1, 2 * pair + 1, body);
      uint64_t length = wire_cycles(a.size());
      mac_[2 * pair].queue.push_back({at, std::move(a), count});
      mac_[2 * pair + 1].queue.push_back({at + 40, std::move(b), 0});
      at += length;
    }
  }
  wait(2000);
  tracing_ = true;
  wait(window_);
  tracing_ = false;
  vcd_->close();
  drain();
}

// two ports carry one heartbeat each every 100 us and nothing else
void Workload::session_closed() {
  setup(1);
  std::vector<uint8_t> body = payload(1, 2, rng_);
  mac_[0].queue.push_back({cycle_ + 10, udp_frame(0, 0, 0, body), 2});
  mac_[1].queue.push_back({cycle_ + 30, udp_frame(0, 1, 1, body), 0});
  wait(3000);
  for (uint64_t at = cycle_ + HEARTBEAT_CYCLES / 2; at < cycle_ + window_; at += HEARTBEAT_CYCLES) {
    std::vector<uint8_t> beat = payload(3, 0, rng_);
    mac_[0].queue.push_back({at, udp_frame(0, 0, 0, beat), 0});
    mac_[1].queue.push_back({at + 25, udp_frame(0, 1, 1, beat), 0});
  }
  tracing_ = true;
  wait(window_);
  tracing_ = false;
  vcd_->close();
  drain();
}

// the workload counts only if the block handled it: every frame counted and every message out
void Workload::drain() {
  for (auto& mac : mac_) mac.queue.clear();
  while (std::any_of(std::begin(mac_), std::end(mac_), [](const Mac& m) { return m.active; })) {
    tick();
  }
  wait(3000);
  uint64_t frames = 0, sent = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    frames += csr_read(BASE_PORT_COUNTERS + 0x40 * p);
    sent += mac_[p].sent;
  }
  printf("%s: %" PRIu64 " cycles traced, %" PRIu64 " frames sent, %" PRIu64 " counted, %" PRIu64
         " messages sent, %" PRIu64 " out\n",
         workload_.c_str(), window_, sent, frames, messages_sent_, messages_out_);
  if (frames != sent) throw Failure{"port FRAMES counters do not match the frames sent"};
  if (messages_out_ != messages_sent_) throw Failure{"messages lost or duplicated"};
}

int Workload::run() {
  try {
    vcd_.reset(new VerilatedVcdC);
    top_->trace(vcd_.get(), 99);
    vcd_->open(vcd_path_.c_str());
    if (window_ == 0) throw Failure{"+window= must give the traced cycles"};
    if (workload_ == "full") {
      full_load();
      if (messages_out_ == 0) throw Failure{"no message left the block"};
    } else if (workload_ == "closed") {
      session_closed();
    } else {
      throw Failure{"unknown workload " + workload_};
    }
  } catch (const Failure& failure) {
    fprintf(stderr, "error: %s at cycle %" PRIu64 "\n", failure.text.c_str(), cycle_);
    return 1;
  }
  top_->final();
  printf("PASS %s\n", workload_.c_str());
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Workload workload(argc, argv);
  return workload.run();
}
