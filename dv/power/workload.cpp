#include <verilated.h>
#include <verilated_vcd_c.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdfh_top.h"

namespace {

constexpr int NUM_PORTS = 8;
constexpr int NUM_PAIRS = NUM_PORTS / 2;
constexpr int NUM_RINGS = 16;
constexpr int CHANNELS = 64;
constexpr uint64_t PTP_BASE_NS = 1700000000000000000ull;
constexpr uint64_t CSR_TIMEOUT = 20000;

// full load: loss per copy, the lag of the trailing line and the retransmission round trip
constexpr uint64_t LOSS_ONE_IN = 200;
constexpr uint64_t SKEW_CYCLES = 4608;
constexpr uint64_t ROUND_TRIP_CYCLES = 768;
constexpr uint64_t WRITE_RESPONSE_CYCLES = 40;
constexpr uint64_t WARM_UP_CYCLES = SKEW_CYCLES + 2000;

// session closed: a heartbeat every 100 us
constexpr uint64_t HEARTBEAT_CYCLES = 38400;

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
constexpr uint32_t BASE_RINGS = 0x02000;
constexpr uint32_t BASE_SESSIONS = 0x03000;
constexpr uint32_t BASE_TEMPLATES = 0x04000;
constexpr uint32_t BASE_DESCRIPTORS = 0x08000;
constexpr uint32_t BASE_CHANNELS = 0x10000;
constexpr uint32_t BASE_COUNTERS = 0x40000;
constexpr uint32_t RING_DROPPED = 0x2C;
constexpr int COUNTER_GAPS = 5;
constexpr int COUNTER_RECOVERED = 6;
constexpr int COUNTER_LOST = 7;

// request template: start sequence (8 bytes) and count (4 bytes), little endian
constexpr int TEMPLATE_LENGTH = 64;
constexpr int REQUEST_SEQ_OFFSET = 42;
constexpr int REQUEST_COUNT_OFFSET = 50;

constexpr int LINE_A = 0;
constexpr int LINE_B = 1;
constexpr int LINE_RETRANS = 2;

struct Failure {
  std::string text;
};

struct Frame {
  uint64_t due;
  std::vector<uint8_t> bytes;
};

// a port takes the earliest due frame of its sources, replies first
struct Mac {
  std::deque<Frame> lead;
  std::deque<Frame> lag;
  std::deque<Frame> replies;
  bool active = false;
  std::vector<uint8_t> frame;
  size_t offset = 0;
  uint64_t sent = 0;
};

struct Packet {
  int count;
  std::vector<uint8_t> payload;
};

struct Counts {
  uint64_t records = 0;
  uint64_t lost_records = 0;
  uint64_t dma_beats = 0;
  uint64_t requests = 0;
  uint64_t replies = 0;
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

uint64_t get_le(const std::vector<uint8_t>& bytes, size_t offset, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) value |= uint64_t(bytes[offset + i]) << (8 * i);
  return value;
}

// lookup key of a channel's line, as the feed generator of the top-level tests writes it
uint32_t source_ip(int line, int port) { return 0x0A000001u | line << 16 | port << 8; }
uint32_t group_ip(int channel, int line) {
  return 0xE9000000u | (channel >> 8) << 16 | (channel & 0xFF) << 8 | (1 + line);
}
int a_port(int channel) { return 2 * (channel % NUM_PAIRS); }
uint16_t live_port(int channel) { return uint16_t(20000 + channel); }
uint16_t reply_port(int channel) { return uint16_t(40000 + channel); }

// half the channels of every pair lead on line A, the other half on line B
bool a_leads(int channel) { return (channel / NUM_PAIRS) % 2 == 0; }

// ethernet, ipv4 and udp around a payload
std::vector<uint8_t> udp_frame(uint32_t src, uint32_t dst, uint16_t sport, uint16_t dport, int line,
                               int port, const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> f(42 + payload.size());
  const uint8_t head[14] = {0x01, 0x00, 0x5e, 0x00, 0x00, 0x01, 0x02, 0x00,
                            0x00, 0x00, uint8_t(line), uint8_t(port), 0x08, 0x00};
  memcpy(f.data(), head, sizeof head);
  f[14] = 0x45;
  put16(f, 16, 28 + payload.size());
  f[22] = 64;
  f[23] = 17;
  for (int i = 0; i < 4; i++) {
    f[26 + i] = uint8_t(src >> (24 - 8 * i));
    f[30 + i] = uint8_t(dst >> (24 - 8 * i));
  }
  put16(f, 24, ~ones_sum(&f[14], 20) & 0xFFFF);
  put16(f, 34, sport);
  put16(f, 36, dport);
  put16(f, 38, 8 + payload.size());
  memcpy(&f[42], payload.data(), payload.size());
  uint32_t pseudo = ones_sum(&f[26], 8) + 17 + 8 + uint32_t(payload.size());
  uint16_t sum = ~ones_sum(&f[34], 8 + payload.size(), pseudo) & 0xFFFF;
  put16(f, 40, sum ? sum : 0xFFFF);
  if (f.size() < 60) f.resize(60, 0);
  return f;
}

std::vector<uint8_t> live_frame(int channel, int line, const std::vector<uint8_t>& payload) {
  int port = a_port(channel) + line;
  return udp_frame(source_ip(line, port), group_ip(channel, line), uint16_t(30000 + port),
                   live_port(channel), line, port, payload);
}

std::vector<uint8_t> reply_frame(int channel, const std::vector<uint8_t>& payload) {
  int port = a_port(channel);
  return udp_frame(source_ip(LINE_RETRANS, port), group_ip(channel, LINE_RETRANS), 31000,
                   reply_port(channel), LINE_RETRANS, port, payload);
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
  void sample();
  void csr_write(uint32_t addr, uint32_t data);
  uint32_t csr_read(uint32_t addr);
  void insert_key(uint32_t src, uint32_t dst, uint16_t dport, int port, int channel, int line);
  void setup();
  void generate();
  void on_request(const std::vector<uint8_t>& frame);
  void full_load();
  void session_closed();
  void drain(uint64_t quiet_cycles);
  void check_full();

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
  Counts total_;
  Counts traced_;

  // live traffic of the full load
  bool generating_ = false;
  uint64_t horizon_ = 0;
  uint64_t next_at_[NUM_PAIRS] = {};
  uint64_t next_seq_[CHANNELS] = {};
  std::map<uint64_t, Packet> history_[CHANNELS];
  uint64_t last_request_ = 0;

  // retransmission server and host memory
  std::vector<uint8_t> request_;
  std::deque<uint64_t> responses_;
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
    if (!mac.active) {
      std::deque<Frame>* pick = nullptr;
      for (auto* source : {&mac.replies, &mac.lead, &mac.lag}) {
        if (!source->empty() && source->front().due <= cycle_ &&
            (!pick || source->front().due < pick->front().due)) {
          pick = source;
        }
      }
      if (pick) {
        mac.frame = std::move(pick->front().bytes);
        pick->pop_front();
        mac.active = true;
        mac.offset = 0;
      }
    }
    uint32_t keep = 0;
    for (int w = 0; w < 4; w++) t.i_rx_tdata[p * 4 + w] = 0;
    if (mac.active) {
      size_t count = std::min<size_t>(16, mac.frame.size() - mac.offset);
      for (size_t b = 0; b < count; b++) {
        t.i_rx_tdata[p * 4 + b / 4] |= uint32_t(mac.frame[mac.offset + b]) << (8 * (b % 4));
      }
      keep = count == 16 ? 0xFFFF : (1u << count) - 1;
      valid |= 1u << p;
      mac.offset += count;
      if (mac.offset == mac.frame.size()) {
        last |= 1u << p;
        mac.active = false;
        mac.sent++;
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
  t.i_axi_bvalid = !responses_.empty() && responses_.front() <= cycle_;
  t.i_axi_bid = 0;
  t.i_axi_bresp = 0;
}

// outputs are sampled with the clock low, so valid and ready give the handshake of the next edge
void Workload::sample() {
  Vdfh_top& t = *top_;
  Counts before = total_;
  if (t.o_out_tvalid) {
    if (!out_in_record_) {
      uint32_t type = t.o_out_tdata[0] & 0xFF;
      total_.records++;
      if (type == 0x01) messages_out_++;
      if (type == 0x02) total_.lost_records++;
    }
    out_in_record_ = !t.o_out_tlast;
  }
  if (t.o_req_tvalid) {
    for (int b = 0; b < 16; b++) {
      if (t.o_req_tkeep >> b & 1) request_.push_back(uint8_t(t.o_req_tdata[b / 4] >> (8 * (b % 4))));
    }
    if (t.o_req_tlast) {
      on_request(request_);
      request_.clear();
    }
  }
  if (t.o_axi_wvalid) {
    total_.dma_beats++;
    if (t.o_axi_wlast) responses_.push_back(cycle_ + WRITE_RESPONSE_CYCLES);
  }
  if (t.i_axi_bvalid && t.o_axi_bready) responses_.pop_front();
  if (tracing_) {
    traced_.records += total_.records - before.records;
    traced_.lost_records += total_.lost_records - before.lost_records;
    traced_.dma_beats += total_.dma_beats - before.dma_beats;
    traced_.requests += total_.requests - before.requests;
    traced_.replies += total_.replies - before.replies;
  }
}

void Workload::tick() {
  if (generating_) generate();
  drive();
  top_->i_clk = 0;
  top_->eval();
  if (tracing_) vcd_->dump(context_->time());
  sample();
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

void Workload::insert_key(uint32_t src, uint32_t dst, uint16_t dport, int port, int channel,
                          int line) {
  csr_write(REG_LKP_KEY_SRC, src);
  csr_write(REG_LKP_KEY_DST, dst);
  csr_write(REG_LKP_KEY_PORT, dport | port << 16);
  csr_write(REG_LKP_VALUE, channel | line << 16);
  csr_write(REG_LKP_COMMAND, 1);
  uint64_t start = cycle_;
  while (csr_read(REG_STATUS) & 2) {
    if (cycle_ - start > 5000) throw Failure{"lookup insert stayed busy"};
  }
}

// Both workloads run on one configuration: 64 first-arrival channels in retransmission recovery,
// each to the stream and to one of 16 rings, one recovery session per port pair.
void Workload::setup() {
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

  // requests leave on the pair's A port, with no token limit
  for (int pair = 0; pair < NUM_PAIRS; pair++) {
    std::vector<uint8_t> header = udp_frame(0x0A000064, 0x0A0000FE, 0, 32000, 0, 2 * pair,
                                            std::vector<uint8_t>(TEMPLATE_LENGTH - 42, 0));
    for (int w = 0; w < TEMPLATE_LENGTH / 4; w++) {
      uint32_t word = 0;
      for (int b = 0; b < 4; b++) word |= uint32_t(header[4 * w + b]) << (8 * b);
      csr_write(BASE_TEMPLATES + 0x40 * pair + 4 * w, word);
    }
    const uint32_t session[6] = {1u | uint32_t(TEMPLATE_LENGTH) << 8 | uint32_t(2 * pair) << 16 |
                                     14u << 24,
                                 uint32_t(REQUEST_SEQ_OFFSET) | 1u << 8 |
                                     uint32_t(REQUEST_COUNT_OFFSET) << 16 | 1u << 24,
                                 0,
                                 64,
                                 3u | 20u << 8,
                                 0};
    for (int w = 5; w >= 0; w--) csr_write(BASE_SESSIONS + 0x20 * pair + 4 * w, session[w]);
  }

  for (int channel = 0; channel < CHANNELS; channel++) {
    int ring = channel % NUM_RINGS;
    int session = channel % NUM_PAIRS;
    const uint32_t words[8] = {1u | 1u << 3 | 1u << 10 | 1u << 11 | uint32_t(ring) << 12 |
                                   uint32_t(session) << 16,
                               0,
                               128u | uint32_t(reply_port(channel)) << 16,
                               1,
                               0,
                               1000,
                               0xFFFFFFFFu,
                               1};
    for (int w = 7; w >= 0; w--) csr_write(BASE_CHANNELS + 0x20 * channel + 4 * w, words[w]);
    for (int line = 0; line < 2; line++) {
      int port = a_port(channel) + line;
      insert_key(source_ip(line, port), group_ip(channel, line), live_port(channel), port, channel,
                 line);
    }
    insert_key(source_ip(LINE_RETRANS, a_port(channel)), group_ip(channel, LINE_RETRANS),
               reply_port(channel), a_port(channel), channel, LINE_RETRANS);
    next_seq_[channel] = 1;
  }

  // rings of 16 MiB, never full within a run, so no consumer updates are needed
  for (int ring = 0; ring < NUM_RINGS; ring++) {
    uint32_t base = BASE_RINGS + 0x40 * ring;
    csr_write(base + 0x00, 0);
    csr_write(base + 0x04, 0x100 + ring);
    csr_write(base + 0x08, 24);
    csr_write(base + 0x18, 0x40 * ring);
    csr_write(base + 0x1C, 0x200);
    csr_write(base + 0x14, 0);
    csr_write(base + 0x0C, 1);
  }
  csr_write(REG_PMU_IDLE, 256);
  csr_write(REG_PMU_CONTROL, 3);
}

// every pair at line rate less one cycle per frame, which leaves the A port room for replies
void Workload::generate() {
  if (cycle_ >= horizon_) return;
  for (int pair = 0; pair < NUM_PAIRS; pair++) {
    if (cycle_ < next_at_[pair]) continue;
    int channel = pair + NUM_PAIRS * int(rng_() % (CHANNELS / NUM_PAIRS));
    int pick = int(rng_() % 100);
    int count = pick < 50 ? 1 : pick < 80 ? 2 + int(rng_() % 3) : 5 + int(rng_() % 12);
    uint64_t seq = next_seq_[channel];
    std::vector<uint8_t> body = payload(seq, count, rng_);
    next_seq_[channel] += count;
    messages_sent_ += count;
    history_[channel][seq] = {count, body};
    int lead = a_leads(channel) ? LINE_A : LINE_B;
    int lag = LINE_A + LINE_B - lead;
    std::vector<uint8_t> lead_frame = live_frame(channel, lead, body);
    next_at_[pair] = cycle_ + wire_cycles(lead_frame.size()) + 1;
    if (rng_() % LOSS_ONE_IN != 0) {
      mac_[a_port(channel) + lead].lead.push_back({cycle_, std::move(lead_frame)});
    }
    if (rng_() % LOSS_ONE_IN != 0) {
      mac_[a_port(channel) + lag].lag.push_back({cycle_ + SKEW_CYCLES, live_frame(channel, lag, body)});
    }
  }
}

// the server answers a request with every stored packet that overlaps it
void Workload::on_request(const std::vector<uint8_t>& frame) {
  total_.requests++;
  last_request_ = cycle_;
  if (frame.size() < size_t(REQUEST_COUNT_OFFSET + 4)) throw Failure{"request frame too short"};
  int channel = int(frame[34] << 8 | frame[35]) - 40000;
  if (channel < 0 || channel >= CHANNELS) throw Failure{"request frame names no channel"};
  uint64_t start = get_le(frame, REQUEST_SEQ_OFFSET, 8);
  uint64_t end = start + get_le(frame, REQUEST_COUNT_OFFSET, 4);
  auto& history = history_[channel];
  auto it = history.upper_bound(start);
  if (it != history.begin()) --it;
  for (; it != history.end() && it->first < end; ++it) {
    if (it->first + uint64_t(it->second.count) <= start) continue;
    mac_[a_port(channel)].replies.push_back(
        {cycle_ + ROUND_TRIP_CYCLES, reply_frame(channel, it->second.payload)});
    total_.replies++;
  }
}

void Workload::full_load() {
  setup();
  uint64_t traffic = cycle_ + 20;
  for (int pair = 0; pair < NUM_PAIRS; pair++) next_at_[pair] = traffic + 3 * pair;
  horizon_ = traffic + WARM_UP_CYCLES + window_ + 2000;
  generating_ = true;
  wait(WARM_UP_CYCLES + 20);
  tracing_ = true;
  wait(window_);
  tracing_ = false;
  vcd_->close();
  while (cycle_ < horizon_) tick();
  generating_ = false;

  // a heartbeat per channel on both lines reveals a loss at the end of its traffic
  for (int channel = 0; channel < CHANNELS; channel++) {
    std::vector<uint8_t> beat = payload(next_seq_[channel], 0, rng_);
    for (int line = LINE_A; line <= LINE_B; line++) {
      mac_[a_port(channel) + line].lead.push_back({cycle_ + SKEW_CYCLES, live_frame(channel, line, beat)});
    }
  }
  drain(20000);
  check_full();
}

// two ports carry one heartbeat each every 100 us and nothing else
void Workload::session_closed() {
  setup();
  std::vector<uint8_t> body = payload(1, 2, rng_);
  messages_sent_ += 2;
  mac_[0].lead.push_back({cycle_ + 10, live_frame(0, LINE_A, body)});
  mac_[1].lead.push_back({cycle_ + 30, live_frame(0, LINE_B, body)});
  wait(3000);
  for (uint64_t at = cycle_ + HEARTBEAT_CYCLES / 2; at < cycle_ + window_; at += HEARTBEAT_CYCLES) {
    std::vector<uint8_t> beat = payload(3, 0, rng_);
    mac_[0].lead.push_back({at, live_frame(0, LINE_A, beat)});
    mac_[1].lead.push_back({at + 25, live_frame(0, LINE_B, beat)});
  }
  tracing_ = true;
  wait(window_);
  tracing_ = false;
  vcd_->close();
  drain(3000);
}

// traffic ends once every port is idle and no request has come for the given time
void Workload::drain(uint64_t quiet_cycles) {
  uint64_t start = cycle_;
  auto busy = [&] {
    for (auto& mac : mac_) {
      if (mac.active || !mac.lead.empty() || !mac.lag.empty() || !mac.replies.empty()) return true;
    }
    return cycle_ - last_request_ < quiet_cycles || !responses_.empty();
  };
  while (busy()) {
    tick();
    if (cycle_ - start > 400000) throw Failure{"traffic did not drain"};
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
  if (total_.lost_records != 0) throw Failure{"lost-range records on the stream"};
}

// the full load counts only if its traced window held every kind of work it claims
void Workload::check_full() {
  uint64_t gaps = 0, recovered = 0, lost = 0, dropped = 0;
  for (int channel = 0; channel < CHANNELS; channel++) {
    uint32_t base = BASE_COUNTERS + 0x40 * channel;
    gaps += csr_read(base + 8 * COUNTER_GAPS);
    recovered += csr_read(base + 8 * COUNTER_RECOVERED);
    lost += csr_read(base + 8 * COUNTER_LOST);
  }
  for (int ring = 0; ring < NUM_RINGS; ring++) dropped += csr_read(BASE_RINGS + 0x40 * ring + RING_DROPPED);
  printf("full: %" PRIu64 " gaps, %" PRIu64 " messages recovered, %" PRIu64 " lost, %" PRIu64
         " ring records dropped, %" PRIu64 " requests, %" PRIu64 " replies, %" PRIu64 " DMA beats\n",
         gaps, recovered, lost, dropped, total_.requests, total_.replies, total_.dma_beats);
  printf("full, traced window: %" PRIu64 " records, %" PRIu64 " DMA beats, %" PRIu64 " requests, %" PRIu64
         " replies\n",
         traced_.records, traced_.dma_beats, traced_.requests, traced_.replies);
  if (gaps == 0 || recovered == 0) throw Failure{"no gap opened or none was recovered"};
  if (lost != 0) throw Failure{"sequences lost"};
  if (dropped != 0) throw Failure{"ring records dropped"};
  if (total_.dma_beats < messages_sent_) throw Failure{"fewer DMA beats than messages"};
  if (traced_.records == 0 || traced_.dma_beats == 0 || traced_.requests == 0 || traced_.replies == 0) {
    throw Failure{"the traced window lacks records, DMA writes, requests or replies"};
  }
}

int Workload::run() {
  try {
    vcd_.reset(new VerilatedVcdC);
    top_->trace(vcd_.get(), 99);
    vcd_->open(vcd_path_.c_str());
    if (window_ == 0) throw Failure{"+window= must give the traced cycles"};
    if (workload_ == "full") {
      full_load();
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
