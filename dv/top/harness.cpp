#include <verilated.h>

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "Vdfh_top.h"
#include "model.h"
#include "pcap.h"

using namespace dfh;

namespace {

constexpr uint64_t PTP_BASE_NS = 1700000000000000000ull;
constexpr uint64_t INIT_LIMIT = 8200;
constexpr uint64_t CSR_TIMEOUT = 10000;
constexpr uint64_t QUIET_CYCLES = 3000;
constexpr int SLOT = 64;

uint64_t ptp_time(uint64_t cycle) { return PTP_BASE_NS + cycle * 1000 / 384; }

struct Failure {
  std::string text;
};

// scenario

struct Scenario {
  std::string name;
  std::vector<std::pair<int, std::array<uint32_t, 8>>> descriptors;
  std::vector<std::pair<int, std::array<uint32_t, 8>>> channels;
  struct Key {
    uint32_t src, dst, dport, port, channel, line;
  };
  std::vector<Key> keys;
  struct Ring {
    int index;
    uint64_t base;
    unsigned size_log2;
    uint64_t writeback;
    uint32_t irq_count, irq_time;
  };
  std::vector<Ring> rings;
  std::map<int, std::string> feeds;
  std::set<std::pair<int, int>> fcs;
  std::map<std::pair<int, int>, std::string> causes;
  std::map<std::string, std::string> params;
  std::vector<std::pair<uint64_t, std::vector<std::string>>> events;
  std::map<int, std::map<std::string, std::string>> sessions;
  std::map<int, std::map<std::string, std::string>> servers;
  std::map<int, std::string> replies;
  struct ReplyFrame {
    int channel;
    std::string session;
    uint64_t first, count;
  };
  std::map<int, std::vector<ReplyFrame>> reply_frames;
  std::map<std::tuple<int, std::string, uint64_t>, std::vector<uint8_t>> sources;
  std::vector<std::vector<std::string>> checks;

  std::string param(const std::string& key, const std::string& fallback = "") const {
    auto it = params.find(key);
    return it == params.end() ? fallback : it->second;
  }
  long param_int(const std::string& key, long fallback) const {
    auto it = params.find(key);
    return it == params.end() ? fallback : strtol(it->second.c_str(), nullptr, 0);
  }
};

Scenario load_scenario(const std::string& dir) {
  Scenario s;
  std::ifstream in(dir + "/scenario.txt");
  if (!in) throw Failure{"missing " + dir + "/scenario.txt"};
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream words(line);
    std::string kind;
    words >> kind;
    if (kind == "test") {
      words >> s.name;
    } else if (kind == "desc" || kind == "chan") {
      int index;
      std::array<uint32_t, 8> w{};
      words >> index;
      for (auto& x : w) {
        std::string hex;
        words >> hex;
        x = uint32_t(strtoul(hex.c_str(), nullptr, 16));
      }
      (kind == "desc" ? s.descriptors : s.channels).push_back({index, w});
    } else if (kind == "key") {
      std::string src, dst;
      Scenario::Key k{};
      words >> src >> dst >> k.dport >> k.port >> k.channel >> k.line;
      k.src = uint32_t(strtoul(src.c_str(), nullptr, 16));
      k.dst = uint32_t(strtoul(dst.c_str(), nullptr, 16));
      s.keys.push_back(k);
    } else if (kind == "ring") {
      Scenario::Ring r{};
      std::string base, writeback;
      words >> r.index >> base >> r.size_log2 >> writeback >> r.irq_count >> r.irq_time;
      r.base = strtoull(base.c_str(), nullptr, 16);
      r.writeback = strtoull(writeback.c_str(), nullptr, 16);
      s.rings.push_back(r);
    } else if (kind == "feed") {
      int port;
      std::string file;
      words >> port >> file;
      s.feeds[port] = dir + "/" + file;
    } else if (kind == "fcs") {
      int port, index;
      words >> port >> index;
      s.fcs.insert({port, index});
    } else if (kind == "cause") {
      int port, index;
      std::string cause;
      words >> port >> index >> cause;
      s.causes[{port, index}] = cause;
    } else if (kind == "param") {
      std::string key, value, more;
      words >> key >> value;
      while (words >> more) value += " " + more;
      s.params[key] = value;
    } else if (kind == "session" || kind == "server") {
      int index;
      words >> index;
      std::string pair;
      while (words >> pair) {
        size_t equals = pair.find('=');
        if (equals != std::string::npos)
          (kind == "session" ? s.sessions : s.servers)[index][pair.substr(0, equals)] =
              pair.substr(equals + 1);
      }
    } else if (kind == "reply") {
      int index;
      std::string file;
      words >> index >> file;
      s.replies[index] = dir + "/" + file;
    } else if (kind == "replyframe") {
      int index, number;
      Scenario::ReplyFrame frame{};
      words >> index >> number >> frame.channel >> frame.session >> frame.first >> frame.count;
      auto& list = s.reply_frames[index];
      if (int(list.size()) <= number) list.resize(number + 1);
      list[number] = frame;
    } else if (kind == "source") {
      std::string file;
      words >> file;
      std::ifstream source(dir + "/" + file);
      if (!source) throw Failure{"missing " + dir + "/" + file};
      std::string row;
      while (std::getline(source, row)) {
        std::istringstream fields(row);
        int channel;
        std::string session, hex;
        uint64_t seq;
        if (!(fields >> channel >> session >> seq >> hex)) continue;
        std::vector<uint8_t> bytes;
        for (size_t i = 0; i + 1 < hex.size(); i += 2)
          bytes.push_back(uint8_t(strtoul(hex.substr(i, 2).c_str(), nullptr, 16)));
        s.sources[{channel, session, seq}] = bytes;
      }
    } else if (kind == "check") {
      std::vector<std::string> args;
      std::string arg;
      while (words >> arg) args.push_back(arg);
      s.checks.push_back(args);
    } else if (kind == "event") {
      uint64_t cycle;
      words >> cycle;
      std::vector<std::string> args;
      std::string arg;
      while (words >> arg) args.push_back(arg);
      s.events.push_back({cycle, args});
    }
  }
  std::stable_sort(s.events.begin(), s.events.end(),
                   [](const auto& a, const auto& b) { return a.first < b.first; });
  return s;
}

// the retransmission server behind a recovery session

struct ServerState {
  std::map<int, unsigned> requests;
  std::set<std::pair<int, uint64_t>> seq_dropped;
  std::map<int, uint64_t> free_cycle;
};

struct Reply {
  int port;
  uint64_t cycle;
  const std::vector<uint8_t>* bytes;
};

std::string session_hex(std::vector<uint8_t> id) {
  while (!id.empty() && (id.back() == ' ' || id.back() == 0)) id.pop_back();
  std::string hex;
  char byte_hex[3];
  for (uint8_t b : id) {
    snprintf(byte_hex, sizeof byte_hex, "%02x", b);
    hex += byte_hex;
  }
  return hex.empty() ? "-" : hex;
}

std::vector<Reply> serve(Scenario& scenario, ServerState& state,
                         const std::map<int, std::vector<std::vector<uint8_t>>>& store, int session,
                         int channel, const std::string& id, uint64_t start, uint64_t count,
                         uint64_t cycle, std::mt19937_64& rng, std::map<std::string, uint64_t>& cover) {
  std::vector<Reply> replies;
  unsigned ordinal = ++state.requests[session];
  auto server = scenario.servers.find(session);
  if (server == scenario.servers.end()) return replies;
  auto& sv = server->second;
  auto listed = [&](const char* name, uint64_t number) {
    std::istringstream list(sv[name]);
    std::string item;
    while (std::getline(list, item, ','))
      if (item != "-" && !item.empty() && strtoull(item.c_str(), nullptr, 0) == number) return true;
    return false;
  };
  auto number = [&](const char* name, long fallback) {
    auto it = sv.find(name);
    return it == sv.end() ? fallback : strtol(it->second.c_str(), nullptr, 0);
  };
  auto chance = [&](long pct) { return long(rng() % 100) < pct; };
  if (number("silent", 0)) return replies;
  if (listed("req_drop", ordinal) || chance(number("req_loss_pct", 0))) {
    cover["request_lost"]++;
    return replies;
  }
  bool all_lost = listed("reply_drop", ordinal);
  int port = -1;
  for (auto& key : scenario.keys)
    if (int(key.channel) == channel && key.line == LINE_RETRANS) port = int(key.port);
  if (port < 0) return replies;
  uint64_t at = std::max(cycle + uint64_t(number("rtt_us", 4)) * 384, state.free_cycle[session]);
  auto& frames = scenario.reply_frames[session];
  auto stored = store.find(session);
  for (size_t i = 0; i < frames.size() && stored != store.end() && i < stored->second.size(); i++) {
    const Scenario::ReplyFrame& reply = frames[i];
    if (reply.channel != channel || reply.session != id) continue;
    if (reply.first + reply.count <= start || reply.first >= start + count) continue;
    bool lost = all_lost || chance(number("reply_loss_pct", 0));
    for (uint64_t seq = reply.first; seq < reply.first + reply.count; seq++)
      if (listed("reply_drop_seq", seq) && state.seq_dropped.insert({session, seq}).second) lost = true;
    if (lost) {
      cover["reply_lost"]++;
      continue;
    }
    replies.push_back({port, at, &stored->second[i]});
    at += uint64_t(number("spacing", 40));
    cover["reply"]++;
  }
  state.free_cycle[session] = at;
  return replies;
}

// mac driver

struct MacFrame {
  uint64_t cycle;
  int index;
  std::vector<uint8_t> bytes;
  bool fcs_bad;
};

struct MacDriver {
  int port = 0;
  std::deque<MacFrame> queue;
  bool active = false;
  MacFrame frame;
  size_t offset = 0;
  uint64_t first_cycle = 0;
  bool presenting = false;
  int bubble_pct = 0;
  uint64_t sent = 0;
  uint64_t skipped = 0;

  bool idle() const { return !active && queue.empty(); }
};

// host memory

struct Burst {
  uint64_t addr;
  unsigned beats;
  int ring;
  bool writeback;
  uint64_t aw_cycle;
  bool error;
};

struct RingSoft {
  bool configured = false;
  uint64_t base = 0;
  unsigned size_log2 = 12;
  uint64_t writeback = 0;
  uint32_t irq_count = 0;
  uint32_t irq_time = 0;
  bool enabled = false;
  bool follow = true;
  uint32_t consumed = 0;
  uint32_t last_writeback = 0;
  bool writeback_seen = false;
  uint32_t acked_slots = 0;
  uint32_t issued_slots = 0;
  unsigned data_bursts = 0;
  int error_burst = 0;
  bool error_seen = false;
  bool had_error = false;
  uint64_t first_done = 0;
  uint64_t first_done_late = 0;
  int64_t irq_delay_min = INT64_MAX;
  int64_t irq_delay_max = 0;
  unsigned irq_rises = 0;
  bool irq_level = false;
  uint64_t records = 0;
  uint32_t written_slots = 0;

  uint64_t bytes() const { return 1ull << size_log2; }
  uint32_t slots() const { return uint32_t(bytes() / SLOT); }
};

struct PendingEvent {
  enum Kind { FRAME, WRITE } kind;
  int port = 0;
  int index = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  uint64_t timestamp = 0;
  std::vector<uint8_t> bytes;
  bool fcs_bad = false;
  uint32_t addr = 0;
  uint32_t data = 0;
};

struct Observed {
  std::map<int, std::vector<Record>> stream;
  std::map<int, std::vector<uint64_t>> stream_cycle;
  std::map<int, std::map<int, std::vector<Record>>> ring;
};

// model input in the order the harness gave it, replayed by the order search
struct ModelInput {
  enum Kind { WRITE, FRAME, ADVANCE } kind;
  uint32_t addr = 0;
  uint32_t data = 0;
  int port = 0;
  uint64_t last_cycle = 0;
  uint64_t timestamp = 0;
  std::vector<uint8_t> bytes;
  bool fcs_bad = false;
  bool init_done = false;
};

void merge_counters(Model& kept, const Model& other);
bool counters_allowed(const Model& model, int channel, const uint64_t* values);

// a range made by a gap's timer carries line, port and timestamp zero, or those of the packet
// that opened the gap
bool timer_origin(const Record& want, const Record& got) {
  return (got.line_port == 0 && got.timestamp == 0) ||
         (got.line_port == want.opener_line_port && got.timestamp == want.opener_ns);
}

// a record of the model and one seen agree, copy and timestamp included
bool same_record(const Record& want, const Record& got) {
  bool snapshot = want.type == REC_MESSAGE && (want.flags & FLAG_SNAPSHOT);
  if (got.type != want.type || (got.flags & ~want.flags_free) != (want.flags & ~want.flags_free) ||
      got.channel != want.channel || got.length != want.length || got.count != want.count ||
      got.message != want.message || (got.seq != want.seq && !snapshot))
    return false;
  if (want.type == REC_MESSAGE)
    return got.line_port == want.line_port && got.timestamp == want.timestamp;
  if ((want.type == REC_LOST && !want.origin_free) || want.type == REC_SESSION_START)
    return got.line_port == want.line_port && got.timestamp == want.timestamp;
  if (want.type == REC_LOST && want.due_ns) return timer_origin(want, got);
  return true;
}

// orders of a run of one channel's frames that keep each port's order, in which a frame passes
// only frames that ended at most window cycles before it, the arrival order first
std::vector<std::vector<size_t>> interleavings(const std::vector<size_t>& run,
                                               const std::vector<ModelInput>& inputs,
                                               uint64_t window) {
  std::vector<std::vector<size_t>> result;
  std::vector<size_t> order;
  std::vector<bool> used(run.size());
  std::function<void()> extend = [&]() {
    if (order.size() == run.size()) {
      result.push_back(order);
      return;
    }
    for (size_t a = 0; a < run.size(); a++) {
      if (used[a]) continue;
      bool allowed = true;
      for (size_t b = 0; b < a; b++)
        if (!used[b] && (inputs[run[b]].port == inputs[run[a]].port ||
                         inputs[run[a]].last_cycle - inputs[run[b]].last_cycle > window))
          allowed = false;
      if (!allowed) continue;
      used[a] = true;
      order.push_back(run[a]);
      extend();
      order.pop_back();
      used[a] = false;
    }
  };
  extend();
  return result;
}

// what the rest of a search depends on for one channel, its counters left out because no
// decision reads them
std::string branch_signature(const Model& model, int channel) {
  std::ostringstream text;
  const ChannelState& st = model.state[channel];
  text << st.session << st.halted << st.current_id.size() << ' ' << st.frontier << ' '
       << st.high_mark << ' ' << st.last_a_ns << ' ' << st.last_b_ns << ' ' << st.skew_valid
       << st.skew_ns << ' ' << st.a_first_seq << ' ' << st.b_first_seq << ' ' << st.held_cells;
  for (auto& gap : st.gaps) text << " g" << gap.start << '-' << gap.end;
  for (auto& [start, item] : st.held) text << " h" << start << '-' << item.end << item.lost;
  auto stream = model.stream.find(channel);
  text << " s" << (stream == model.stream.end() ? 0 : stream->second.size());
  return text.str();
}

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, const std::string& case_dir, int argc,
        char** argv);
  ~Bench();
  int run();

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdfh_top> top_;
  std::string test_;
  Scenario scenario_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  bool in_reset_ = false;
  uint64_t reset_cycles_ = 0;

  std::vector<std::string> errors_;
  std::vector<std::string> notes_;
  std::map<std::string, int> note_counts_;
  std::map<std::string, uint64_t> cover_;
  void error(const char* format, ...);
  void note(const std::string& kind, const std::string& text);
  bool chance(int pct) { return int(rng_() % 100) < pct; }

  // drivers and monitors
  MacDriver mac_[NUM_PORTS];
  bool traffic_paused_ = true;
  bool skip_due_ = false;
  uint64_t traffic_start_ = 0;
  int tready_pct_ = 100;
  uint64_t stall_len_ = 0;
  uint64_t stall_until_ = 0;
  bool tready_ = true;
  bool out_hold_valid_ = false;
  std::vector<uint8_t> out_hold_data_;
  uint64_t out_hold_keep_ = 0;
  bool out_hold_last_ = false;
  std::vector<uint8_t> out_packet_;
  uint64_t out_packet_cycle_ = 0;
  bool out_in_packet_ = false;
  uint64_t last_out_cycle_ = 0;
  uint64_t last_in_cycle_ = 0;
  uint64_t stream_beats_ = 0;

  int aw_ready_pct_ = 100;
  int w_ready_pct_ = 100;
  bool req_hold_ = false;
  bool axi_hold_ = false;
  bool response_hold_ = false;
  unsigned b_latency_min_ = 1;
  unsigned b_latency_max_ = 4;
  bool awready_ = false;
  bool wready_ = false;
  std::deque<Burst> aw_queue_;
  struct WBeat {
    std::vector<uint8_t> data;
    uint64_t strb;
    bool last;
  };
  std::deque<WBeat> w_queue_;
  struct BEntry {
    uint64_t ready;
    bool error;
    Burst burst;
  };
  std::deque<BEntry> b_queue_;
  bool bvalid_ = false;
  unsigned outstanding_ = 0;
  uint64_t last_axi_cycle_ = 0;
  std::map<uint64_t, std::array<uint8_t, SLOT>> memory_;
  RingSoft ring_[NUM_RINGS];

  // csr port
  struct CsrOp {
    bool active = false;
    bool addr_done = false;
    bool data_done = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    unsigned strb = 0xF;
    bool done = false;
    bool accepted = false;
    uint32_t rdata = 0;
    unsigned resp = 0;
  } csr_write_op_, csr_read_op_;
  uint64_t write_accepted_ = 0;

  // reference model
  std::unique_ptr<Model> model_;
  bool order_free_ = false;
  bool trace_axi_ = false;
  bool test_mode_ = false;
  bool model_free_ = false;
  int64_t order_free_delivered_ = 0;
  std::map<std::pair<int, uint64_t>, std::vector<std::pair<uint8_t, uint64_t>>>* copies_ = nullptr;
  int epoch_ = 0;
  std::vector<std::unique_ptr<Model>> finished_models_;
  std::vector<Observed> observed_;
  std::deque<PendingEvent> pending_;
  uint64_t init_zero_cycle_ = 0;
  bool init_zero_seen_ = false;
  uint64_t init_done_cycle_ = ~0ull;
  std::vector<std::tuple<int, uint64_t, uint64_t>> latency_;
  std::vector<std::pair<uint64_t, uint64_t>> beside_out_;
  std::map<int, std::deque<std::pair<uint64_t, uint64_t>>> ingress_cycles_;
  uint32_t gap_records_ = 0;
  std::map<std::pair<int, int>, uint64_t> counter_seen_;
  std::map<std::pair<int, int>, uint64_t> counter_floor_;
  std::map<int, uint64_t> frontier_seen_;
  std::map<int, uint64_t> frontier_floor_;
  uint64_t class_beats_[4] = {};

  // request capture and retransmission server
  uint32_t capability_ = 0;
  bool req_ready_ = false;
  std::vector<uint8_t> req_frame_;
  unsigned req_dest_ = 0;
  FILE* req_pcap_ = nullptr;
  std::string req_pcap_path_;
  uint64_t requests_ = 0;
  struct Request {
    uint64_t cycle;
    int session;
    int channel;
    uint64_t start, count;
  };
  std::vector<Request> request_log_;
  std::map<int, std::vector<std::vector<uint8_t>>> reply_store_;
  ServerState server_;
  std::vector<std::pair<uint64_t, int>> held_samples_;
  std::map<int, uint32_t> held_at_;
  int reply_frames_ = 0;
  std::map<std::string, uint32_t> remembered_;
  std::map<int, uint64_t> quiesced_at_;
  size_t bound_checked_ = 0;
  uint64_t last_advance_ = 0;
  uint64_t last_pool_poll_ = 0;
  uint32_t pool_low_ = ~0u;
  bool pool_poll_ = false;
  uint64_t pool_interval_ = 2000;
  std::map<int, std::vector<std::pair<Record, uint64_t>>> lost_left_;
  std::map<uint32_t, uint64_t> read_reference_;

  // resume after gating
  uint64_t resume_at_ = 0;
  uint64_t resume_first_ = 0;
  uint64_t gating_from_ = 0;
  std::vector<std::tuple<int, uint64_t, uint64_t>> out_starts_;

  // clocking
  void tick();
  void drive();
  void sample();
  void wait(uint64_t cycles);

  // csr
  void csr_start_write(uint32_t addr, uint32_t data, unsigned strb = 0xF);
  void csr_start_read(uint32_t addr);
  unsigned csr_write(uint32_t addr, uint32_t data, unsigned strb = 0xF, bool log = true);
  uint32_t csr_read(uint32_t addr, unsigned* resp = nullptr);
  void csr_expect(uint32_t addr, uint32_t expect, uint32_t mask, const char* what);
  bool poll(uint32_t addr, uint32_t mask, uint32_t value, uint64_t timeout);

  // flow
  void reset(uint64_t cycles, bool first_cycle_access);
  void wait_init();
  void program();
  void load_feeds();
  void run_traffic();
  void run_event(const std::vector<std::string>& args);
  void service_rings();
  void process_pending();
  void frame_done(MacDriver& mac);
  void model_write(uint32_t addr, uint32_t data);
  bool quiet() const;

  // checks
  void on_record(const Record& record, const std::vector<uint8_t>& message, uint64_t cycle);
  void on_write_burst(const Burst& burst, const std::vector<WBeat>& beats);
  void on_b(const BEntry& entry);
  void consume_ring(int ring, bool final = false);
  void final_checks();
  void compare(const std::string& where, const std::vector<Record>& expected,
               const std::vector<Record>& observed, bool prefix, bool subsequence);
  void compare_content(const std::string& where, const std::vector<Record>& expected,
                       const std::vector<Record>& observed);
  void check_tiling(const std::string& where, const std::vector<Record>& records,
                    bool overflow_allowed, const std::vector<Record>& expected);
  void check_timer_records(const std::string& where, const std::vector<Record>& expected,
                           const std::vector<Record>& observed, const std::vector<uint64_t>& cycles);
  uint64_t timer_records_ = 0;
  int64_t timer_earliest_ = INT64_MAX;
  int64_t timer_latest_ = INT64_MIN;
  void check_counters();
  void check_counters_by_records(int channel, const uint64_t* values);
  void check_gaps_bounds(int channel, const uint64_t* values);
  void csr_checks();
  void latency_check();
  void latency_beside(const std::map<std::pair<int, uint64_t>, uint64_t>& samples);
  void state_check(int channel);
  void counters_live(int first, int second);
  void share_check();
  void on_request(const std::vector<uint8_t>& frame, unsigned dest);
  void send_frame(int port, uint64_t cycle, std::vector<uint8_t> bytes);
  void load_stores();
  void program_sessions();
  void run_checks();
  void bound_check(bool final);
  void pool_check();
  void resume_check();
  void gating_latency_check();
  void reserved_checks();
  void quiesce_held(int channel, int ring, uint64_t cycles, uint64_t response_cycles);
  void requests_cover(int channel, const std::string& text);
  bool exact(const Model& model, int channel) const;
  void check_invariants(const std::string& where, const Model& model,
                        const std::vector<Record>& records);

  // packets of one channel on two ports close together reach the pipeline in an order that
  // the arbiter chooses, so the search replays the run in every such order
  bool order_search_ = false;
  std::vector<ModelInput> inputs_;
  std::unique_ptr<Model> search_seed_;
  void order_search();

  // reset-state commands under traffic, placed by the search among their channel's packets
  struct Movable {
    int channel;
    size_t input;
    uint64_t accepted, done;
  };
  std::vector<Movable> movable_;
  // port order lateness, measured only, never failed
  struct PortFrame {
    uint64_t last_cycle = 0;
    uint64_t due_cycle = 0;
  };
  std::map<std::pair<int, uint64_t>, PortFrame> port_frames_;
  std::map<std::pair<int, uint64_t>, uint64_t> due_cycles_;
  uint64_t port_due_[NUM_PORTS] = {};
  struct Passing {
    bool seen = false;
    int64_t lateness = 0;
    int port = 0, by_port = 0;
    uint64_t last_cycle = 0, due_cycle = 0, by_last_cycle = 0;
  };
  Passing worst_passing_;
  std::set<std::tuple<int, uint64_t, int, uint64_t>> passings_;
  void frame_due(int port, uint64_t last_cycle, uint64_t timestamp, int outcome);
  Passing order_lateness(const std::vector<size_t>& order) const;
  void record_passing(const Passing& passing);
  void report_port_order();

  // counters and status read as soon as a record of a followed channel is seen
  struct Follow {
    bool due = false;
    uint64_t lost = 0;
    uint64_t ranges = 0;
    uint64_t end = 0;
    std::set<std::pair<uint8_t, uint64_t>> copies;
    struct Seen {
      uint64_t cycle, lost, ranges, end, packets;
    };
    std::vector<Seen> history;
    Seen before(uint64_t cycle) const;
  };
  std::map<int, Follow> follow_;
  uint64_t follow_reads_ = 0;
  uint64_t read_accepted_ = 0;
  void follow_reads();
};

Bench::Bench(const std::string& test, uint64_t seed, const std::string& case_dir, int argc,
             char** argv)
    : context_(new VerilatedContext), test_(test), rng_(seed * 0x9E3779B97F4A7C15ull + 1) {
  context_->commandArgs(argc, argv);
  context_->randSeed(int(seed));
  top_.reset(new Vdfh_top(context_.get()));
  scenario_ = load_scenario(case_dir);
  for (int p = 0; p < NUM_PORTS; p++) mac_[p].port = p;
  tready_pct_ = int(scenario_.param_int("tready_pct", 100));
  stall_len_ = scenario_.param_int("tready_stall", 0);
  aw_ready_pct_ = int(scenario_.param_int("aw_ready_pct", 100));
  w_ready_pct_ = int(scenario_.param_int("w_ready_pct", 100));
  std::istringstream latency(scenario_.param("b_latency", "1 4"));
  latency >> b_latency_min_ >> b_latency_max_;
  for (int p = 0; p < NUM_PORTS; p++) mac_[p].bubble_pct = int(scenario_.param_int("bubble_pct", 0));
  watchdog_ = scenario_.param_int("watchdog", 400000);
  test_mode_ = scenario_.param_int("test_mode", 0) != 0;
  model_free_ = scenario_.param_int("overflow", 0) != 0;
  resume_at_ = uint64_t(std::max(scenario_.param_int("resume_at", 0), 0l));
  gating_from_ = uint64_t(std::max(scenario_.param_int("gating_from", 0), 0l));
  pool_interval_ = uint64_t(std::max(scenario_.param_int("pool_poll", 2000), 16l));
  order_search_ = scenario_.param_int("order_search", 0) != 0;
  std::istringstream followed(scenario_.param("follow", ""));
  int followed_channel;
  while (followed >> followed_channel) follow_[followed_channel] = Follow{};
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "+trace_axi") trace_axi_ = true;
    if (arg.rfind("+req_pcap=", 0) == 0) req_pcap_path_ = arg.substr(10);
  }
  if (req_pcap_path_.empty()) req_pcap_path_ = case_dir + "/requests.pcap";
  observed_.resize(1);
}

Bench::~Bench() {
  if (req_pcap_) fclose(req_pcap_);
  top_->final();
}

void Bench::error(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (errors_.size() < 40) printf("error @%" PRIu64 ": %s\n", cycle_, text);
  errors_.push_back(text);
  if (errors_.size() >= 200) throw Failure{"too many errors"};
}

void Bench::note(const std::string& kind, const std::string& text) {
  if (note_counts_[kind]++ < 3) printf("note: %s: %s\n", kind.c_str(), text.c_str());
}

// clocking

void Bench::drive() {
  Vdfh_top& t = *top_;
  t.i_ptp_time_ns = ptp_time(cycle_);
  t.i_test_mode = test_mode_;

  // mac receive
  uint8_t valid = 0, last = 0, user = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    MacDriver& mac = mac_[p];
    mac.presenting = false;
    if (!mac.active && !mac.queue.empty()) {
      MacFrame& next = mac.queue.front();
      if (traffic_paused_) {
        // frames due while the block is in reset are lost on the wire
        while (skip_due_ && !mac.queue.empty() && mac.queue.front().cycle + traffic_start_ <= cycle_) {
          mac.queue.pop_front();
          mac.skipped++;
        }
      } else if (next.cycle + traffic_start_ <= cycle_) {
        mac.frame = std::move(next);
        mac.queue.pop_front();
        mac.active = true;
        mac.offset = 0;
      }
    }
    for (int w = 0; w < 4; w++) t.i_rx_tdata[p * 4 + w] = uint32_t(rng_());
    uint32_t keep = 0;
    if (mac.active && !(mac.offset > 0 && mac.bubble_pct && chance(mac.bubble_pct))) {
      size_t remaining = mac.frame.bytes.size() - mac.offset;
      size_t count = std::min<size_t>(16, remaining);
      for (size_t b = 0; b < 16; b++) {
        uint32_t byte = b < count ? mac.frame.bytes[mac.offset + b] : uint32_t(rng_() & 0xFF);
        uint32_t& word = t.i_rx_tdata[p * 4 + b / 4];
        word = (word & ~(0xFFu << (8 * (b % 4)))) | (byte << (8 * (b % 4)));
      }
      keep = count == 16 ? 0xFFFF : (1u << count) - 1;
      valid |= 1 << p;
      if (remaining <= 16) {
        last |= 1 << p;
        if (mac.frame.fcs_bad) user |= 1 << p;
      }
      mac.presenting = true;
    }
    uint32_t& keep_word = t.i_rx_tkeep[p / 2];
    keep_word = (keep_word & ~(0xFFFFu << (16 * (p % 2)))) | (keep << (16 * (p % 2)));
  }
  t.i_rx_tvalid = valid;
  t.i_rx_tlast = last;
  t.i_rx_tuser = user;

  // stream sink
  if (stall_len_ && cycle_ >= stall_until_ + 4 * stall_len_ && chance(1)) {
    stall_until_ = cycle_ + stall_len_;
  }
  tready_ = cycle_ >= stall_until_ && chance(tready_pct_);
  t.i_out_tready = tready_;
  req_ready_ = chance(int(scenario_.param_int("req_ready_pct", 50))) && !req_hold_;
  t.i_req_tready = req_ready_;

  // host memory
  awready_ = chance(aw_ready_pct_) && !axi_hold_;
  wready_ = chance(w_ready_pct_) && !axi_hold_;
  t.i_axi_awready = awready_;
  t.i_axi_wready = wready_;
  // a response already offered stays offered through a hold
  bvalid_ = !b_queue_.empty() && b_queue_.front().ready <= cycle_ && (!response_hold_ || bvalid_);
  t.i_axi_bvalid = bvalid_;
  t.i_axi_bid = bvalid_ ? 0 : uint8_t(rng_() & 0x3F);
  t.i_axi_bresp = bvalid_ ? (b_queue_.front().error ? 2 : 0) : uint8_t(rng_() & 3);

  // csr
  t.i_csr_awvalid = csr_write_op_.active && !csr_write_op_.addr_done;
  t.i_csr_awaddr = csr_write_op_.addr;
  t.i_csr_awprot = uint8_t(rng_() & 7);
  t.i_csr_wvalid = csr_write_op_.active && !csr_write_op_.data_done;
  t.i_csr_wdata = csr_write_op_.data;
  t.i_csr_wstrb = csr_write_op_.strb;
  t.i_csr_bready = 1;
  t.i_csr_arvalid = csr_read_op_.active && !csr_read_op_.addr_done;
  t.i_csr_araddr = csr_read_op_.addr;
  t.i_csr_arprot = uint8_t(rng_() & 7);
  t.i_csr_rready = 1;
}

void Bench::sample() {
  Vdfh_top& t = *top_;
  bool checking = !in_reset_ || reset_cycles_ > 1;

  // nothing starts while in reset, and the request port stays idle in this build
  if (in_reset_ && reset_cycles_ > 1) {
    if (t.o_out_tvalid) error("o_out_tvalid asserted during reset");
    if (t.o_axi_awvalid || t.o_axi_wvalid) error("AXI4 master active during reset");
    if (t.o_csr_awready || t.o_csr_wready || t.o_csr_arready)
      error("AXI4-Lite slave ready during reset");
    if (t.o_csr_bvalid || t.o_csr_rvalid) error("AXI4-Lite response during reset");
  }
  if (t.o_req_tvalid && checking && !(capability_ & (1u << 10)))
    error("o_req_tvalid asserted without a recovery engine");
  if (in_reset_ && reset_cycles_ > 1 && t.o_req_tvalid) error("o_req_tvalid asserted during reset");

  // request frames
  if (!in_reset_ && t.o_req_tvalid && req_ready_) {
    uint64_t keep = t.o_req_tkeep;
    unsigned count = unsigned(__builtin_popcountll(keep));
    if (keep != (count == 16 ? 0xFFFFull : ((1ull << count) - 1)) || count == 0)
      error("o_req_tkeep 0x%04" PRIx64 " not contiguous", keep);
    if (!t.o_req_tlast && count != 16) error("o_req_tkeep partial on a beat without tlast");
    if (!req_frame_.empty() && t.o_req_tdest != req_dest_) error("o_req_tdest changed inside a frame");
    req_dest_ = t.o_req_tdest;
    for (unsigned b = 0; b < count; b++)
      req_frame_.push_back(uint8_t(t.o_req_tdata[b / 4] >> (8 * (b % 4))));
    if (t.o_req_tlast) {
      std::vector<uint8_t> frame;
      frame.swap(req_frame_);
      on_request(frame, req_dest_);
    }
  }

  // mac beats
  for (int p = 0; p < NUM_PORTS; p++) {
    MacDriver& mac = mac_[p];
    if (!mac.presenting) continue;
    if (mac.offset == 0) {
      mac.first_cycle = cycle_;
      if (resume_at_ && !resume_first_ && !traffic_paused_ && cycle_ >= traffic_start_ + resume_at_)
        resume_first_ = cycle_;
    }
    mac.offset += 16;
    if (mac.offset >= mac.frame.bytes.size()) frame_done(mac);
  }

  if (in_reset_) {
    out_hold_valid_ = false;
    return;
  }

  // stream sink
  bool valid = t.o_out_tvalid;
  std::vector<uint8_t> data(64);
  for (int b = 0; b < 64; b++) data[b] = uint8_t(t.o_out_tdata[b / 4] >> (8 * (b % 4)));
  uint64_t keep = t.o_out_tkeep;
  bool last = t.o_out_tlast;
  if (out_hold_valid_) {
    if (!valid)
      error("o_out_tvalid dropped before i_out_tready");
    else if (data != out_hold_data_ || keep != out_hold_keep_ || last != out_hold_last_)
      error("o_out beat changed before i_out_tready");
  }
  out_hold_valid_ = valid && !tready_;
  if (out_hold_valid_) cover_["stream_stall"]++;
  if (valid) {
    out_hold_data_ = data;
    out_hold_keep_ = keep;
    out_hold_last_ = last;
  }
  if (valid && !out_in_packet_ && out_packet_cycle_ == 0) out_packet_cycle_ = cycle_;
  if (valid && tready_) {
    stream_beats_++;
    last_out_cycle_ = cycle_;
    unsigned count = unsigned(__builtin_popcountll(keep));
    bool contiguous = keep == (count == 64 ? ~0ull : ((1ull << count) - 1));
    if (!contiguous || count == 0) error("o_out_tkeep 0x%016" PRIx64 " not contiguous", keep);
    if (!last && count != 64) error("o_out_tkeep partial on a beat without tlast");
    out_packet_.insert(out_packet_.end(), data.begin(), data.begin() + count);
    out_in_packet_ = true;
    if (last) {
      if (out_packet_.size() < 32) {
        error("stream packet of %zu bytes", out_packet_.size());
      } else {
        Record record = decode_record(out_packet_.data());
        if (out_packet_[5]) error("record byte 5 is 0x%02x, reserved", out_packet_[5]);
        std::vector<uint8_t> message(out_packet_.begin() + 32, out_packet_.end());
        if (record.type != REC_MESSAGE && out_packet_.size() != 32)
          error("marker packet of %zu bytes, tkeep must be 0xFFFFFFFF", out_packet_.size());
        on_record(record, message, out_packet_cycle_);
      }
      out_packet_.clear();
      out_in_packet_ = false;
      out_packet_cycle_ = 0;
    }
  }

  // host memory, address channel
  if (trace_axi_ && (t.o_axi_awvalid || t.o_axi_wvalid || bvalid_))
    printf("axi @%" PRIu64 ": aw %d/%d 0x%" PRIx64 " len %u, w %d/%d last %d, b %d/%d, o_out %d/%d\n",
           cycle_, t.o_axi_awvalid, awready_, uint64_t(t.o_axi_awaddr), unsigned(t.o_axi_awlen),
           t.o_axi_wvalid, wready_, t.o_axi_wlast, bvalid_, t.o_axi_bready, t.o_out_tvalid, tready_);
  if (t.o_axi_awvalid && awready_) {
    last_axi_cycle_ = cycle_;
    Burst burst{t.o_axi_awaddr, unsigned(t.o_axi_awlen) + 1, -1, false, cycle_, false};
    if (t.o_axi_awsize != 6) error("awsize %u", t.o_axi_awsize);
    if (t.o_axi_awburst != 1) error("awburst %u", t.o_axi_awburst);
    if (t.o_axi_awcache != 3) error("awcache %u", t.o_axi_awcache);
    if (t.o_axi_awprot != 0) error("awprot %u", t.o_axi_awprot);
    if (t.o_axi_awid != 0) error("awid %u", t.o_axi_awid);
    if (burst.beats > 64) error("burst of %u beats", burst.beats);
    uint64_t end = (burst.addr & ~uint64_t(SLOT - 1)) + uint64_t(burst.beats) * SLOT;
    if (((burst.addr & 0xFFF) + uint64_t(burst.beats) * SLOT) > 0x1000 && (burst.addr & 63) == 0)
      error("burst at 0x%" PRIx64 " crosses 4 KiB", burst.addr);
    for (int r = 0; r < NUM_RINGS; r++) {
      RingSoft& ring = ring_[r];
      if (!ring.configured) continue;
      if (burst.addr >= ring.base && burst.addr < ring.base + ring.bytes()) {
        burst.ring = r;
        if (end > ring.base + ring.bytes()) error("burst crosses the end of ring %d", r);
        if (end == ring.base + ring.bytes()) cover_["burst_to_ring_end"]++;
        if (((burst.addr + uint64_t(burst.beats) * SLOT) & 0xFFF) == 0) cover_["burst_to_4k"]++;
        if (burst.addr & 63) error("ring burst at unaligned 0x%" PRIx64, burst.addr);
        ring.data_bursts++;
        ring.issued_slots += burst.beats;
        if (ring.error_burst && int(ring.data_bursts) == ring.error_burst) burst.error = true;
      } else if (ring.writeback >= (burst.addr & ~uint64_t(SLOT - 1)) && ring.writeback < end) {
        burst.ring = r;
        burst.writeback = true;
      }
    }
    if (burst.ring < 0) error("write to 0x%" PRIx64 " outside every ring and write-back", burst.addr);
    aw_queue_.push_back(burst);
    outstanding_++;
    if (outstanding_ > 64) error("%u bursts outstanding", outstanding_);
  }

  // host memory, data channel
  if (t.o_axi_wvalid && wready_) {
    last_axi_cycle_ = cycle_;
    WBeat beat;
    beat.data.resize(64);
    for (int b = 0; b < 64; b++) beat.data[b] = uint8_t(t.o_axi_wdata[b / 4] >> (8 * (b % 4)));
    beat.strb = t.o_axi_wstrb;
    beat.last = t.o_axi_wlast;
    w_queue_.push_back(beat);
  }
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    Burst& burst = aw_queue_.front();
    if (w_queue_.size() < burst.beats) {
      for (size_t i = 0; i < w_queue_.size(); i++)
        if (w_queue_[i].last) {
          error("wlast after %zu beats of a %u-beat burst", i + 1, burst.beats);
          w_queue_.clear();
          break;
        }
      break;
    }
    std::vector<WBeat> beats(w_queue_.begin(), w_queue_.begin() + burst.beats);
    w_queue_.erase(w_queue_.begin(), w_queue_.begin() + burst.beats);
    for (unsigned i = 0; i < burst.beats; i++)
      if (beats[i].last != (i + 1 == burst.beats)) error("wlast on beat %u of %u", i + 1, burst.beats);
    on_write_burst(burst, beats);
    unsigned latency = b_latency_min_ + unsigned(rng_() % (b_latency_max_ - b_latency_min_ + 1));
    b_queue_.push_back({cycle_ + latency, burst.error, burst});
    aw_queue_.pop_front();
  }

  // host memory, response channel
  if (bvalid_ && t.o_axi_bready) {
    last_axi_cycle_ = cycle_;
    on_b(b_queue_.front());
    b_queue_.pop_front();
    outstanding_--;
    bvalid_ = false;
  }

  // interrupts
  for (int r = 0; r < NUM_RINGS; r++) {
    bool level = (t.o_irq >> r) & 1;
    if (level && !ring_[r].irq_level) {
      RingSoft& ring = ring_[r];
      ring.irq_rises++;
      // a time-moderated ring interrupts IRQ_TIME after its first completed record
      if (ring.irq_time && !ring.irq_count && ring.first_done) {
        // a record completing during the acknowledgement write may fall on either side of it
        int64_t due = int64_t(ring.irq_time) * 384;
        int64_t delay = int64_t(cycle_) - int64_t(ring.first_done);
        int64_t late = ring.first_done_late ? int64_t(cycle_) - int64_t(ring.first_done_late) : delay;
        if (std::abs(late - due) < std::abs(delay - due)) delay = late;
        ring.irq_delay_min = std::min(ring.irq_delay_min, delay);
        ring.irq_delay_max = std::max(ring.irq_delay_max, delay);
        if (delay < due - 4 || delay > due + 100)
          error("ring %d interrupted %" PRId64 " cycles after its first completed record, IRQ_TIME is %" PRId64,
                r, delay, due);
      }
    }
    if (level && !ring_[r].configured) error("o_irq[%d] of an unused ring", r);
    ring_[r].irq_level = level;
  }

  // csr
  CsrOp& w = csr_write_op_;
  if (w.active) {
    if (!w.addr_done && t.o_csr_awready) w.addr_done = true;
    if (!w.data_done && t.o_csr_wready) w.data_done = true;
    if (!w.accepted && w.addr_done && w.data_done) {
      w.accepted = true;
      write_accepted_ = cycle_;
    }
    if (t.o_csr_bvalid) {
      if (!w.addr_done || !w.data_done) error("bvalid before the write was accepted");
      w.resp = t.o_csr_bresp;
      w.done = true;
      w.active = false;
    }
  } else if (t.o_csr_bvalid) {
    error("unexpected AXI4-Lite write response");
  }
  CsrOp& r = csr_read_op_;
  if (r.active) {
    if (!r.addr_done && t.o_csr_arready) r.addr_done = true;
    if (t.o_csr_rvalid) {
      if (!r.addr_done) error("rvalid before the read was accepted");
      r.rdata = t.o_csr_rdata;
      r.resp = t.o_csr_rresp;
      r.done = true;
      r.active = false;
    }
  } else if (t.o_csr_rvalid) {
    error("unexpected AXI4-Lite read response");
  }
}

void Bench::tick() {
  drive();
  top_->i_clk = 0;
  top_->eval();
  sample();
  context_->timeInc(1);
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
  cycle_++;
  if (in_reset_) reset_cycles_++;
  if (cycle_ > watchdog_) throw Failure{"watchdog expired at cycle " + std::to_string(cycle_)};
  process_pending();
  if (model_ && model_->gap_records() && pending_.empty() && cycle_ - last_advance_ >= 32) {
    model_->advance(ptp_time(cycle_));
    if (order_search_) {
      ModelInput input{ModelInput::ADVANCE};
      input.last_cycle = cycle_;
      inputs_.push_back(std::move(input));
    }
    last_advance_ = cycle_;
  }
}

void Bench::wait(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) tick();
}

// csr

void Bench::csr_start_write(uint32_t addr, uint32_t data, unsigned strb) {
  csr_write_op_ = CsrOp{};
  csr_write_op_.active = true;
  csr_write_op_.addr = addr;
  csr_write_op_.data = data;
  csr_write_op_.strb = strb;
}

void Bench::csr_start_read(uint32_t addr) {
  csr_read_op_ = CsrOp{};
  csr_read_op_.active = true;
  csr_read_op_.addr = addr;
}

unsigned Bench::csr_write(uint32_t addr, uint32_t data, unsigned strb, bool log) {
  csr_start_write(addr, data, strb);
  uint64_t start = cycle_;
  while (!csr_write_op_.done) {
    if (cycle_ - start > CSR_TIMEOUT) throw Failure{"AXI4-Lite write timed out"};
    tick();
  }
  if (log && strb == 0xF && csr_write_op_.resp == 0) model_write(addr, data);
  return csr_write_op_.resp;
}

uint32_t Bench::csr_read(uint32_t addr, unsigned* resp) {
  csr_start_read(addr);
  uint64_t start = cycle_;
  uint64_t issued = cycle_;
  while (!csr_read_op_.done) {
    if (cycle_ - start > CSR_TIMEOUT) {
      char text[80];
      snprintf(text, sizeof text, "AXI4-Lite read of 0x%05x timed out", addr);
      throw Failure{text};
    }
    if (!csr_read_op_.addr_done) issued = cycle_;
    tick();
  }
  read_accepted_ = issued;
  if (addr == 0x10) {
    if (csr_read_op_.rdata & 1) {
      init_done_cycle_ = std::min(init_done_cycle_, cycle_);
    } else {
      init_zero_seen_ = true;
      init_zero_cycle_ = std::max(init_zero_cycle_, issued);
    }
  }
  if (resp) *resp = csr_read_op_.resp;
  else if (csr_read_op_.resp != 0) error("read of 0x%05x answered %u", addr, csr_read_op_.resp);
  return csr_read_op_.rdata;
}

void Bench::csr_expect(uint32_t addr, uint32_t expect, uint32_t mask, const char* what) {
  uint32_t value = csr_read(addr);
  if ((value & mask) != (expect & mask))
    error("%s (0x%05x) read 0x%08x, expected 0x%08x under mask 0x%08x", what, addr, value, expect,
          mask);
}

bool Bench::poll(uint32_t addr, uint32_t mask, uint32_t value, uint64_t timeout) {
  uint64_t start = cycle_;
  while (cycle_ - start < timeout) {
    if ((csr_read(addr) & mask) == value) return true;
    wait(4);
  }
  return false;
}

// model interface

void Bench::model_write(uint32_t addr, uint32_t data) {
  PendingEvent event;
  event.kind = PendingEvent::WRITE;
  event.addr = addr;
  event.data = data;
  pending_.push_back(event);
  process_pending();
}

void Bench::frame_done(MacDriver& mac) {
  mac.active = false;
  mac.sent++;
  last_in_cycle_ = cycle_;
  if (in_reset_ || !model_) return;
  PendingEvent event;
  event.kind = PendingEvent::FRAME;
  event.port = mac.port;
  event.index = mac.frame.index;
  event.first_cycle = mac.first_cycle;
  event.last_cycle = cycle_;
  event.timestamp = ptp_time(mac.first_cycle);
  event.bytes = std::move(mac.frame.bytes);
  event.fcs_bad = mac.frame.fcs_bad;
  pending_.push_back(std::move(event));
}

void Bench::process_pending() {
  while (!pending_.empty() && model_) {
    PendingEvent& event = pending_.front();
    if (event.kind == PendingEvent::WRITE) {
      if (order_search_) inputs_.push_back({ModelInput::WRITE, event.addr, event.data});
      model_->csr_write(event.addr, event.data);
      pending_.pop_front();
      continue;
    }
    bool init_done;
    if (init_zero_seen_ && event.first_cycle <= init_zero_cycle_)
      init_done = false;
    else if (event.first_cycle >= init_done_cycle_)
      init_done = true;
    else
      return;
    if (order_search_) {
      ModelInput input{ModelInput::FRAME};
      input.port = event.port;
      input.last_cycle = event.last_cycle;
      input.timestamp = event.timestamp;
      input.bytes = event.bytes;
      input.fcs_bad = event.fcs_bad;
      input.init_done = init_done;
      inputs_.push_back(std::move(input));
    }
    model_->advance(ptp_time(event.last_cycle));
    auto counters_before = model_->port_counter[event.port][CNT_DELIVERED];
    int outcome = model_->frame(event.port, event.bytes, event.fcs_bad, init_done, event.timestamp);
    frame_due(event.port, event.last_cycle, event.timestamp, outcome);
    if (model_->port_counter[event.port][CNT_DELIVERED] != counters_before)
      ingress_cycles_[event.port].push_back({event.last_cycle, event.timestamp});
    auto cause = scenario_.causes.find({event.port, event.index});
    if (cause != scenario_.causes.end() && cause->second != port_counter_name(outcome))
      error("model classifies port %d frame %d as %s, the generator as %s", event.port,
            event.index, port_counter_name(outcome), cause->second.c_str());
    pending_.pop_front();
  }
}

// observation

void Bench::on_record(const Record& header, const std::vector<uint8_t>& message, uint64_t cycle) {
  Record record = header;
  record.message = message;
  if (record.type == REC_MESSAGE && record.length != message.size())
    error("record length %u with %zu message bytes: %s", record.length, message.size(),
          record.str().c_str());
  if (record.channel >= NUM_CHANNELS) error("record of channel %u", record.channel);
  observed_[epoch_].stream[record.channel].push_back(record);
  observed_[epoch_].stream_cycle[record.channel].push_back(cycle);
  auto followed = follow_.find(record.channel);
  if (followed != follow_.end() && record.type != REC_SESSION_START) {
    Follow& follow = followed->second;
    follow.due = true;
    follow.end = std::max(follow.end, record.end());
    if (record.type == REC_LOST && !(record.flags & (FLAG_MALFORMED | FLAG_RING_OVERFLOW))) {
      follow.lost += record.count;
      follow.ranges++;
    }
    if (record.type == REC_MESSAGE && (record.line_port & 3) <= LINE_B)
      follow.copies.insert({record.line_port, record.timestamp});
    follow.history.push_back(
        {cycle_, follow.lost, follow.ranges, follow.end, uint64_t(follow.copies.size())});
  }
  if (record.type == REC_LOST) lost_left_[record.channel].push_back({record, cycle});
  auto quiesced = quiesced_at_.find(record.channel);
  if (quiesced != quiesced_at_.end() && model_) {
    if (model_->channel_words[record.channel][0] & 1)
      quiesced_at_.erase(quiesced);
    else
      error("record of channel %u %" PRIu64 " cycles after its quiesce completed: %s",
            record.channel, cycle_ - quiesced->second, record.str().c_str());
  }
  long latency_channel = scenario_.param_int("latency_channel", -1);
  if (record.channel == latency_channel && record.type == REC_MESSAGE)
    latency_.push_back({record.line_port >> 2, record.timestamp, cycle});
  if (record.channel == scenario_.param_int("latency_beside", -1) && record.type == REC_MESSAGE)
    beside_out_.push_back({record.timestamp, cycle});
  if ((resume_at_ || gating_from_) && record.type == REC_MESSAGE)
    out_starts_.push_back({record.line_port >> 2, record.timestamp, cycle});

  // class beats only while every port still has frames to send
  bool backlogged = scenario_.params.count("share_check") > 0;
  for (auto& mac : mac_)
    if (mac.idle()) backlogged = false;
  if (backlogged && cycle_ - traffic_start_ > 2000) {
    for (auto& [index, words] : scenario_.channels)
      if (index == int(record.channel))
        class_beats_[(words[0] >> 8) & 3] += 1 + (record.length > 32 ? (record.length - 1) / 64 : 0);
  }
}

void Bench::on_write_burst(const Burst& burst, const std::vector<WBeat>& beats) {
  if (burst.ring >= 0 && !burst.writeback) ring_[burst.ring].written_slots += burst.beats;
  for (unsigned i = 0; i < beats.size(); i++) {
    uint64_t line = (burst.addr & ~uint64_t(SLOT - 1)) + uint64_t(i) * SLOT;
    auto& stored = memory_[line];
    for (int b = 0; b < SLOT; b++)
      if ((beats[i].strb >> b) & 1) stored[b] = beats[i].data[b];
  }
  if (burst.ring >= 0 && burst.writeback) {
    RingSoft& ring = ring_[burst.ring];
    uint64_t offset = ring.writeback & (SLOT - 1);
    if (((beats[0].strb >> offset) & 0xF) != 0xF)
      error("write-back of ring %d without its four strobes", burst.ring);
    uint32_t value = 0;
    for (int b = 3; b >= 0; b--) value = (value << 8) | beats[0].data[offset + b];
    if (int32_t(value - ring.acked_slots) > 0)
      error("ring %d write-back %u passes the %u slots acknowledged", burst.ring, value,
            ring.acked_slots);
    if (ring.writeback_seen && int32_t(value - ring.last_writeback) < 0)
      error("ring %d write-back went back from %u to %u", burst.ring, ring.last_writeback, value);
    ring.last_writeback = value;
    ring.writeback_seen = true;
  }
}

void Bench::on_b(const BEntry& entry) {
  if (entry.burst.ring < 0 || entry.burst.writeback) return;
  RingSoft& ring = ring_[entry.burst.ring];
  if (entry.error) {
    ring.had_error = true;
    printf("slverr @%" PRIu64 ": ring %d burst at 0x%" PRIx64 "\n", cycle_, entry.burst.ring,
           entry.burst.addr);
    cover_["slverr"]++;
    ring.error_seen = true;
    if (model_) model_->ring_stop(entry.burst.ring);
    return;
  }
  if (!ring.error_seen) ring.acked_slots += entry.burst.beats;
  if (!ring.first_done) ring.first_done = cycle_;
  if (!ring.first_done_late) ring.first_done_late = cycle_;
}

void Bench::consume_ring(int index, bool final) {
  RingSoft& ring = ring_[index];
  if (!ring.configured || !ring.enabled || !(ring.follow || final) || !ring.writeback_seen) return;
  if (ring.consumed == ring.last_writeback) return;
  while (ring.consumed != ring.last_writeback) {
    uint32_t slot = ring.consumed % ring.slots();
    auto slot_bytes = [&](uint32_t s) -> std::array<uint8_t, SLOT>& {
      return memory_[ring.base + uint64_t(s % ring.slots()) * SLOT];
    };
    Record record = decode_record(slot_bytes(slot).data());
    if (slot_bytes(slot)[5]) error("ring %d record byte 5 is not zero", index);
    uint32_t need = (32 + record.length + SLOT - 1) / SLOT;
    if (record.type < 1 || record.type > 3 || int32_t(ring.consumed + need - ring.last_writeback) > 0) {
      error("ring %d slot %u holds no valid record (type %u, length %u, producer %u)", index,
            ring.consumed, record.type, record.length, ring.last_writeback);
      ring.consumed = ring.last_writeback;
      break;
    }
    std::vector<uint8_t> bytes;
    for (uint32_t s = 0; s < need; s++) {
      auto& b = slot_bytes(slot + s);
      bytes.insert(bytes.end(), b.begin(), b.end());
    }
    for (size_t i = 32 + record.length; i < bytes.size(); i++)
      if (bytes[i]) {
        error("ring %d record at slot %u not zero past its end", index, ring.consumed);
        break;
      }
    record.message.assign(bytes.begin() + 32, bytes.begin() + 32 + record.length);
    if (record.type != REC_MESSAGE && record.length != 0)
      error("ring %d marker with length %u", index, record.length);
    observed_[epoch_].ring[index][record.channel].push_back(record);
    if (record.flags & FLAG_RING_OVERFLOW) cover_["overflow_marker"]++;
    ring.records++;
    ring.consumed += need;
  }
  if (!final) csr_write(0x2000 + 0x40 * index + 0x14, ring.consumed);
}

void Bench::service_rings() {
  for (int r = 0; r < NUM_RINGS; r++) {
    consume_ring(r);
    if (ring_[r].irq_level && ring_[r].configured) {
      ring_[r].first_done = 0;
      csr_write(0x2000 + 0x40 * r + 0x28, 2, 0xF, false);
      ring_[r].first_done_late = 0;
    }
  }
}

// flow

void Bench::reset(uint64_t cycles, bool first_cycle_access) {
  in_reset_ = true;
  reset_cycles_ = 0;
  csr_write_op_ = CsrOp{};
  csr_read_op_ = CsrOp{};
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  outstanding_ = 0;
  out_packet_.clear();
  out_in_packet_ = false;
  out_packet_cycle_ = 0;
  req_frame_.clear();
  top_->i_rst_n = 0;
  for (uint64_t i = 0; i < cycles; i++) {
    // valid requests during the last reset cycles must not be taken
    if (first_cycle_access && i + 3 >= cycles) {
      csr_start_read(0x0);
      csr_start_write(0x18, 0x3);
    }
    tick();
  }
  in_reset_ = false;
  top_->i_rst_n = 1;
  if (first_cycle_access) {
    if (!csr_read_op_.active) csr_start_read(0x0);
    if (!csr_write_op_.active) csr_start_write(0x18, 0x3);
    uint64_t start = cycle_;
    while (!csr_read_op_.done || !csr_write_op_.done) {
      if (cycle_ - start > CSR_TIMEOUT) throw Failure{"AXI4-Lite access after reset timed out"};
      tick();
    }
    if (csr_read_op_.rdata != 0x44464831 || csr_read_op_.resp != 0)
      error("ID read in the first cycle after reset gave 0x%08x resp %u", csr_read_op_.rdata,
            csr_read_op_.resp);
    if (csr_write_op_.resp != 0) error("IRQ_ENABLE write after reset answered %u", csr_write_op_.resp);
    csr_expect(0x18, 0x3, 0xFFFFFFFF, "IRQ_ENABLE after the first-cycle write");
  }
}

void Bench::wait_init() {
  uint64_t start = cycle_;
  while (true) {
    uint32_t status = csr_read(0x10);
    if (status & 1) break;
    if (cycle_ - start > INIT_LIMIT + 200)
      throw Failure{"STATUS.init did not rise within 8,200 cycles"};
  }
  if (cycle_ - start > INIT_LIMIT + 40) error("initialization took %" PRIu64 " cycles", cycle_ - start);
}

void Bench::program() {
  unsigned resp;
  uint32_t capability = csr_read(0x8, &resp);
  gap_records_ = capability & 0x1FF;
  capability_ = capability;
  if (((capability >> 16) & 0xFF) != 8 || ((capability >> 24) & 0xFF) != 16)
    error("CAPABILITY 0x%08x does not report 8 ports and 16 rings", capability);
  // a scenario that programs gap-path fields cannot run without the units behind them
  bool gap_fields = false, recovery_fields = !scenario_.sessions.empty();
  for (auto& [index, words] : scenario_.channels) {
    ChannelConfig config = ChannelConfig::decode(words);
    if (config.quota_cells || config.line_wait_us || config.gap_bound_us) gap_fields = true;
    if (config.recovery_mode != RECOVERY_MARK_LOST) recovery_fields = true;
  }
  char missing[120] = "";
  if ((gap_fields || recovery_fields) && (!gap_records_ || !(capability & (1u << 9))))
    snprintf(missing, sizeof missing,
             "the scenario needs the reorder buffer and gap records, CAPABILITY reads 0x%08x",
             capability);
  else if (recovery_fields && !(capability & (1u << 10)))
    snprintf(missing, sizeof missing, "the scenario needs the recovery engine, CAPABILITY reads 0x%08x",
             capability);
  if (missing[0]) throw Failure{missing};
  pool_poll_ = gap_fields || recovery_fields;
  if (!model_) model_.reset(new Model(gap_records_));
  model_->timer_margin_ns = uint64_t(scenario_.param_int("timer_margin_ns", 1500));
  model_->release_margin_ns = uint64_t(scenario_.param_int("release_margin_ns", 2000));
  std::istringstream overrides(scenario_.param("deadline_us", ""));
  int override_channel;
  uint64_t override_us;
  while (overrides >> override_channel >> override_us)
    model_->deadline_override_us[override_channel] = override_us;
  for (auto& [index, fields] : scenario_.sessions) {
    // requests at the line wait and after each backoff, doubled, then one more wait
    uint64_t backoff = strtoull(fields["backoff_us"].c_str(), nullptr, 0);
    uint64_t limit = strtoull(fields["retry_limit"].c_str(), nullptr, 0);
    if (!backoff || limit > 20) continue;
    model_->retry[index] = {backoff * ((2ull << limit) - 1), backoff << limit};
  }
  for (auto& reason : model_->unsupported) error("%s", reason.c_str());
  if (order_search_ && !search_seed_) search_seed_.reset(new Model(*model_));

  csr_write(0x18, 0x3);
  for (auto& [index, words] : scenario_.descriptors)
    for (int w = 0; w < 8; w++) csr_write(0x8000 + 0x20 * index + 4 * w, words[w]);
  for (auto& [index, words] : scenario_.channels)
    for (int w = 7; w >= 0; w--) csr_write(0x10000 + 0x20 * index + 4 * w, words[w]);
  for (auto& key : scenario_.keys) {
    csr_write(0x40, key.src);
    csr_write(0x44, key.dst);
    csr_write(0x48, key.dport | (key.port << 16));
    csr_write(0x4C, key.channel | (key.line << 16));
    csr_write(0x50, 1);
    if (!poll(0x10, 0x2, 0x0, 3000)) throw Failure{"lookup insert stayed busy"};
    csr_expect(0x54, model_->lookup_result, 0x103, "LKP_RESULT after insert");
  }
  csr_write(0x14, 0x4);
  program_sessions();
  for (auto& r : scenario_.rings) {
    RingSoft& ring = ring_[r.index];
    ring.configured = true;
    ring.base = r.base;
    ring.size_log2 = r.size_log2;
    ring.writeback = r.writeback;
    ring.irq_count = r.irq_count;
    ring.irq_time = r.irq_time;
    ring.follow = scenario_.param("consumer_" + std::to_string(r.index), "follow") == "follow";
    ring.consumed = 0;
    ring.acked_slots = 0;
    ring.writeback_seen = false;
    ring.error_seen = false;
    uint32_t base = 0x2000 + 0x40 * r.index;
    csr_write(base + 0x00, uint32_t(r.base));
    csr_write(base + 0x04, uint32_t(r.base >> 32));
    csr_write(base + 0x08, r.size_log2);
    csr_write(base + 0x18, uint32_t(r.writeback));
    csr_write(base + 0x1C, uint32_t(r.writeback >> 32));
    csr_write(base + 0x20, r.irq_count);
    csr_write(base + 0x24, r.irq_time);
    csr_write(base + 0x14, 0);
    csr_write(base + 0x0C, 1);
    ring.enabled = true;
  }
  std::istringstream error_burst(scenario_.param("error_burst", ""));
  int ring_index, burst;
  if (error_burst >> ring_index >> burst) ring_[ring_index].error_burst = burst;
}

void Bench::load_feeds() {
  for (auto& [port, path] : scenario_.feeds) {
    auto frames = read_pcap(path);
    int index = 0;
    for (auto& f : frames) {
      uint64_t cycle = f.time_ns * 384 / 1000;
      mac_[port].queue.push_back(
          {cycle, index, std::move(f.bytes), scenario_.fcs.count({port, index}) > 0});
      index++;
    }
  }
}

bool Bench::quiet() const {
  for (auto& mac : mac_)
    if (!mac.idle()) return false;
  if (!pending_.empty() || outstanding_ || !aw_queue_.empty() || !w_queue_.empty()) return false;
  if (model_ && model_->gaps_open()) return false;
  if (cycle_ - last_out_cycle_ < QUIET_CYCLES || cycle_ - last_axi_cycle_ < QUIET_CYCLES ||
      cycle_ - last_in_cycle_ < QUIET_CYCLES)
    return false;
  for (auto& ring : ring_)
    if (ring.configured && ring.enabled && ring.follow && ring.consumed != ring.last_writeback)
      return false;
  return true;
}

void Bench::run_event(const std::vector<std::string>& args) {
  auto number = [&](size_t i) { return uint32_t(strtoul(args.at(i).c_str(), nullptr, 0)); };
  const std::string& op = args.at(0);
  printf("event @%" PRIu64 ": %s\n", cycle_ - traffic_start_, op.c_str());
  if (op == "write") {
    csr_write(number(1), number(2));
  } else if (op == "read") {
    printf("read 0x%05x: 0x%08x\n", number(1), csr_read(number(1)));
  } else if (op == "expect") {
    csr_expect(number(1), number(2), 0xFFFFFFFF, "event read");
  } else if (op == "expect_mask") {
    csr_expect(number(1), number(2), number(3), "event read");
  } else if (op == "expect_irq") {
    bool level = (top_->o_irq >> number(1)) & 1;
    if (level != bool(number(2))) error("o_irq[%u] is %d", number(1), level);
  } else if (op == "skew") {
    // the pipeline may be one packet ahead of the model, and skews differ by a nanosecond
    int channel = int(number(1));
    const ChannelState& st = model_->state[channel];
    csr_read(0x20000 + 0x20 * channel);
    int32_t skew = int32_t(csr_read(0x20000 + 0x20 * channel + 16));
    if (!st.skew_valid)
      error("channel %d has no skew sample in the model", channel);
    else if (std::abs(int64_t(skew) - st.skew_ns) > 4)
      error("channel %d skew %d ns, expected %" PRId64 " ns", channel, skew, st.skew_ns);
  } else if (op == "status_bit") {
    uint32_t base = 0x20000 + 0x20 * number(1);
    csr_read(base);
    uint32_t flags = csr_read(base + 28);
    if (((flags >> number(2)) & 1) != number(3))
      error("channel %u status word 7 is 0x%08x, bit %u should be %u", number(1), flags, number(2),
            number(3));
  } else if (op == "lookup") {
    csr_write(0x40, number(2));
    csr_write(0x44, number(3));
    csr_write(0x48, number(4));
    csr_write(0x4C, number(5));
    csr_write(0x50, number(1));
    if (!poll(0x10, 0x2, 0x0, 3000)) error("lookup command %u stayed busy", number(1));
    csr_expect(0x54, model_->lookup_result, 0x0FFF0103, "LKP_RESULT");
  } else if (op == "lookup_start") {
    csr_write(0x40, number(2));
    csr_write(0x44, number(3));
    csr_write(0x48, number(4));
    csr_write(0x4C, number(5));
    csr_write(0x50, number(1));
  } else if (op == "chcmd_start") {
    csr_write(0x60, number(1) | (number(2) << 16));
  } else if (op == "counters") {
    counters_live(int(number(1)), int(number(2)));
  } else if (op == "chcmd") {
    csr_write(0x60, number(1) | (number(2) << 16));
    uint64_t accepted = write_accepted_;
    size_t input = inputs_.size();
    if (!poll(0x64, 0x3, 0x2, 20000)) error("channel command %u of channel %u did not complete",
                                          number(2), number(1));
    if (order_search_ && number(2) == 2) {
      if (!input || inputs_[input - 1].kind != ModelInput::WRITE || inputs_[input - 1].addr != 0x60)
        error("reset-state command of channel %u missing from the model input", number(1));
      else
        movable_.push_back({int(number(1)), input - 1, accepted, cycle_});
    }

    // a quiesce is done only after the channel's decided records have left on the stream
    int channel = int(number(1));
    size_t expected = model_->stream.count(channel) ? model_->stream[channel].size() : 0;
    size_t seen = observed_[epoch_].stream[channel].size();
    if (number(2) == 1 && seen != expected)
      error("quiesce of channel %d done with %zu of %zu stream records out", channel, seen, expected);
    if (number(2) == 1) quiesced_at_[channel] = cycle_;
  } else if (op == "req_hold") {
    req_hold_ = number(1) != 0;
  } else if (op == "axi_hold") {
    axi_hold_ = number(1) != 0;
  } else if (op == "quiesce_held") {
    quiesce_held(int(number(1)), int(number(2)), number(3), args.size() > 4 ? number(4) : 0);
  } else if (op == "remember") {
    remembered_[args.at(1)] = csr_read(number(1));
  } else if (op == "expect_unchanged") {
    uint32_t value = csr_read(number(1));
    if (!remembered_.count(args.at(1)))
      error("expect_unchanged of 0x%05x without a remembered value", number(1));
    else if (value != remembered_[args.at(1)])
      error("0x%05x changed from %u to %u", number(1), remembered_[args.at(1)], value);
  } else if (op == "pmu") {
    uint32_t status = csr_read(0x84);
    printf("pmu @%" PRIu64 ": PMU_STATUS 0x%08x\n", cycle_ - traffic_start_, status);
    if ((status & number(1)) != number(2))
      error("PMU_STATUS 0x%08x at traffic cycle %" PRIu64 ", expected 0x%08x under mask 0x%08x",
            status, cycle_ - traffic_start_, number(2), number(1));
  } else if (op == "pmu_banks") {
    uint32_t status = csr_read(0x84);
    int awake = 8 - __builtin_popcount(status >> 24);
    printf("pmu @%" PRIu64 ": PMU_STATUS 0x%08x, %d banks awake\n", cycle_ - traffic_start_, status,
           awake);
    if (awake < int(number(1)) || awake > int(number(2)))
      error("%d buffer banks awake at traffic cycle %" PRIu64 ", expected %u to %u", awake,
            cycle_ - traffic_start_, number(1), number(2));
  } else if (op == "read_timed") {
    // the first timed read of an address is the reference for every later one
    uint64_t start = cycle_;
    csr_expect(number(1), number(2), number(3), "timed read");
    uint64_t latency = cycle_ - start;
    printf("measure read 0x%05x: %" PRIu64 " cycles\n", number(1), latency);
    auto reference = read_reference_.find(number(1));
    if (reference == read_reference_.end())
      read_reference_[number(1)] = latency;
    else if (latency > reference->second)
      error("read of 0x%05x took %" PRIu64 " cycles, %" PRIu64 " when first read", number(1),
            latency, reference->second);
  } else if (op == "counters_exact") {
    // every decided packet has been counted once the port has been quiet for a while
    int channel = int(number(1)), port = int(number(2));
    for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++) {
      uint32_t addr = 0x40000 + 0x40 * channel + 8 * k;
      uint64_t value = csr_read(addr);
      value |= uint64_t(csr_read(addr + 4)) << 32;
      bool unchecked = !exact(*model_, channel) && k >= CH_DUPLICATES;
      if (!unchecked && value != model_->channel_counter[channel][k])
        error("channel %d counter %d reads %" PRIu64 ", expected %" PRIu64, channel, k, value,
              model_->channel_counter[channel][k]);
    }
    for (int k = 0; k < CNT_DROPPED + 1; k++) {
      uint32_t value = csr_read(0x1000 + 0x40 * port + 4 * k);
      bool free = model_->port_counters_inexact && k >= CNT_DELIVERED;
      if (!free && value != model_->port_counter[port][k])
        error("port %d counter %s reads %u, expected %u", port, port_counter_name(k), value,
              model_->port_counter[port][k]);
    }
  } else if (op == "ring_status") {
    // once the ring's writes have completed, PRODUCER equals the last write-back
    int r = int(number(1));
    uint32_t base = 0x2000 + 0x40 * r;
    csr_expect(base + 0x10, ring_[r].last_writeback, ~0u, "ring PRODUCER");
    csr_expect(base + 0x2C, model_->rings[r].dropped, ~0u, "ring DROPPED");
  } else if (op == "state") {
    state_check(int(number(1)));
  } else if (op == "pool_free") {
    state_check(-1);
  } else if (op == "pool_min") {
    uint32_t available = (csr_read(0x28) >> 16) & 0x1FF;
    if (available < number(1))
      error("%u gap records available, at least %u expected", available, number(1));
  } else if (op == "consumer") {
    ring_[number(1)].follow = args.at(2) != "hold";
  } else if (op == "ring_reenable") {
    int r = int(number(1));
    uint32_t base = 0x2000 + 0x40 * r;
    csr_write(base + 0x0C, 0);
    csr_write(base + 0x14, 0);
    csr_write(base + 0x0C, 1);
    ring_[r].consumed = 0;
    ring_[r].acked_slots = 0;
    ring_[r].writeback_seen = false;
    ring_[r].error_seen = false;
    ring_[r].error_burst = 0;
  } else if (op == "reset") {
    if (order_search_) error("the order search replays a run without resets");
    // with hold, frames due during the reset wait and leave back to back after programming
    traffic_paused_ = true;
    skip_due_ = args.size() < 3 || args.at(2) != "hold";
    while (!pending_.empty()) {
      process_pending();
      if (!pending_.empty()) throw Failure{"model events unresolved at reset"};
    }
    finished_models_.push_back(std::move(model_));
    lost_left_.clear();
    epoch_++;
    observed_.resize(epoch_ + 1);
    init_zero_seen_ = false;
    init_done_cycle_ = ~0ull;
    for (auto& ring : ring_) ring = RingSoft{};
    bound_checked_ = 0;
    reset(number(1), true);
    wait_init();
    program();
    printf("measure reset: traffic resumes %" PRIu64 " cycles after STATUS.init was seen\n",
           cycle_ - init_done_cycle_);
    traffic_paused_ = false;
    skip_due_ = false;
  } else {
    error("unknown event %s", op.c_str());
  }
}

void Bench::run_traffic() {
  if (!traffic_start_) traffic_start_ = cycle_;
  traffic_paused_ = false;
  size_t next_event = 0;
  uint64_t last_service = 0;
  while (true) {
    while (next_event < scenario_.events.size() &&
           scenario_.events[next_event].first + traffic_start_ <= cycle_) {
      run_event(scenario_.events[next_event].second);
      next_event++;
    }
    if (cycle_ - last_service >= 16) {
      service_rings();
      last_service = cycle_;
      bound_check(false);
      pool_check();
      for (auto& [at, port] : held_samples_)
        if (cycle_ - traffic_start_ >= at && !held_at_.count(port))
          held_at_[port] = csr_read(0x1000 + 0x40 * port + 4 * CNT_HELD);
    }
    if (next_event == scenario_.events.size() && quiet()) break;
    follow_reads();
    tick();
  }
}

// checks

bool owed_range(const Record& record) {
  return record.type == REC_LOST && (record.flags & FLAG_RING_OVERFLOW);
}

// the end of the adjacent owed ranges from index on, which is moved to the last of them
uint64_t owed_run(const std::vector<Record>& records, size_t& index) {
  uint64_t end = records[index].end();
  while (index + 1 < records.size() && owed_range(records[index + 1]) &&
         records[index + 1].seq == end)
    end = records[++index].end();
  return end;
}

void Bench::compare(const std::string& where, const std::vector<Record>& expected,
                    const std::vector<Record>& observed, bool prefix, bool subsequence) {
  size_t e = 0;
  for (size_t o = 0; o < observed.size(); o++) {
    const Record& got = observed[o];
    if (subsequence) {
      while (e < expected.size() &&
             !(expected[e].type == got.type && expected[e].seq == got.seq &&
               expected[e].count == got.count && expected[e].flags == got.flags))
        e++;
    }
    if (e >= expected.size()) {
      error("%s: unexpected record %zu: %s", where.c_str(), o, got.str().c_str());
      return;
    }
    const Record& want = expected[e++];

    // An owed range waits for a cycle in which no record starts, so a record of the channel that
    // starts first and is dropped joins it. Where the owed ranges split therefore depends on the
    // cycles of the output, and only a run of them with the same bounds and length is compared.
    if (!subsequence && owed_range(want) && owed_range(got) && got.seq == want.seq &&
        got.count != want.count) {
      size_t last_expected = e - 1, last_observed = o;
      uint64_t expected_end = owed_run(expected, last_expected);
      uint64_t observed_end = owed_run(observed, last_observed);
      bool zero = true;
      for (size_t k = o; k <= last_observed; k++)
        if (observed[k].line_port || observed[k].timestamp) zero = false;
      if (expected_end == observed_end && last_expected - (e - 1) == last_observed - o && zero) {
        cover_["owed_split"]++;
        note("owed split", where + ": " + got.str() + " where the model owes " + want.str());
        e = last_expected + 1;
        o = last_observed;
        continue;
      }
    }
    bool marker = want.type != REC_MESSAGE;
    bool snapshot = !marker && (want.flags & FLAG_SNAPSHOT);
    bool hard = got.type != want.type ||
                (got.flags & ~want.flags_free) != (want.flags & ~want.flags_free) ||
                got.channel != want.channel || got.length != want.length ||
                (got.seq != want.seq && !snapshot) || got.count != want.count ||
                got.message != want.message;
    // A message, a session start or a pipeline lost range carries the packet that made it, and
    // in a test with copies on consecutive cycles that can be the copy that ended later.
    bool origin_differs = got.line_port != want.line_port || got.timestamp != want.timestamp;
    bool from_packet = want.type == REC_MESSAGE || want.type == REC_SESSION_START ||
                       (want.type == REC_LOST && !(want.flags & FLAG_RING_OVERFLOW) && !want.origin_free);
    bool other_copy = false;
    if (from_packet && origin_differs) {
      uint64_t copy_seq = want.type == REC_LOST ? want.end() : want.seq;
      if (order_free_ && copies_)
        for (auto& [line_port, stamp] : (*copies_)[{want.channel, copy_seq}])
          if (line_port == got.line_port && stamp == got.timestamp &&
              std::max(stamp, want.timestamp) - std::min(stamp, want.timestamp) < 100)
            other_copy = true;
      if (other_copy) {
        cover_["copy_order"]++;
        auto taken = port_frames_.find({got.line_port >> 2, got.timestamp});
        auto passed = port_frames_.find({want.line_port >> 2, want.timestamp});
        bool first_arrival = ChannelConfig::decode(model_->channel_words[want.channel]).arb_mode == 0;
        if (first_arrival && taken != port_frames_.end() && passed != port_frames_.end() &&
            taken->second.last_cycle > passed->second.last_cycle)
          record_passing({true,
                          int64_t(taken->second.last_cycle + 7) - int64_t(passed->second.due_cycle),
                          want.line_port >> 2, got.line_port >> 2, passed->second.last_cycle,
                          passed->second.due_cycle, taken->second.last_cycle});
        note("copy order", where + ": " + got.str() + " is the other copy of " + want.str());
      } else {
        hard = true;
      }
    }
    if ((want.flags & FLAG_RING_OVERFLOW) && origin_differs) hard = true;
    if (want.type == REC_LOST && want.due_ns && !timer_origin(want, got)) hard = true;
    if (hard) {
      error("%s: record %zu\n  expected %s\n  observed %s%s", where.c_str(), o, want.str().c_str(),
            got.str().c_str(), got.message != want.message ? " (message bytes differ)" : "");
      for (size_t k = o >= 12 ? o - 12 : 0; k < o + 4; k++)
        printf("  record %zu expected %s\n  record %zu observed %s\n", k,
               k < expected.size() ? expected[k].str().c_str() : "none", k,
               k < observed.size() ? observed[k].str().c_str() : "none");
      return;
    }
    if (marker && !want.due_ns && origin_differs && !other_copy)
      note("marker line, port or timestamp",
           where + ": expected " + want.str() + ", observed " + got.str());
  }
  if (!prefix && e < expected.size())
    error("%s: %zu records missing, first %s", where.c_str(), expected.size() - e,
          expected[e].str().c_str());
}

// A range made by a gap's timer leaves no earlier than 1 us before its nominal expiry. It leaves
// no later than 8 us after that expiry or than the record ahead of it, whichever is later, plus
// the wait for a pipeline slot and the output (param timer_slot_ns).
void Bench::check_timer_records(const std::string& where, const std::vector<Record>& expected,
                                const std::vector<Record>& observed,
                                const std::vector<uint64_t>& cycles) {
  int64_t slot = scenario_.param_int("timer_slot_ns", 1000);
  for (size_t i = 0; i < expected.size() && i < observed.size() && i < cycles.size(); i++) {
    const Record& want = expected[i];
    const Record& got = observed[i];
    if (!want.due_ns || got.type != REC_LOST || got.seq != want.seq || got.count != want.count)
      continue;
    int64_t left = int64_t(ptp_time(cycles[i])), due = int64_t(want.due_ns);
    int64_t ahead = i ? int64_t(ptp_time(cycles[i - 1])) : 0;
    int64_t latest = std::max(due + 8000, ahead) + slot;
    timer_records_++;
    timer_earliest_ = std::min(timer_earliest_, left - due);
    timer_latest_ = std::max(timer_latest_, left - due);
    if (left < due - 1000)
      error("%s: %s left %" PRId64 " ns before its nominal expiry", where.c_str(),
            got.str().c_str(), due - left);
    else if (left > latest)
      error("%s: %s left %" PRId64 " ns after its nominal expiry, %" PRId64 " ns after the latest"
            " time allowed", where.c_str(), got.str().c_str(), left - due, left - latest);
  }
}

// frames lost to a full port FIFO change the records, so each message is only matched by
// its sequence against the message the model delivered for it
void Bench::compare_content(const std::string& where, const std::vector<Record>& expected,
                            const std::vector<Record>& observed) {
  std::map<uint64_t, const Record*> by_seq;
  for (auto& record : expected)
    if (record.type == REC_MESSAGE) by_seq[record.seq] = &record;
  for (auto& got : observed) {
    if (got.type != REC_MESSAGE) continue;
    auto it = by_seq.find(got.seq);
    if (it == by_seq.end()) {
      error("%s: %s was never sent", where.c_str(), got.str().c_str());
      return;
    }
    if (got.message != it->second->message || got.flags != it->second->flags) {
      error("%s: %s differs from the message sent", where.c_str(), got.str().c_str());
      return;
    }
  }
}

void Bench::check_tiling(const std::string& where, const std::vector<Record>& records,
                         bool overflow_allowed, const std::vector<Record>& expected) {
  // a destination added to a running channel sees it from the middle of its session
  bool started = !expected.empty() && expected.front().type != REC_SESSION_START;
  uint64_t next = started ? expected.front().seq : 0;
  for (size_t i = 0; i < records.size(); i++) {
    const Record& r = records[i];
    if (r.type == REC_SESSION_START) {
      started = true;
      next = r.seq;
      continue;
    }
    if (!started) {
      error("%s: %s before any session start", where.c_str(), r.str().c_str());
      return;
    }
    if (r.type == REC_MESSAGE && (r.flags & FLAG_SNAPSHOT)) continue;
    if (r.seq != next) {
      error("%s: %s does not continue at %" PRIu64, where.c_str(), r.str().c_str(), next);
      return;
    }
    if (r.type == REC_LOST && r.count == 0) error("%s: empty lost range", where.c_str());
    if ((r.flags & FLAG_RING_OVERFLOW) && !overflow_allowed)
      error("%s: ring-overflow marker on the stream", where.c_str());
    next = r.end();
  }
}

void Bench::check_counters() {
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t sum = 0;
    uint32_t values[NUM_PORT_COUNTERS];
    for (int k = 0; k < 15; k++) {
      values[k] = csr_read(0x1000 + 0x40 * p + 4 * k);
      if (k) sum += values[k];
    }
    if (sum != values[CNT_FRAMES])
      error("port %d: FRAMES %u but the causes add up to %u (FRAMES reads %u again)", p,
            values[CNT_FRAMES], sum, csr_read(0x1000 + 0x40 * p));
    if (model_free_) {
      cover_["overflow"] += values[CNT_OVERFLOW];
      if (values[CNT_FRAMES] != model_->port_counter[p][CNT_FRAMES])
        error("port %d counter FRAMES is %u, expected %u", p, values[CNT_FRAMES],
              model_->port_counter[p][CNT_FRAMES]);
      continue;
    }
    if (model_->port_counters_inexact) {
      // a decision near a timer or a release moves a packet between these three
      uint32_t got = values[CNT_DELIVERED] + values[CNT_HELD] + values[CNT_DROPPED];
      uint32_t want = model_->port_counter[p][CNT_DELIVERED] + model_->port_counter[p][CNT_HELD] +
                      model_->port_counter[p][CNT_DROPPED];
      if (got != want) error("port %d DELIVERED, HELD and DROPPED add up to %u, expected %u", p, got, want);
    }
    for (int k = 0; k < 15; k++) {
      uint32_t want = model_->port_counter[p][k];
      if (model_->port_counters_inexact && (k == CNT_DELIVERED || k == CNT_HELD || k == CNT_DROPPED))
        continue;
      if (order_free_ && (k == CNT_DELIVERED || k == CNT_DROPPED)) {
        // a copy that won by a cycle moves one count between two ports
        order_free_delivered_ += int64_t(values[k]) - int64_t(want);
        continue;
      }
      if (values[k] != want)
        error("port %d counter %s is %u, expected %u", p, port_counter_name(k), values[k], want);
    }
  }
  if (order_free_delivered_ != 0)
    error("DELIVERED and DROPPED over all ports differ by %" PRId64 " from the model",
          order_free_delivered_);
  for (auto& [index, words] : scenario_.channels) {
    uint64_t values[NUM_CHANNEL_COUNTERS];
    for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++) {
      uint32_t addr = 0x40000 + 0x40 * index + 8 * k;
      uint64_t low = csr_read(addr);
      uint64_t high = csr_read(addr + 4);
      values[k] = low | (high << 32);
    }
    if (model_free_) {
      check_gaps_bounds(index, values);
      continue;
    }
    static const char* names[] = {"PACKETS_A", "PACKETS_B", "PACKETS_RETRANS", "PACKETS_SNAPSHOT",
                                  "DUPLICATES", "GAPS", "RECOVERED", "LOST"};
    bool exact_channel = exact(*model_, index);
    bool chosen = model_->counter_choices.count(index) && counters_allowed(*model_, index, values);
    if (chosen) cover_["counters_by_order"]++;
    for (int k = 0; k < NUM_CHANNEL_COUNTERS && !chosen; k++) {
      uint64_t want = model_->channel_counter[index][k];
      if (!exact_channel && k >= CH_DUPLICATES) continue;
      auto slack = model_->same_records_slack.find(index);
      if (k == CH_DUPLICATES && slack != model_->same_records_slack.end() &&
          values[k] + slack->second >= want && values[k] <= want + slack->second)
        continue;
      if (values[k] != want)
        error("channel %d counter %s is %" PRIu64 ", expected %" PRIu64, index, names[k],
              values[k], want);
    }
    check_counters_by_records(index, values);
    const ChannelState& st = model_->state[index];
    uint32_t base = 0x20000 + 0x20 * index;
    uint64_t frontier = csr_read(base);
    frontier |= uint64_t(csr_read(base + 4)) << 32;
    uint64_t high = csr_read(base + 8);
    high |= uint64_t(csr_read(base + 12)) << 32;
    uint32_t flags = csr_read(base + 28);
    if (!exact(*model_, index) && frontier != high)
      error("channel %d status E %" PRIu64 " and H %" PRIu64 " with every gap resolved", index,
            frontier, high);
    if (st.session && exact(*model_, index) && (frontier != st.frontier || high != st.high_mark)) {
      error("channel %d status E %" PRIu64 " H %" PRIu64 ", expected %" PRIu64, index, frontier,
            high, st.frontier);
      for (int w = 0; w < 8; w++) printf("  status word %d: 0x%08x\n", w, csr_read(base + 4 * w));
    }
    if (((flags >> 3) & 1) != st.session || ((flags >> 5) & 1) != st.halted || (flags & 7))
      error("channel %d status word 7 is 0x%08x (session %d, halted %d expected)", index, flags,
            st.session, st.halted);
    if (scenario_.param_int("check_skew", 0)) {
      if (st.skew_valid && int32_t(csr_read(base + 16)) != int32_t(st.skew_ns))
        error("channel %d skew %d ns, expected %" PRId64, index, int32_t(csr_read(base + 16)),
              st.skew_ns);
      if (st.a_seen && csr_read(base + 20) != uint32_t(st.last_a_ns))
        error("channel %d last A arrival 0x%08x, expected 0x%08x", index, csr_read(base + 20), uint32_t(st.last_a_ns));
      if (st.b_seen && csr_read(base + 24) != uint32_t(st.last_b_ns))
        error("channel %d last B arrival differs", index);
    }
  }
  for (int r = 0; r < NUM_RINGS; r++) {
    RingSoft& ring = ring_[r];
    if (!ring.configured) continue;
    uint32_t base = 0x2000 + 0x40 * r;
    uint32_t producer = csr_read(base + 0x10);
    if (ring.writeback_seen && producer != ring.last_writeback)
      error("ring %d PRODUCER %u, last write-back %u", r, producer, ring.last_writeback);
    if (!ring.error_burst && !ring.had_error) {
      uint32_t dropped = csr_read(base + 0x2C);
      // A timing-dependent channel can send the ring other records than the model does while
      // it is full, so its DROPPED is then only bounded below by the overflow markers.
      bool ring_exact = true;
      uint32_t markers = 0;
      for (auto& [c, list] : model_->ring_records[r])
        if (!exact(*model_, c)) ring_exact = false;
      for (auto& [c, list] : observed_[epoch_].ring[r]) {
        if (!exact(*model_, c)) ring_exact = false;
        for (const Record& record : list)
          if (record.type == REC_LOST && (record.flags & FLAG_RING_OVERFLOW)) markers++;
      }
      if (ring_exact && dropped != model_->rings[r].dropped)
        error("ring %d DROPPED %u, expected %u", r, dropped, model_->rings[r].dropped);
      if (!ring_exact && dropped < markers)
        error("ring %d DROPPED %u with %u overflow markers", r, dropped, markers);
      if (!ring_exact && dropped != model_->rings[r].dropped)
        note("ring dropped", "ring " + std::to_string(r) + " DROPPED " + std::to_string(dropped) +
                                 ", model " + std::to_string(model_->rings[r].dropped) +
                                 ", with a timing-dependent channel");
    }
  }
  uint32_t irq_status = csr_read(0x14);
  if ((irq_status & 3) != (model_->irq_status & 3))
    error("IRQ_STATUS 0x%x, expected 0x%x in bits 1:0", irq_status, model_->irq_status);
  bool block_irq = (top_->o_irq >> 16) & 1;
  if (block_irq != bool(irq_status & csr_read(0x18) & 7))
    error("o_irq[16] is %d with IRQ_STATUS 0x%x", block_irq, irq_status);
}

// the model does not know which frames a port overflow dropped, so GAPS is only bounded: one
// per packet at most, and at least one when a pipeline lost range left on the stream
void Bench::check_gaps_bounds(int channel, const uint64_t* values) {
  uint64_t sequenced = 0;
  for (int k = CH_PACKETS_A; k <= CH_PACKETS_SNAPSHOT; k++) sequenced += values[k];
  uint64_t ranges = 0;
  for (auto& r : observed_[epoch_].stream[channel])
    if (r.type == REC_LOST && !(r.flags & (FLAG_MALFORMED | FLAG_RING_OVERFLOW))) ranges++;
  uint64_t gaps = values[CH_GAPS];
  if (gaps > sequenced)
    error("channel %d counter GAPS is %" PRIu64 " for %" PRIu64 " packets", channel, gaps,
          sequenced);
  if (ranges && !gaps)
    error("channel %d counter GAPS is 0 with %" PRIu64 " lost ranges on the stream", channel,
          ranges);
  cover_["gaps_bounds"]++;
}

// counters of a timing-dependent channel from its own records
void Bench::check_counters_by_records(int channel, const uint64_t* values) {
  if (exact(*model_, channel)) return;
  uint64_t sequenced = 0;
  for (int k = CH_PACKETS_A; k <= CH_PACKETS_SNAPSHOT; k++) sequenced += values[k];

  // GAPS needs no records
  uint64_t gaps = values[CH_GAPS], want_gaps = model_->channel_counter[channel][CH_GAPS];
  uint64_t slack = model_->gaps_slack.count(channel) ? model_->gaps_slack[channel] : 0;
  if (!model_->gaps_unbounded.count(channel) &&
      (gaps + slack < want_gaps || gaps > want_gaps + slack))
    error("channel %d counter GAPS is %" PRIu64 ", expected %" PRIu64 " within %" PRIu64, channel,
          gaps, want_gaps, slack);
  if (gaps > sequenced)
    error("channel %d counter GAPS is %" PRIu64 " for %" PRIu64 " packets", channel, gaps,
          sequenced);

  ChannelConfig config = ChannelConfig::decode(model_->channel_words[channel]);
  const std::vector<Record>* records = nullptr;
  if (config.dest_stream)
    records = &observed_[epoch_].stream[channel];
  else if (config.dest_ring && !ring_[config.ring].had_error && !model_->rings[config.ring].dropped)
    records = &observed_[epoch_].ring[config.ring][channel];
  if (!records) {
    note("counters", "channel " + std::to_string(channel) + " has no complete record list");
    return;
  }
  uint64_t recovered = 0, lost = 0;
  std::set<std::pair<uint8_t, uint64_t>> packets;
  for (auto& r : *records) {
    if (r.type == REC_MESSAGE) {
      if (r.flags & (FLAG_RECOVERED | FLAG_SNAPSHOT)) recovered++;
      packets.insert({r.line_port, r.timestamp});
    } else if (r.type == REC_LOST && !(r.flags & (FLAG_MALFORMED | FLAG_RING_OVERFLOW))) {
      lost += r.count;
    }
  }
  uint64_t never = model_->never_duplicate.count(channel) ? model_->never_duplicate[channel] : 0;
  uint64_t ceiling = sequenced - std::min(sequenced, uint64_t(packets.size()) + never);
  uint64_t duplicates = values[CH_DUPLICATES];
  uint64_t want_duplicates = model_->channel_counter[channel][CH_DUPLICATES];
  if (duplicates > ceiling)
    error("channel %d counter DUPLICATES is %" PRIu64 ", but only %" PRIu64
          " of its %" PRIu64 " packets delivered nothing", channel, duplicates, ceiling, sequenced);

  slack = model_->duplicates_slack.count(channel) ? model_->duplicates_slack[channel] : 0;
  if (!model_->duplicates_unbounded.count(channel) &&
      (duplicates + slack < want_duplicates || duplicates > want_duplicates + slack))
    error("channel %d counter DUPLICATES is %" PRIu64 ", expected %" PRIu64 " within %" PRIu64,
          channel, duplicates, want_duplicates, slack);
  if (values[CH_RECOVERED] != recovered)
    error("channel %d counter RECOVERED is %" PRIu64 ", its records carry %" PRIu64
          " recovered and snapshot messages", channel, values[CH_RECOVERED], recovered);
  if (values[CH_LOST] != lost)
    error("channel %d counter LOST is %" PRIu64 ", its lost ranges cover %" PRIu64, channel,
          values[CH_LOST], lost);
  cover_["counters_by_records"]++;
}

void Bench::latency_check() {
  long channel = scenario_.param_int("latency_channel", -1);
  if (channel < 0) return;
  long limit = scenario_.param_int("latency_limit", 40);

  // frames on two ports can start in one cycle and share a timestamp
  std::map<std::pair<int, uint64_t>, uint64_t> ingress;
  for (auto& [port, list] : ingress_cycles_)
    for (auto& [last, stamp] : list) ingress[{port, stamp}] = last;
  std::map<std::pair<int, uint64_t>, uint64_t> samples;
  uint64_t worst = 0, best = ~0ull, count = 0;
  for (auto& [port, stamp, out_cycle] : latency_) {
    auto it = ingress.find({port, stamp});
    if (it == ingress.end()) continue;
    uint64_t latency = out_cycle - it->second;
    samples[{port, stamp}] = out_cycle;
    worst = std::max(worst, latency);
    best = std::min(best, latency);
    count++;
  }
  if (!count) {
    error("no latency sample");
    return;
  }
  printf("measure latency: %" PRIu64 " packets, %" PRIu64 " to %" PRIu64
         " cycles from last ingress beat to first o_out beat (limit %ld)\n",
         count, best, worst, limit);
  if (long(worst) > limit) error("latency %" PRIu64 " cycles exceeds %ld", worst, limit);
  latency_beside(samples);
}

// latency of the samples whose first beat left while another channel released held data
void Bench::latency_beside(const std::map<std::pair<int, uint64_t>, uint64_t>& samples) {
  if (scenario_.param_int("latency_beside", -1) < 0) return;
  std::map<std::pair<int, uint64_t>, uint64_t> ingress;
  for (auto& [port, list] : ingress_cycles_)
    for (auto& [last, stamp] : list) ingress[{port, stamp}] = last;

  // a record that left more than 200 cycles after its first beat was held, and held records
  // less than 64 cycles apart belong to one release
  std::vector<std::pair<uint64_t, uint64_t>> windows;
  for (auto& [stamp, out_cycle] : beside_out_) {
    uint64_t first_beat = (stamp - PTP_BASE_NS) * 384 / 1000;
    if (out_cycle < first_beat + 200) continue;
    if (!windows.empty() && out_cycle < windows.back().second + 64)
      windows.back().second = out_cycle;
    else
      windows.push_back({out_cycle, out_cycle});
  }
  uint64_t worst = 0, best = ~0ull, count = 0;
  for (auto& [key, out_cycle] : samples) {
    bool inside = false;
    for (auto& [from, to] : windows)
      if (out_cycle + 40 >= from && out_cycle <= to) inside = true;
    if (!inside) continue;
    uint64_t latency = out_cycle - ingress.at(key);
    worst = std::max(worst, latency);
    best = std::min(best, latency);
    count++;
  }
  if (!count) {
    error("no latency sample during the %zu releases of channel %ld", windows.size(),
          scenario_.param_int("latency_beside", -1));
    return;
  }
  printf("measure latency beside releases: %" PRIu64 " packets in %zu releases, %" PRIu64
         " to %" PRIu64 " cycles\n", count, windows.size(), best, worst);
}

// channel status and free gap records against the model, read while the block is quiet
void Bench::state_check(int channel) {
  if (channel >= 0) {
    const ChannelState& st = model_->state[channel];
    uint32_t base = 0x20000 + 0x20 * channel;
    uint64_t frontier = csr_read(base) | uint64_t(csr_read(base + 4)) << 32;
    uint64_t high = csr_read(base + 8) | uint64_t(csr_read(base + 12)) << 32;
    uint32_t open = csr_read(base + 28) & 7;
    if (frontier != st.frontier || high != st.high_mark || open != st.gaps.size())
      error("channel %d status E %" PRIu64 " H %" PRIu64 " with %u gaps open, model E %" PRIu64
            " H %" PRIu64 " with %zu", channel, frontier, high, open, st.frontier, st.high_mark,
            st.gaps.size());
  }
  uint32_t free_records = csr_read(0x28) & 0x1FF;
  if (free_records != model_->records_free())
    error("GAP_STATUS shows %u free gap records, model %u", free_records, model_->records_free());
}

void Bench::counters_live(int first, int second) {
  // a read lies between the model at the start of the previous call and the model now, because
  // the model decides a packet at its last beat and the block some cycles later, and calls start
  // at least 270 cycles apart
  const int channels[2] = {first, second};
  std::map<std::pair<int, int>, uint64_t> next_floor;
  std::map<int, uint64_t> next_frontier_floor;
  for (int channel : channels) {
    for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++)
      next_floor[{channel, k}] = model_->channel_counter[channel][k];
    if (model_->state[channel].session) next_frontier_floor[channel] = model_->state[channel].frontier;
  }

  for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++) {
    uint32_t low[2], high[2];
    low[0] = csr_read(0x40000 + 0x40 * first + 8 * k);
    low[1] = csr_read(0x40000 + 0x40 * second + 8 * k);
    high[0] = csr_read(0x40000 + 0x40 * first + 8 * k + 4);
    high[1] = csr_read(0x40000 + 0x40 * second + 8 * k + 4);
    for (int i = 0; i < 2; i++) {
      int channel = channels[i];
      uint64_t value = low[i] | uint64_t(high[i]) << 32;
      uint64_t ceiling = model_->channel_counter[channel][k];
      auto key = std::make_pair(channel, k);
      uint64_t floor = counter_floor_.count(key) ? counter_floor_[key] : 0;
      if (counter_seen_.count(key) && value < counter_seen_[key])
        error("channel %d counter %d went back from %" PRIu64 " to %" PRIu64, channel, k,
              counter_seen_[key], value);
      bool unchecked = !exact(*model_, channel) && k >= CH_DUPLICATES;
      if (!unchecked && (value > ceiling || value < floor))
        error("channel %d counter %d read %" PRIu64 " during traffic, model between %" PRIu64
              " and %" PRIu64, channel, k, value, floor, ceiling);
      counter_seen_[key] = value;
    }
  }

  // word 0 of one channel, then words 1 to 3 of the other, then the rest of the first
  for (int i = 0; i < 2; i++) {
    int channel = channels[i];
    int other = channels[1 - i];
    uint32_t base = 0x20000 + 0x20 * channel;
    uint32_t other_base = 0x20000 + 0x20 * other;
    uint32_t frontier_low = csr_read(base);
    uint32_t other_high_low = csr_read(other_base + 8);
    uint32_t other_high_high = csr_read(other_base + 12);
    uint32_t frontier_high = csr_read(base + 4);
    uint32_t high_low = csr_read(base + 8);
    uint32_t high_high = csr_read(base + 12);
    uint64_t frontier = frontier_low | uint64_t(frontier_high) << 32;
    uint64_t high = high_low | uint64_t(high_high) << 32;
    uint64_t other_high = other_high_low | uint64_t(other_high_high) << 32;
    const ChannelState& st = model_->state[channel];
    // word 1 after the other channel's snapshot takes a new one, so H may be ahead of E
    if (frontier > high)
      error("channel %d status E %" PRIu64 " from the first snapshot above H %" PRIu64
            " from the second", channel, frontier, high);
    if (st.session) {
      uint64_t floor = frontier_floor_.count(channel) ? frontier_floor_[channel] : 0;
      if (frontier > st.frontier || frontier < floor)
        error("channel %d status E %" PRIu64 " during traffic, model between %" PRIu64
              " and %" PRIu64, channel, frontier, floor, st.frontier);
      if (frontier_seen_.count(channel) && frontier < frontier_seen_[channel])
        error("channel %d status E went back from %" PRIu64 " to %" PRIu64, channel,
              frontier_seen_[channel], frontier);
      frontier_seen_[channel] = frontier;
    }
    if (model_->state[other].session && other_high > model_->state[other].high_mark)
      error("channel %d status H %" PRIu64 " read behind another snapshot, model %" PRIu64, other,
            other_high, model_->state[other].high_mark);
  }

  for (auto& [key, value] : next_floor) counter_floor_[key] = value;
  for (auto& [channel, value] : next_frontier_floor) frontier_floor_[channel] = value;
}

// A read accepted after a record has been seen must count the decision that made the record,
// because the record leaves only after it. The block decides after the model, so the model's
// count at the read is a ceiling for a channel that it follows exactly and in the block's
// order, except for what a gap timer adds, because the block's timer may fire up to 1 us ahead
// of the model's.
Bench::Follow::Seen Bench::Follow::before(uint64_t cycle) const {
  Seen seen{0, 0, 0, 0, 0};
  for (auto it = history.rbegin(); it != history.rend(); ++it)
    if (it->cycle < cycle) return *it;
  return seen;
}

void Bench::follow_reads() {
  for (auto& [channel, follow] : follow_) {
    if (!follow.due) continue;
    follow.due = false;
    uint32_t base = 0x40000 + 0x40 * channel;
    ChannelConfig config = ChannelConfig::decode(model_->channel_words[channel]);
    auto read_counter = [&](int k, const char* name) {
      uint64_t low = csr_read(base + 8 * k);
      Follow::Seen seen = follow.before(read_accepted_);
      uint64_t high = csr_read(base + 8 * k + 4);
      uint64_t value = low | high << 32;
      uint64_t floor = k == CH_LOST                       ? seen.lost
                       : k == CH_GAPS && !config.max_gap ? seen.ranges
                                                         : 0;

      // every timer whose latest expiry and slot have passed is counted, and none more than
      // 1 us ahead of its nominal expiry
      uint64_t ceiling = model_->channel_counter[channel][k];
      if (k == CH_LOST && exact(*model_, channel)) {
        int64_t slot = scenario_.param_int("timer_slot_ns", 1000);
        uint64_t timed_floor = 0;
        for (auto& [due, count] : model_->timer_lost[channel])
          if (due + 8000 + slot < ptp_time(read_accepted_)) timed_floor += count;
        floor = std::max(floor, timed_floor);
        ceiling += model_->lost_due_by(channel, ptp_time(cycle_) + 1000);
      }
      if (value < floor)
        error("channel %d %s read %" PRIu64 " after records that need at least %" PRIu64, channel,
              name, value, floor);
      bool timed = config.max_gap && k == CH_DUPLICATES;
      bool ordered = !order_search_ && !model_->same_records_slack.count(channel);
      if (exact(*model_, channel) && ordered && !timed && value > ceiling)
        error("channel %d %s read %" PRIu64 ", above the model's %" PRIu64, channel, name, value,
              ceiling);
      return std::make_pair(value, seen);
    };
    read_counter(CH_LOST, "LOST");
    read_counter(CH_GAPS, "GAPS");
    uint64_t a = read_counter(CH_PACKETS_A, "PACKETS_A").first;
    auto [b, seen] = read_counter(CH_PACKETS_B, "PACKETS_B");
    if (a + b < seen.packets)
      error("channel %d PACKETS_A and PACKETS_B read %" PRIu64 " after messages of %" PRIu64
            " packets", channel, a + b, seen.packets);
    read_counter(CH_DUPLICATES, "DUPLICATES");

    // the release frontier passes every record that has left
    uint64_t frontier = csr_read(0x20000 + 0x20 * channel);
    Follow::Seen before = follow.before(read_accepted_);
    frontier |= uint64_t(csr_read(0x20000 + 0x20 * channel + 4)) << 32;
    if (frontier < before.end)
      error("channel %d status E %" PRIu64 " after a record that ends at %" PRIu64, channel,
            frontier, before.end);
    follow_reads_++;
  }
}

// two orders that leave a channel in one state are kept as one model, with the counters of
// the other as an offset, and the ports' DELIVERED, HELD and DROPPED then only as a sum
void merge_counters(Model& kept, const Model& other) {
  std::set<int> channels;
  for (auto& [channel, choices] : kept.counter_choices) channels.insert(channel);
  for (auto& [channel, choices] : other.counter_choices) channels.insert(channel);
  for (int channel = 0; channel < NUM_CHANNELS; channel++)
    for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++)
      if (kept.channel_counter[channel][k] != other.channel_counter[channel][k])
        channels.insert(channel);
  for (int channel : channels) {
    auto& choices = kept.counter_choices[channel];
    if (choices.empty()) choices.insert({});
    std::set<std::array<int64_t, NUM_CHANNEL_COUNTERS>> theirs{{}};
    auto found = other.counter_choices.find(channel);
    if (found != other.counter_choices.end() && !found->second.empty()) theirs = found->second;
    for (auto offset : theirs) {
      for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++)
        offset[k] += int64_t(other.channel_counter[channel][k]) -
                     int64_t(kept.channel_counter[channel][k]);
      choices.insert(offset);
    }
  }
  for (int p = 0; p < NUM_PORTS; p++)
    for (int k = CNT_DELIVERED; k <= CNT_DROPPED; k++)
      if (kept.port_counter[p][k] != other.port_counter[p][k]) kept.port_counters_inexact = true;
}

bool counters_allowed(const Model& model, int channel, const uint64_t* values) {
  auto found = model.counter_choices.find(channel);
  std::set<std::array<int64_t, NUM_CHANNEL_COUNTERS>> choices{{}};
  if (found != model.counter_choices.end() && !found->second.empty()) choices = found->second;
  for (auto& offset : choices) {
    bool match = true;
    for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++)
      if (int64_t(values[k]) != int64_t(model.channel_counter[channel][k]) + offset[k]) match = false;
    if (match) return true;
  }
  return false;
}

void Bench::order_search() {
  if (epoch_ || !search_seed_) {
    error("the order search needs one run from its start");
    return;
  }
  const uint64_t window = uint64_t(scenario_.param_int("order_window", 16));
  const size_t largest = 10;

  // channel of every sequenced frame, by the lookup table of the run
  std::vector<int> channel_of(inputs_.size(), -1);
  std::map<int, std::vector<size_t>> frames_of;
  for (size_t i = 0; i < inputs_.size(); i++) {
    const ModelInput& input = inputs_[i];
    if (input.kind != ModelInput::FRAME || !input.init_done) continue;
    ParsedFrame parsed = parse_frame(input.bytes, input.fcs_bad);
    if (parsed.cause >= 0) continue;
    auto found = model_->lookup.find(
        LookupKey{parsed.src_ip, parsed.dst_ip, parsed.dst_port, uint8_t(input.port)});
    if (found == model_->lookup.end()) continue;
    channel_of[i] = int(found->second & 0x1FF);
    frames_of[channel_of[i]].push_back(i);
  }

  // runs of one channel's frames, each within the window of the one before, on two ports or more
  std::map<size_t, std::vector<size_t>> run_at;
  std::set<size_t> in_run;
  for (auto& [channel, list] : frames_of) {
    size_t i = 0;
    while (i < list.size()) {
      std::vector<size_t> run{list[i]};
      while (i + run.size() < list.size() && run.size() < largest &&
             inputs_[list[i + run.size()]].last_cycle - inputs_[run.back()].last_cycle <= window)
        run.push_back(list[i + run.size()]);
      std::set<int> ports;
      for (size_t k : run) ports.insert(inputs_[k].port);
      if (ports.size() > 1) {
        run_at[run.front()] = run;
        in_run.insert(run.begin(), run.end());
      }
      i += run.size();
    }
  }

  // A timer expires from 1 us before to 8 us after its nominal time and then waits for its
  // slot, so a packet of the channel that meets the gap in that span may be decided before or
  // after the expiry. The replay holds such an expiry back and tries both orders at the packet.
  const uint64_t late = 8000 + uint64_t(scenario_.param_int("timer_slot_ns", 1000));
  size_t replay_at = 0;
  auto meets = [&](const Model& model, int channel, const Gap& gap, size_t k) {
    const ModelInput& input = inputs_[k];
    if (ptp_time(input.last_cycle + 15) + 1000 < gap.due_ns ||
        ptp_time(input.last_cycle) > gap.due_ns + late)
      return false;
    ParsedFrame parsed = parse_frame(input.bytes, input.fcs_bad);
    auto found = model.lookup.find(
        LookupKey{parsed.src_ip, parsed.dst_ip, parsed.dst_port, uint8_t(input.port)});
    if (found == model.lookup.end()) return false;
    uint64_t first = 0, end = 0;
    if (!model.packet_range(channel, int((found->second >> 16) & 3), parsed.payload, &first, &end,
                            nullptr, nullptr))
      return false;
    return end > gap.start && first < gap.end;
  };
  auto hold = [&](const Model& model, int channel, const Gap& gap) {
    auto list = frames_of.find(channel);
    if (list == frames_of.end()) return false;
    for (size_t k : list->second) {
      if (k < replay_at) continue;
      if (ptp_time(inputs_[k].last_cycle) > gap.due_ns + late) break;
      if (meets(model, channel, gap, k)) return true;
    }
    return false;
  };

  std::vector<std::unique_ptr<Model>> beam;
  beam.emplace_back(new Model(*search_seed_));
  beam[0]->order_known = true;
  beam[0]->keep_sources = false;
  beam[0]->timers_searched = true;
  beam[0]->hold_expiry = hold;
  const auto& observed = observed_[0].stream;
  // a channel whose records hang on timing is left to the invariants, in any order
  auto consistent = [&](const Model& model, int channel, size_t from) {
    if (model.inexact.count(channel)) return true;
    auto list = model.stream.find(channel);
    if (list == model.stream.end()) return true;
    auto seen = observed.find(channel);
    size_t have = seen == observed.end() ? 0 : seen->second.size();
    for (size_t k = from; k < list->second.size(); k++)
      if (k >= have || !same_record(list->second[k], seen->second[k])) return false;
    return true;
  };
  auto run_frame = [&](Model& model, const ModelInput& input) {
    model.advance(ptp_time(input.last_cycle));
    model.frame(input.port, input.bytes, input.fcs_bad, input.init_done, input.timestamp);
  };
  auto apply = [&](Model& model, const ModelInput& input) {
    if (input.kind == ModelInput::WRITE)
      model.csr_write(input.addr, input.data);
    else if (input.kind == ModelInput::ADVANCE)
      model.advance(ptp_time(input.last_cycle));
    else
      run_frame(model, input);
  };

  // A reset-state command comes after every packet of its channel due before its write was
  // accepted, and before every packet whose last beat came less than 6 cycles before the read
  // that saw it done. Each place between the packets in between is tried, with a cycle of
  // margin at both ends for where the testbench samples.
  std::vector<uint64_t> due(inputs_.size(), 0);
  std::map<int, uint64_t> port_due;
  for (size_t i = 0; i < inputs_.size(); i++) {
    const ModelInput& input = inputs_[i];
    if (input.kind != ModelInput::FRAME || !input.init_done) continue;
    if (parse_frame(input.bytes, input.fcs_bad).cause >= 0) continue;
    uint64_t cycle = input.last_cycle + 15;
    auto previous = port_due.find(input.port);
    if (previous != port_due.end()) cycle = std::max(cycle, previous->second + 16);
    due[i] = port_due[input.port] = cycle;
  }
  struct Window {
    int channel;
    size_t command, end;
    std::vector<size_t> places;
  };
  std::map<size_t, Window> window_at;
  for (auto& m : movable_) {
    Window window{m.channel, m.input, m.input, {}};
    for (size_t k : frames_of[m.channel])
      if (due[k] + 1 >= m.accepted && inputs_[k].last_cycle + 6 <= m.done + 1)
        window.places.push_back(k);
    size_t start = m.input;
    if (!window.places.empty()) {
      start = std::min(start, window.places.front());
      window.end = std::max(window.end, window.places.back());
    }
    printf("reset-state of channel %d: write accepted @%" PRIu64 ", done seen @%" PRIu64 "\n",
           m.channel, m.accepted, m.done);
    for (size_t k : window.places)
      printf("  packet between: port %d last beat @%" PRIu64 " due @%" PRIu64 "\n", inputs_[k].port,
             inputs_[k].last_cycle, due[k]);
    window.places.push_back(window.places.empty() || window.command > window.places.back()
                                ? window.command
                                : window.end + 1);
    for (size_t k = start; k <= window.end; k++)
      if (in_run.count(k) || window_at.count(k))
        error("order search: the reset-state window of channel %d meets another search", m.channel);
    window_at[start] = window;
  }

  // two orders are kept as one only when every channel searched so far is in one state
  std::set<int> searched;
  auto signature_of = [&](const Model& model, int channel) {
    searched.insert(channel);
    std::string text;
    for (int c : searched) text += branch_signature(model, c) + "|";
    return text;
  };

  uint64_t runs = 0, tried = 0, places = 0, timers = 0;
  size_t widest = 1;

  // a branch whose records match is kept once for each state it leaves
  auto keep = [&](std::unique_ptr<Model> branch, int channel,
                  std::vector<std::unique_ptr<Model>>& next,
                  std::map<std::string, size_t>& signatures) {
    tried++;
    if (!consistent(*branch, channel, 0)) return;
    std::string signature = signature_of(*branch, channel);
    auto same = signatures.find(signature);
    if (same == signatures.end()) {
      signatures[signature] = next.size();
      next.push_back(std::move(branch));
      return;
    }
    merge_counters(*next[same->second], *branch);
  };
  std::set<int> diverged;
  for (size_t i = 0; i < inputs_.size(); i++) {
    const ModelInput& input = inputs_[i];
    replay_at = i;
    auto placed = window_at.find(i);
    if (placed != window_at.end()) {
      const Window& window = placed->second;
      int channel = window.channel;
      std::vector<std::unique_ptr<Model>> next;
      std::map<std::string, size_t> signatures;
      if (diverged.count(channel)) {
        for (auto& model : beam)
          for (size_t k = i; k <= window.end; k++) apply(*model, inputs_[k]);
        i = window.end;
        continue;
      }
      for (auto& model : beam) {
        for (size_t at : window.places) {
          std::unique_ptr<Model> branch(new Model(*model));
          for (size_t k = i; k <= window.end + 1; k++) {
            if (k == at) apply(*branch, inputs_[window.command]);
            if (k != window.command && k <= window.end) apply(*branch, inputs_[k]);
          }
          places++;
          keep(std::move(branch), channel, next, signatures);
        }
      }
      if (next.empty()) {
        error("order search: no place of the reset-state command of channel %d among its %zu "
              "packets in between gives the records seen", channel, window.places.size() - 1);
        diverged.insert(channel);
        for (auto& model : beam)
          for (size_t k = i; k <= window.end; k++) apply(*model, inputs_[k]);
      } else {
        if (next.size() > 64) next.resize(64);
        beam = std::move(next);
        widest = std::max(widest, beam.size());
      }
      i = window.end;
      continue;
    }
    if (input.kind == ModelInput::WRITE) {
      for (auto& model : beam) model->csr_write(input.addr, input.data);
      continue;
    }
    if (input.kind == ModelInput::ADVANCE) {
      for (auto& model : beam) model->advance(ptp_time(input.last_cycle));
      continue;
    }
    auto run = run_at.find(i);
    if (run == run_at.end()) {
      if (in_run.count(i)) continue;
      int channel = channel_of[i];
      bool near = false;
      if (channel >= 0 && !diverged.count(channel))
        for (auto& model : beam)
          for (const Gap& gap : model->state[channel].gaps)
            if (meets(*model, channel, gap, i)) near = true;
      if (!near) {
        for (auto& model : beam) run_frame(*model, input);
        continue;
      }
      timers++;
      std::vector<std::unique_ptr<Model>> next;
      std::map<std::string, size_t> signatures;
      for (auto& model : beam) {
        for (bool expire_first : {false, true}) {
          std::unique_ptr<Model> branch(new Model(*model));
          if (expire_first) {
            bool any = false;
            for (size_t g = 0; g < branch->state[channel].gaps.size();) {
              if (meets(*branch, channel, branch->state[channel].gaps[g], i)) {
                branch->expire(channel, g);
                any = true;
              } else {
                g++;
              }
            }
            if (!any) continue;
          }
          run_frame(*branch, input);
          keep(std::move(branch), channel, next, signatures);
        }
      }
      if (next.empty()) {
        error("order search: neither order of a packet of channel %d and the expiry of a gap it"
              " meets gives the records seen", channel);
        auto seen = observed.find(channel);
        for (auto& model : beam) {
          const std::vector<Record>& list = model->stream[channel];
          for (size_t k = 0; k < list.size(); k++) {
            bool have = seen != observed.end() && k < seen->second.size();
            if (have && same_record(list[k], seen->second[k])) continue;
            printf("  a kept order parts at record %zu: expected %s, observed %s\n", k,
                   list[k].str().c_str(), have ? seen->second[k].str().c_str() : "none");
            break;
          }
        }
        diverged.insert(channel);
        for (auto& model : beam) run_frame(*model, input);
        continue;
      }
      if (next.size() > 64) next.resize(64);
      beam = std::move(next);
      widest = std::max(widest, beam.size());
      continue;
    }
    int channel = channel_of[i];
    runs++;
    if (diverged.count(channel) || beam[0]->inexact.count(channel)) {
      for (auto& model : beam)
        for (size_t k : run->second) run_frame(*model, inputs_[k]);
      continue;
    }
    auto orders = interleavings(run->second, inputs_, window);
    std::vector<std::unique_ptr<Model>> next;
    std::map<std::string, size_t> signatures;
    // the least lateness of any order that gives the records seen
    Passing least;
    bool in_order = false;
    for (auto& model : beam) {
      auto list = model->stream.find(channel);
      size_t from = list == model->stream.end() ? 0 : list->second.size();
      for (auto& order : orders) {
        std::unique_ptr<Model> branch(new Model(*model));
        for (size_t k : order) run_frame(*branch, inputs_[k]);
        tried++;
        if (!consistent(*branch, channel, from)) continue;
        Passing passing = order_lateness(order);
        if (!passing.seen)
          in_order = true;
        else if (!least.seen || passing.lateness < least.lateness)
          least = passing;
        std::string signature = signature_of(*branch, channel);
        auto same = signatures.find(signature);
        if (same == signatures.end()) {
          signatures[signature] = next.size();
          next.push_back(std::move(branch));
          continue;
        }
        merge_counters(*next[same->second], *branch);
      }
    }
    if (next.empty()) {
      error("order search: no order of %zu packets of channel %d gives the records seen",
            run->second.size(), channel);
      for (size_t k : run->second) {
        uint64_t first = 0, end = 0;
        bool begin = false, finish = false;
        ParsedFrame parsed = parse_frame(inputs_[k].bytes, inputs_[k].fcs_bad);
        auto found = model_->lookup.find(
            LookupKey{parsed.src_ip, parsed.dst_ip, parsed.dst_port, uint8_t(inputs_[k].port)});
        int line = found == model_->lookup.end() ? -1 : int((found->second >> 16) & 3);
        beam[0]->packet_range(channel, line, parsed.payload, &first, &end, &begin, &finish);
        printf("  port %d line %d last beat @%" PRIu64 " timestamp %" PRIu64 " [%" PRIu64
               ", %" PRIu64 ")\n", inputs_[k].port, line, inputs_[k].last_cycle,
               inputs_[k].timestamp, first, end);
      }
      // the arrival order's records beside those seen, from where they part
      auto list = beam[0]->stream.find(channel);
      size_t from = list == beam[0]->stream.end() ? 0 : list->second.size();
      for (size_t k : run->second) run_frame(*beam[0], inputs_[k]);
      const std::vector<Record>& expected = beam[0]->stream[channel];
      auto seen = observed.find(channel);
      for (size_t k = from; k < std::max(expected.size(), from + 2) && k < from + 8; k++) {
        printf("  record %zu expected %s\n", k, k < expected.size() ? expected[k].str().c_str() : "none");
        printf("  record %zu observed %s\n", k,
               seen != observed.end() && k < seen->second.size() ? seen->second[k].str().c_str() : "none");
      }
      diverged.insert(channel);
      for (size_t b = 1; b < beam.size(); b++)
        for (size_t k : run->second) run_frame(*beam[b], inputs_[k]);
      continue;
    }
    if (!in_order && least.seen) record_passing(least);
    if (next.size() > 64) next.resize(64);
    beam = std::move(next);
    widest = std::max(widest, beam.size());
  }

  // of the orders left, the one whose records, counters and arrival status match the block
  std::map<std::pair<int, int>, uint64_t> counters;
  std::map<int, std::array<uint32_t, 3>> arrivals;
  for (auto& [index, words] : scenario_.channels) {
    for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++) {
      uint32_t addr = 0x40000 + 0x40 * index + 8 * k;
      uint64_t low = csr_read(addr);
      counters[{index, k}] = low | uint64_t(csr_read(addr + 4)) << 32;
    }
    uint32_t base = 0x20000 + 0x20 * index;
    csr_read(base);
    arrivals[index] = {csr_read(base + 16), csr_read(base + 20), csr_read(base + 24)};
  }
  size_t best = 0, best_score = ~size_t(0);
  for (size_t b = 0; b < beam.size(); b++) {
    Model& model = *beam[b];
    size_t score = 0;
    for (auto& [index, words] : scenario_.channels) {
      if (!exact(model, index)) continue;
      auto list = model.stream.find(index);
      auto seen = observed.find(index);
      size_t want = list == model.stream.end() ? 0 : list->second.size();
      size_t have = seen == observed.end() ? 0 : seen->second.size();
      if (want != have || !consistent(model, index, 0)) score += 100;
      std::array<uint64_t, NUM_CHANNEL_COUNTERS> read;
      for (int k = 0; k < NUM_CHANNEL_COUNTERS; k++) read[k] = counters[{index, k}];
      score += !counters_allowed(model, index, read.data());
      const ChannelState& st = model.state[index];
      const auto& status = arrivals[index];
      score += (st.skew_valid && status[0] != uint32_t(st.skew_ns)) +
               (st.a_seen && status[1] != uint32_t(st.last_a_ns)) +
               (st.b_seen && status[2] != uint32_t(st.last_b_ns));
    }
    if (score < best_score) {
      best = b;
      best_score = score;
    }
  }
  printf("measure order search: %" PRIu64 " runs of one channel on two ports, %" PRIu64
         " orders replayed, at most %zu kept, %zu at the end, %zu differences in the closest\n",
         runs, tried, widest, beam.size(), best_score);
  if (!movable_.empty())
    printf("measure command places: %zu reset-state commands under traffic, %" PRIu64
           " places replayed\n", movable_.size(), places);
  printf("measure timer order: %" PRIu64 " packets met a gap within its expiry span\n", timers);
  std::unique_ptr<Model> chosen = std::move(beam[best]);
  chosen->hold_expiry = nullptr;
  chosen->timers_searched = false;
  chosen->copies = model_->copies;
  chosen->sources = model_->sources;
  chosen->keep_sources = true;
  model_ = std::move(chosen);
  cover_["order_search"] += runs;
}

// port order

void Bench::frame_due(int port, uint64_t last_cycle, uint64_t timestamp, int outcome) {
  if (outcome >= CNT_FCS && outcome <= CNT_INIT_DISCARD) return;
  uint64_t due = std::max(last_cycle + 15, port_due_[port] + 16);
  port_due_[port] = due;
  port_frames_[{port, timestamp}] = {last_cycle, due};
  due_cycles_[{port, last_cycle}] = due;
}

// A packet taken after one of another port whose last beat came later is taken no earlier than
// 7 cycles after that beat, so its lateness is that cycle less its own due cycle.
Bench::Passing Bench::order_lateness(const std::vector<size_t>& order) const {
  Passing worst;
  for (size_t j = 1; j < order.size(); j++) {
    const ModelInput& passed = inputs_[order[j]];
    auto due = due_cycles_.find({passed.port, passed.last_cycle});
    if (due == due_cycles_.end()) continue;
    for (size_t i = 0; i < j; i++) {
      const ModelInput& ahead = inputs_[order[i]];
      if (ahead.last_cycle <= passed.last_cycle) continue;
      int64_t lateness = int64_t(ahead.last_cycle + 7) - int64_t(due->second);
      if (!worst.seen || lateness > worst.lateness)
        worst = {true, lateness, passed.port, ahead.port, passed.last_cycle, due->second,
                 ahead.last_cycle};
    }
  }
  return worst;
}

void Bench::record_passing(const Passing& passing) {
  passings_.insert({passing.port, passing.last_cycle, passing.by_port, passing.by_last_cycle});
  if (!worst_passing_.seen || passing.lateness > worst_passing_.lateness) worst_passing_ = passing;
}

void Bench::report_port_order() {
  if (!worst_passing_.seen) {
    printf("measure port order: no packet seen passed by a later one of another port\n");
    return;
  }
  const Passing& p = worst_passing_;
  printf("measure port order: %zu passings seen, largest lateness %" PRId64
         " cycles, port %d @%" PRIu64 " due @%" PRIu64 " passed by port %d @%" PRIu64 " (%" PRIu64
         " cycles later, %" PRIu64 " allowed)\n",
         passings_.size(), p.lateness, p.port, p.last_cycle, p.due_cycle, p.by_port, p.by_last_cycle,
         p.by_last_cycle - p.last_cycle, p.due_cycle - 7 - p.last_cycle);
}

void Bench::share_check() {
  std::string text = scenario_.param("share_check", "");
  if (text.empty()) return;
  uint32_t shares = uint32_t(strtoul(text.c_str(), nullptr, 0));
  uint64_t total = 0;
  for (uint64_t beats : class_beats_) total += beats;
  printf("measure class beats while every port is backlogged: %" PRIu64 " %" PRIu64 " %" PRIu64
         " %" PRIu64 "\n", class_beats_[0], class_beats_[1], class_beats_[2], class_beats_[3]);
  if (total < 512) {
    error("only %" PRIu64 " beats while every port is backlogged, share not measured", total);
    return;
  }
  // loose bound, half the programmed minimum capped at an equal split, because a nearly full
  // class queue stops the port arbiter for every class and so evens out the intake
  for (int c = 0; c < 4; c++) {
    uint32_t share = std::min((shares >> (8 * c)) & 0xFF, 64u);
    if (class_beats_[c] * 512 < total * share)
      error("class %d took %" PRIu64 " of %" PRIu64 " beats with a minimum share of %u/256", c,
            class_beats_[c], total, share);
  }
}

// recovery side

void Bench::send_frame(int port, uint64_t cycle, std::vector<uint8_t> bytes) {
  MacFrame frame{cycle - traffic_start_, -1 - reply_frames_++, std::move(bytes), false};
  auto& queue = mac_[port].queue;
  auto at = std::upper_bound(queue.begin(), queue.end(), frame.cycle,
                             [](uint64_t c, const MacFrame& f) { return c < f.cycle; });
  queue.insert(at, std::move(frame));
}

void Bench::program_sessions() {
  for (auto& [index, fields] : scenario_.sessions) {
    auto value = [&](const char* name, long fallback = 0) {
      auto it = fields.find(name);
      return it == fields.end() ? fallback : strtol(it->second.c_str(), nullptr, 0);
    };
    std::vector<uint8_t> bytes;
    std::string hex = fields["template"];
    for (size_t i = 0; i + 1 < hex.size(); i += 2)
      bytes.push_back(uint8_t(strtoul(hex.substr(i, 2).c_str(), nullptr, 16)));
    long id_offset = value("session_id_offset", -1);
    uint32_t words[6] = {
        1u | uint32_t(value("snapshot_request") & 1) << 1 | uint32_t(id_offset >= 0) << 2 |
            uint32_t(std::min<size_t>(bytes.size(), 64)) << 8 | uint32_t(value("port") & 7) << 16 |
            uint32_t(value("ip_offset", 14) & 0x3F) << 24,
        uint32_t(value("start_offset") & 0x3F) | uint32_t(value("start_width") == 8) << 8 |
            uint32_t(value("start_big_endian") & 1) << 9 | uint32_t(value("count_offset") & 0x3F) << 16 |
            uint32_t(value("count_width") == 4) << 24 | uint32_t(value("count_big_endian") & 1) << 25,
        uint32_t(id_offset & 0x3F) | uint32_t(value("session_id_len") & 0x1F) << 8,
        uint32_t(value("max_count")),
        uint32_t(value("retry_limit") & 0xFF) | uint32_t(value("backoff_us") & 0xFFFFFF) << 8,
        uint32_t(value("refill_us") & 0xFFFF) | uint32_t(value("bucket") & 0xFF) << 16};
    for (size_t i = 0; i < bytes.size() && i < 64; i += 4) {
      uint32_t word = 0;
      for (size_t b = 0; b < 4 && i + b < bytes.size(); b++) word |= uint32_t(bytes[i + b]) << (8 * b);
      csr_write(0x4000 + 0x40 * index + uint32_t(i), word);
    }
    for (int w = 5; w >= 0; w--) csr_write(0x3000 + 0x20 * index + 4 * w, words[w]);
  }
}

void Bench::load_stores() {
  for (auto& [index, path] : scenario_.replies) {
    for (auto& frame : read_pcap(path)) reply_store_[index].push_back(std::move(frame.bytes));
    if (reply_store_[index].size() != scenario_.reply_frames[index].size())
      throw Failure{"reply file of session " + std::to_string(index) + " and its replyframe lines differ"};
  }
  for (auto& check : scenario_.checks)
    if (check.size() >= 3 && check[0] == "held_frozen")
      held_samples_.push_back({strtoull(check[2].c_str(), nullptr, 0), std::stoi(check[1])});
}

void Bench::on_request(const std::vector<uint8_t>& frame, unsigned dest) {
  requests_++;
  cover_["request"]++;
  uint64_t ns = ptp_time(cycle_) - PTP_BASE_NS;
  if (!req_pcap_) {
    req_pcap_ = fopen(req_pcap_path_.c_str(), "wb");
    if (!req_pcap_) throw Failure{"cannot write " + req_pcap_path_};
    uint32_t header[6] = {0xA1B23C4D, 0x00040002, 0, 0, 65535, 1};
    fwrite(header, 4, 6, req_pcap_);
  }
  uint32_t record[4] = {uint32_t(ns / 1000000000), uint32_t(ns % 1000000000), uint32_t(frame.size()),
                        uint32_t(frame.size())};
  fwrite(record, 4, 4, req_pcap_);
  fwrite(frame.data(), 1, frame.size(), req_pcap_);
  fflush(req_pcap_);

  // headers and the checksums that the block fills in
  ParsedFrame parsed = parse_frame(frame, false);
  if (parsed.cause >= 0) {
    error("request frame %" PRIu64 " of %zu bytes fails the %s check", requests_, frame.size(),
          port_counter_name(parsed.cause));
    return;
  }
  size_t ip = 14;
  while ((frame[ip - 2] << 8 | frame[ip - 1]) != 0x0800) ip += 4;
  size_t udp = ip + (frame[ip] & 0xF) * 4;
  if ((frame[udp + 6] | frame[udp + 7]) == 0) error("request frame %" PRIu64 " has no UDP checksum", requests_);
  uint16_t source_port = uint16_t(frame[udp] << 8 | frame[udp + 1]);

  // the channel is named by its reply port
  int channel = -1;
  for (int c = 0; c < NUM_CHANNELS && channel < 0; c++) {
    const auto& words = model_->channel_words[c];
    if ((words[2] >> 16) == source_port && ((words[0] >> 3) & 3) != RECOVERY_MARK_LOST) channel = c;
  }
  if (channel < 0) {
    error("request frame %" PRIu64 " from UDP port %u names no channel in recovery", requests_,
          source_port);
    return;
  }
  ChannelConfig config = ChannelConfig::decode(model_->channel_words[channel]);
  int session = int(config.recovery_session);
  auto& fields = scenario_.sessions[session];
  auto value = [&](const char* name, long fallback) {
    auto it = fields.find(name);
    return it == fields.end() ? fallback : strtol(it->second.c_str(), nullptr, 0);
  };
  if (value("port", -1) >= 0 && dest != unsigned(value("port", 0)))
    error("request of channel %d leaves on tdest %u, session %d names port %ld", channel, dest,
          session, value("port", 0));

  // the template with the request fields written over it, later fields winning
  std::vector<uint8_t> bytes;
  const std::string& hex = fields["template"];
  for (size_t i = 0; i + 1 < hex.size(); i += 2)
    bytes.push_back(uint8_t(strtoul(hex.substr(i, 2).c_str(), nullptr, 16)));
  size_t length = std::min<size_t>(std::max<size_t>(bytes.size(), 1), 64);
  bytes.resize(64);
  size_t ip_offset = size_t(value("ip_offset", 14));
  long id_offset = value("session_id_offset", -1);
  long id_len = value("session_id_len", 0);
  enum { TEMPLATE, SESSION_ID, FILLED };
  std::vector<int> writer(64, TEMPLATE);
  auto mark = [&](long offset, long width, int kind) {
    for (long i = offset; i < offset + width && i < 64; i++) writer[i] = kind;
  };
  if (id_offset >= 0) mark(id_offset, id_len, SESSION_ID);
  mark(value("start_offset", 0), value("start_width", 8), FILLED);
  mark(value("count_offset", 0), value("count_width", 2), FILLED);
  size_t udp_offset = ip_offset + (bytes[ip_offset] & 0xF) * 4;
  for (size_t at : {ip_offset + 2, ip_offset + 10, udp_offset, udp_offset + 4, udp_offset + 6})
    mark(long(at), 2, FILLED);
  if (frame.size() != length) {
    error("request of channel %d is %zu bytes, the template length is %zu", channel, frame.size(),
          length);
    return;
  }
  if (ip != ip_offset)
    error("request of channel %d has its IPv4 header at %zu, ip_offset is %zu", channel, ip,
          ip_offset);
  for (size_t i = 0; i < length; i++)
    if (writer[i] == TEMPLATE && frame[i] != bytes[i]) {
      error("request of channel %d byte %zu is 0x%02x, the template has 0x%02x", channel, i,
            frame[i], bytes[i]);
      break;
    }
  unsigned total_length = frame[ip + 2] << 8 | frame[ip + 3];
  unsigned udp_length = frame[udp + 4] << 8 | frame[udp + 5];
  if (total_length != length - ip_offset || udp_length != length - udp_offset)
    error("request of channel %d has IPv4 length %u and UDP length %u in a %zu-byte frame",
          channel, total_length, udp_length, length);
  if (source_port != (model_->channel_words[channel][2] >> 16))
    error("request of channel %d leaves from UDP port %u", channel, source_port);

  // session ID, the current or the one just replaced
  std::vector<uint8_t> id = model_->state[channel].current_id;
  if (id_offset >= 0) {
    std::vector<uint8_t> carried = id;
    for (size_t i = 0; i < carried.size() && id_offset + i < 64; i++)
      if (writer[id_offset + i] == SESSION_ID && long(i) < id_len)
        carried[i] = frame[id_offset + i];
    if (carried != id && carried != model_->state[channel].previous_id)
      error("request of channel %d carries session ID %s, the channel has %s", channel,
            session_hex(carried).c_str(), session_hex(id).c_str());
    id = carried;
  }

  auto field = [&](long offset, long width, bool big_endian) {
    uint64_t result = 0;
    for (long i = 0; i < width && size_t(offset + i) < frame.size(); i++) {
      uint64_t byte = frame[offset + i];
      result = big_endian ? (result << 8) | byte : result | byte << (8 * i);
    }
    return result;
  };
  uint64_t start = field(value("start_offset", 0), value("start_width", 8),
                         value("start_big_endian", 1));
  if (value("start_width", 8) == 4) start = widen32(uint32_t(start), model_->state[channel].frontier);
  uint64_t count = field(value("count_offset", 0), value("count_width", 2),
                         value("count_big_endian", 1));
  request_log_.push_back({cycle_, session, channel, start, count});
  printf("request @%" PRIu64 ": session %d channel %d [%" PRIu64 ", %" PRIu64 ")\n",
         cycle_ - traffic_start_, session, channel, start, start + count);
  long max_count = value("max_count", 0);
  if (count == 0 || (max_count && count > uint64_t(max_count)))
    error("request of channel %d for %" PRIu64 " sequences, the maximum is %ld", channel, count,
          max_count);
  // a timing-dependent channel may have refused packets that the model held, and their ranges
  // joined a gap, so only the span from the first missing sequence to H is known
  bool known = model_->was_missing(channel, start, start + count);
  auto history = model_->missing_history.find(channel);
  if (!known && !exact(*model_, channel) && history != model_->missing_history.end() &&
      !history->second.empty())
    known = start >= history->second.front().first &&
            start + count <= model_->state[channel].high_mark;
  if (!known)
    error("request of channel %d for [%" PRIu64 ", %" PRIu64 ") outside every missing range",
          channel, start, start + count);

  // the session ID of the replies is the one the request carries, else the channel's own
  for (auto& reply : serve(scenario_, server_, reply_store_, session, channel, session_hex(id), start,
                           count, cycle_, rng_, cover_))
    send_frame(reply.port, reply.cycle, *reply.bytes);
}

// outcomes that the scenario expects from what it sent
void Bench::run_checks() {
  Model& model = *model_;
  auto records_of = [&](int channel) {
    std::vector<Record> list = observed_[epoch_].stream[channel];
    if (list.empty())
      for (auto& [ring, channels] : observed_[epoch_].ring)
        if (channels.count(channel)) list = channels[channel];
    return list;
  };

  // message bytes against the generator's source, by session
  for (auto& [channel, list] : observed_[epoch_].stream) {
    int session_index = -1;
    for (auto& r : list) {
      if (r.type == REC_SESSION_START) session_index++;
      if (r.type != REC_MESSAGE || (r.flags & FLAG_SNAPSHOT) || scenario_.sources.empty()) continue;
      auto& ids = model.session_ids[channel];
      if (session_index < 0 || session_index >= int(ids.size())) continue;
      // the source names a session by its bytes before padding with spaces or zeros
      auto source = scenario_.sources.find({channel, session_hex(ids[session_index]), r.seq});
      if (source == scenario_.sources.end()) {
        error("stream channel %d: %s was not sent by the source", channel, r.str().c_str());
        break;
      }
      if (source->second != r.message) {
        error("stream channel %d: %s differs from the source message", channel, r.str().c_str());
        break;
      }
    }
  }

  for (auto& check : scenario_.checks) {
    auto arg = [&](size_t i) { return strtoull(check.at(i).c_str(), nullptr, 0); };
    const std::string& kind = check.at(0);
    std::string text;
    for (auto& word : check) text += " " + word;
    if (kind == "lost" || kind == "lost_range") {
      uint64_t lost = 0;
      for (auto& r : records_of(int(arg(1))))
        if (r.type == REC_LOST) lost += r.count;
      uint64_t low = arg(2), high = kind == "lost" ? arg(2) : arg(3);
      if (lost < low || lost > high) error("check%s: %" PRIu64 " sequences lost", text.c_str(), lost);
    } else if (kind == "marker") {
      bool found = false;
      for (auto& r : records_of(int(arg(1))))
        if (r.type == REC_LOST && r.seq == arg(2) && r.count == arg(3) && r.flags == arg(4) &&
            (!(r.flags & FLAG_RING_OVERFLOW) || (r.line_port == 0 && r.timestamp == 0)))
          found = true;
      if (!found) error("check%s: no such lost range", text.c_str());
    } else if (kind == "session_start") {
      bool found = false;
      for (auto& r : records_of(int(arg(1))))
        if (r.type == REC_SESSION_START && r.seq == arg(2) && r.flags == arg(3) && r.count == 0 &&
            (!(r.flags & FLAG_RING_OVERFLOW) || (r.line_port == 0 && r.timestamp == 0)))
          found = true;
      if (!found) error("check%s: no such session start", text.c_str());
    } else if (kind == "session_starts") {
      uint64_t starts = 0;
      for (auto& r : records_of(int(arg(1))))
        if (r.type == REC_SESSION_START) starts++;
      if (starts != arg(2)) error("check%s: %" PRIu64 " session starts", text.c_str(), starts);
    } else if (kind == "marker_flag" || kind == "no_marker_flag") {
      uint64_t flags = arg(2), matching = 0, any = 0;
      for (auto& r : records_of(int(arg(1)))) {
        if (r.type != REC_LOST) continue;
        if ((r.flags & flags) == flags) matching++;
        if (r.flags & flags) any++;
      }
      if (kind == "marker_flag" && matching < arg(3))
        error("check%s: %" PRIu64 " lost ranges carry the flags", text.c_str(), matching);
      if (kind == "no_marker_flag" && any)
        error("check%s: %" PRIu64 " lost ranges carry them", text.c_str(), any);
    } else if (kind == "recovered" || kind == "snapshot") {
      uint8_t flag = kind == "recovered" ? FLAG_RECOVERED : FLAG_SNAPSHOT;
      uint64_t messages = 0;
      for (auto& r : records_of(int(arg(1))))
        if (r.type == REC_MESSAGE && (r.flags & flag)) messages++;
      uint64_t most = check.size() > 3 ? arg(3) : ~0ull;
      if (messages < arg(2) || messages > most)
        error("check%s: %" PRIu64 " messages", text.c_str(), messages);
    } else if (kind == "counter") {
      uint32_t addr = 0x40000 + 0x40 * uint32_t(arg(1)) + 8 * uint32_t(arg(2));
      uint64_t value = csr_read(addr);
      value |= uint64_t(csr_read(addr + 4)) << 32;
      if (value < arg(3) || value > arg(4)) error("check%s: counter reads %" PRIu64, text.c_str(), value);
    } else if (kind == "port_counter") {
      uint32_t value = csr_read(0x1000 + 0x40 * uint32_t(arg(1)) + 4 * uint32_t(arg(2)));
      if (value < arg(3) || value > arg(4)) error("check%s: counter reads %u", text.c_str(), value);
    } else if (kind == "held_frozen") {
      int port = int(arg(1));
      uint32_t value = csr_read(0x1000 + 0x40 * port + 4 * CNT_HELD);
      if (!held_at_.count(port))
        error("check%s: HELD was never sampled", text.c_str());
      else if (value != held_at_[port])
        error("check%s: HELD went from %u to %u", text.c_str(), held_at_[port], value);
    } else if (kind == "requests" || kind == "request_count_max" || kind == "request_rate") {
      int session = int(arg(1));
      std::vector<Request> list;
      for (auto& r : request_log_)
        if (r.session == session) list.push_back(r);
      if (kind == "requests" && (list.size() < arg(2) || list.size() > arg(3)))
        error("check%s: %zu requests", text.c_str(), list.size());
      for (auto& r : list)
        if (kind == "request_count_max" && r.count > arg(2))
          error("check%s: a request for %" PRIu64, text.c_str(), r.count);
      if (kind == "request_rate")
        for (size_t i = 0; i < list.size(); i++)
          for (size_t j = i; j < list.size(); j++) {
            uint64_t window_ns = (list[j].cycle - list[i].cycle) * 1000 / 384;
            if (j - i + 1 > arg(2) + window_ns / arg(3)) {
              error("check%s: %zu requests in %" PRIu64 " ns", text.c_str(), j - i + 1, window_ns);
              i = j = list.size();
            }
          }
    } else if (kind == "retries" || kind == "backoff") {
      std::vector<uint64_t> cycles;
      for (auto& r : request_log_)
        if (r.channel == int(arg(1)) && r.start == arg(2)) cycles.push_back(r.cycle);
      if (kind == "retries" && cycles.size() != arg(3))
        error("check%s: %zu requests start there", text.c_str(), cycles.size());
      if (kind == "backoff") {
        if (cycles.size() < 2) error("check%s: %zu requests, no backoff seen", text.c_str(), cycles.size());

        // every timer may fire from 1 us early to 8 us late, counted from the gap's opening
        const Model::Opened* gap = nullptr;
        for (auto& o : model_->opened)
          if (o.channel == int(arg(1)) && o.start == arg(2)) {
            gap = &o;
            break;
          }
        if (!gap) {
          error("check%s: the model opened no gap there", text.c_str());
          continue;
        }
        ChannelConfig config = ChannelConfig::decode(model_->channel_words[arg(1)]);
        uint64_t due_us = config.line_wait_us;
        for (size_t i = 0; i < cycles.size(); i++) {
          if (i) due_us += (arg(3) << (i - 1));
          uint64_t due_ns = gap->opened_ns + due_us * 1000;
          uint64_t sent_ns = ptp_time(cycles[i]);
          if (sent_ns + 1000 < due_ns || sent_ns > due_ns + 8000 + 1000)
            error("check%s: request %zu sent %" PRId64 " ns from its due time", text.c_str(), i,
                  int64_t(sent_ns - due_ns));
        }
      }
    } else if (kind == "marker_time" || kind == "request_time") {
      // a timer fires from 1 us early to 8 us late after the gap opened, and then waits for its
      // pipeline slot and the output (param timer_slot_ns). The part of a split gap is timed
      // from its parent, whose first sequence is the optional fifth word, and its marker is the
      // first lost range that covers its first sequence.
      int channel = int(arg(1));
      uint64_t opened_at = check.size() > 4 ? arg(4) : arg(2);
      const Model::Opened* gap = nullptr;
      for (auto& o : model_->opened)
        if (o.channel == channel && o.start == opened_at) gap = &o;
      if (!gap) {
        error("check%s: the model opened no gap there", text.c_str());
        continue;
      }
      bool seen = false;
      uint64_t at = 0;
      if (kind == "marker_time") {
        for (auto& [record, cycle] : lost_left_[channel])
          if (record.seq <= arg(2) && arg(2) < record.end()) {
            at = cycle;
            seen = true;
            break;
          }
      } else {
        for (auto& r : request_log_)
          if (r.channel == channel && r.start == arg(2)) {
            at = r.cycle;
            seen = true;
            break;
          }
      }
      if (!seen) {
        error("check%s: nothing left for the gap", text.c_str());
        continue;
      }
      uint64_t due_ns = gap->opened_ns + arg(3) * 1000;
      int64_t offset = int64_t(ptp_time(at)) - int64_t(due_ns);
      int64_t late = 8000 + scenario_.param_int("timer_slot_ns", 1000);
      printf("measure%s: %" PRId64 " ns from the nominal time\n", text.c_str(), offset);
      if (offset < -1000 || offset > late)
        error("check%s: left %" PRId64 " ns from its due time", text.c_str(), offset);
    } else if (kind == "no_request") {
      for (auto& r : request_log_)
        if (r.channel == int(arg(1)) && r.start < arg(3) && r.start + r.count > arg(2))
          error("check%s: request for [%" PRIu64 ", %" PRIu64 ")", text.c_str(), r.start,
                r.start + r.count);
    } else if (kind == "request") {
      bool seen = false;
      for (auto& r : request_log_) {
        if (r.channel != int(arg(1)) || r.start != arg(2) || r.count != arg(3)) continue;
        uint64_t at = r.cycle - traffic_start_;
        printf("measure%s: sent at traffic cycle %" PRIu64 "\n", text.c_str(), at);
        if (at >= arg(4) && at <= arg(5)) seen = true;
      }
      if (!seen)
        error("check%s: no such request between traffic cycles %" PRIu64 " and %" PRIu64,
              text.c_str(), arg(4), arg(5));
    } else if (kind == "requests_cover") {
      requests_cover(int(arg(1)), text);
    } else if (kind == "latency_every") {
      // the message of every STEP-th sequence from FIRST leaves within LIMIT cycles of the last
      // ingress beat of its packet
      int channel = int(arg(1));
      uint64_t first = arg(2), step = arg(3), limit = arg(4);
      std::map<std::pair<int, uint64_t>, uint64_t> ingress;
      for (auto& [port, list] : ingress_cycles_)
        for (auto& [last, stamp] : list) ingress[{port, stamp}] = last;
      auto& records = observed_[epoch_].stream[channel];
      auto& cycles = observed_[epoch_].stream_cycle[channel];
      uint64_t count = 0, worst = 0, late = 0;
      for (size_t i = 0; i < records.size() && i < cycles.size(); i++) {
        const Record& r = records[i];
        if (r.type != REC_MESSAGE || r.seq < first || (r.seq - first) % step) continue;
        auto it = ingress.find({r.line_port >> 2, r.timestamp});
        if (it == ingress.end()) continue;
        uint64_t latency = cycles[i] - it->second;
        worst = std::max(worst, latency);
        if (latency > limit) late++;
        count++;
      }
      printf("measure%s: %" PRIu64 " messages, at most %" PRIu64 " cycles, %" PRIu64
             " over the limit\n", text.c_str(), count, worst, late);
      if (!count) error("check%s: no message", text.c_str());
      if (late) error("check%s: %" PRIu64 " messages later than the limit, the latest after %" PRIu64
                      " cycles", text.c_str(), late, worst);
    } else if (kind == "requests_valid") {
      if (!requests_) {
        error("check%s: no request frame was sent", text.c_str());
        continue;
      }
      std::string command = "python3 dv/scripts/check_requests.py " + req_pcap_path_ +
                            " --frames " + std::to_string(requests_) + " > " + req_pcap_path_ +
                            ".check 2>&1";
      if (req_pcap_) fflush(req_pcap_);
      if (system(command.c_str()) != 0)
        error("check%s: dv/scripts/check_requests.py failed on %s, see %s.check", text.c_str(),
              req_pcap_path_.c_str(), req_pcap_path_.c_str());
    } else {
      error("unknown check %s", kind.c_str());
    }
  }
}

// every gap has left the block, filled or as a lost range, by its bound and some slack
void Bench::bound_check(bool final) {
  if (!model_ || !model_->gap_records()) return;
  uint64_t slack = uint64_t(scenario_.param_int("bound_slack_us", 20)) * 1000;
  uint64_t now = ptp_time(cycle_);
  auto& opened = model_->opened;
  for (; bound_checked_ < opened.size(); bound_checked_++) {
    const Model::Opened& gap = opened[bound_checked_];
    if (gap.bound_ns <= gap.opened_ns) continue;
    if (!final && gap.bound_ns + slack > now) break;
    if (!(model_->channel_words[gap.channel][0] & (1u << 10))) continue;
    uint64_t next = 0;
    for (auto& record : observed_[epoch_].stream[gap.channel]) {
      if (record.type == REC_SESSION_START || (record.flags & FLAG_SNAPSHOT)) continue;
      next = std::max(next, record.end());
    }
    if (next < gap.end && gap.bound_ns + slack <= now)
      error("gap [%" PRIu64 ", %" PRIu64 ") of channel %d still open %" PRIu64
            " us after its bound", gap.start, gap.end, gap.channel,
            (now - gap.bound_ns) / 1000);
  }
}

void Bench::pool_check() {
  if (!pool_poll_ || cycle_ - last_pool_poll_ < pool_interval_) return;
  last_pool_poll_ = cycle_;
  // the fewest free records since the last read, so a dip between polls is seen
  uint32_t available = (csr_read(0x28) >> 16) & 0x1FF;
  pool_low_ = std::min(pool_low_, available);
  if (available < uint32_t(scenario_.param_int("pool_floor", 0)))
    error("gap pool down to %u records", available);
}

// latency and rate after every block was gated
void Bench::resume_check() {
  if (!resume_at_) return;
  if (!resume_first_) {
    error("no MAC beat after the resume point at traffic cycle %" PRIu64, resume_at_);
    return;
  }
  std::map<std::pair<int, uint64_t>, uint64_t> ingress;
  for (auto& [port, list] : ingress_cycles_)
    for (auto& [last, stamp] : list) ingress[{port, stamp}] = last;
  std::vector<std::pair<uint64_t, uint64_t>> samples;
  for (auto& [port, stamp, out] : out_starts_) {
    auto it = ingress.find({port, stamp});
    if (it != ingress.end()) samples.push_back({it->second, out - it->second});
  }
  std::sort(samples.begin(), samples.end());
  uint64_t before = 0, after = 0, baseline = 0, low = ~0ull, high = 0, settle = 0;
  uint64_t warm = samples.empty() ? 0 : samples.front().first + 500;
  for (auto& [last, latency] : samples)
    if (last < resume_first_ && last >= warm) {
      baseline = std::max(baseline, latency);
      before++;
    }
  for (auto& [last, latency] : samples) {
    if (last < resume_first_) continue;
    after++;
    low = std::min(low, latency);
    high = std::max(high, latency);
    if (latency > baseline) settle = last - resume_first_ + 1;
  }
  if (before < 100 || after < 100) {
    error("resume measured on %" PRIu64 " frames before and %" PRIu64 " after, too few", before,
          after);
    return;
  }
  // rate after the resume
  long limit = scenario_.param_int("resume_limit", 64);
  uint64_t window_in = resume_first_ + uint64_t(limit), window_out = window_in + baseline;
  uint64_t frames_in = 0, records_out = 0;
  for (auto& [last, latency] : samples)
    if (last >= window_in && last < window_in + 4096) frames_in++;
  for (auto& [port, stamp, out] : out_starts_)
    if (out >= window_out && out < window_out + 4096) records_out++;
  printf("measure resume rate: %" PRIu64 " frames in and %" PRIu64
         " records out in 4,096 cycles from %ld cycles after the first resumed beat\n",
         frames_in, records_out, limit);
  if (records_out + 16 < frames_in)
    error("%" PRIu64 " records out against %" PRIu64 " frames in after the resume", records_out,
          frames_in);
  printf("measure resume: latency at most %" PRIu64 " cycles at line rate before gating, %" PRIu64
         " to %" PRIu64 " after, steady from %" PRIu64
         " cycles after the first resumed beat (limit %ld)\n",
         baseline, low, high, settle, limit);
  if (long(settle) > limit)
    error("a frame ending %" PRIu64 " cycles after the first resumed beat waited longer than at "
          "line rate before gating", settle);
}

// latency of every frame with gating off and then on
void Bench::gating_latency_check() {
  if (!gating_from_) return;
  std::map<std::pair<int, uint64_t>, uint64_t> ingress;
  for (auto& [port, list] : ingress_cycles_)
    for (auto& [last, stamp] : list) ingress[{port, stamp}] = last;
  uint64_t count[2] = {}, low[2] = {~0ull, ~0ull}, high[2] = {};
  for (auto& [port, stamp, out] : out_starts_) {
    auto it = ingress.find({port, stamp});
    if (it == ingress.end()) continue;
    int gated = it->second >= traffic_start_ + gating_from_;
    count[gated]++;
    low[gated] = std::min(low[gated], out - it->second);
    high[gated] = std::max(high[gated], out - it->second);
  }
  if (count[0] < 100 || count[1] < 100) {
    error("latency measured on %" PRIu64 " frames before gating and %" PRIu64 " with it, too few",
          count[0], count[1]);
    return;
  }
  long limit = scenario_.param_int("latency_limit", 40);
  printf("measure gating latency: %" PRIu64 " to %" PRIu64 " cycles with gating off, %" PRIu64
         " to %" PRIu64 " with gating on (limit %ld)\n",
         low[0], high[0], low[1], high[1], limit);
  if (high[1] > high[0] || long(high[1]) > limit)
    error("a frame took %" PRIu64 " cycles with gating on, at most %" PRIu64 " with it off",
          high[1], high[0]);
}

bool Bench::exact(const Model& model, int channel) const {
  return !model.inexact.count(channel) && !scenario_.param_int("invariants_only", 0);
}

// what holds whatever the timing: bytes, origin and flags of each record
void Bench::check_invariants(const std::string& where, const Model& model,
                             const std::vector<Record>& records) {
  int session_index = 0;
  bool started = false;
  bool replaced = false;
  for (auto& r : records) {
    if ((r.flags & FLAG_RING_OVERFLOW) && (r.line_port || r.timestamp))
      error("%s: owed record with line, port or timestamp: %s", where.c_str(), r.str().c_str());
    if (r.type == REC_SESSION_START) {
      session_index += started;
      started = true;
      // the sessions whose starts a full ring replaced are not in the ring
      replaced = r.flags & FLAG_RING_OVERFLOW;
      if ((r.flags & ~FLAG_RING_OVERFLOW) || r.count)
        error("%s: session start with flags 0x%02x: %s", where.c_str(), r.flags, r.str().c_str());
      continue;
    }
    if (r.type == REC_LOST) {
      if (r.flags & ~(LOST_FLAGS | FLAG_RING_OVERFLOW))
        error("%s: lost range with flags 0x%02x: %s", where.c_str(), r.flags, r.str().c_str());
      if ((r.flags & FLAG_RING_OVERFLOW) && r.flags != FLAG_RING_OVERFLOW)
        error("%s: owed range with flags 0x%02x: %s", where.c_str(), r.flags, r.str().c_str());
      continue;
    }
    if (r.type != REC_MESSAGE) continue;
    int line = r.line_port & 3;
    if (r.flags & FLAG_SNAPSHOT) {
      if (line != LINE_SNAPSHOT || r.flags != FLAG_SNAPSHOT)
        error("%s: snapshot message from line %d with flags 0x%02x", where.c_str(), line, r.flags);
      continue;
    }
    uint8_t want_flags = line == LINE_RETRANS ? FLAG_RECOVERED : 0;
    if (r.flags != want_flags) {
      error("%s: %s should carry flags 0x%02x", where.c_str(), r.str().c_str(), want_flags);
      return;
    }
    auto source = model.sources.find({r.channel, session_index, r.seq});
    auto ids = model.session_ids.find(r.channel);
    int sessions = ids == model.session_ids.end() ? 0 : int(ids->second.size());
    while (replaced && source == model.sources.end() && session_index + 1 < sessions)
      source = model.sources.find({r.channel, ++session_index, r.seq});
    replaced = false;
    if (source == model.sources.end()) {
      error("%s: %s was never sent", where.c_str(), r.str().c_str());
      return;
    }
    if (source->second != r.message) {
      error("%s: %s differs from the message sent with that sequence", where.c_str(),
            r.str().c_str());
      return;
    }
    bool carried = false;
    auto copies = model.copies.find({r.channel, r.seq});
    if (copies != model.copies.end())
      for (auto& [line_port, stamp] : copies->second)
        if (line_port == r.line_port && stamp == r.timestamp) carried = true;
    if (!carried) {
      error("%s: %s names no copy that reached the block", where.c_str(), r.str().c_str());
      return;
    }
  }
}

void Bench::csr_checks() {
  unsigned resp;
  csr_expect(0x00, 0x44464831, ~0u, "ID");
  csr_expect(0x04, 0x00010000, ~0u, "VERSION");
  csr_expect(0x0C, 0, ~0u, "CONTROL");
  csr_expect(0x1C, 0x08080808, ~0u, "CLASS_SHARE reset");
  csr_expect(0x20, 7936, ~0u, "WATERMARK reset");
  csr_expect(0x10, 1, 1, "STATUS init");
  uint32_t capability = csr_read(0x08);

  // power manager, gating off since reset
  csr_expect(0x80, 0, ~0u, "PMU_CONTROL reset");
  csr_expect(0x84, 0, ~0u, "PMU_STATUS with gating off");
  if (capability & (1u << 11)) {
    note("capability", "power manager present");
    csr_expect(0x88, 256, ~0u, "PMU_IDLE reset");
    if (csr_write(0x88, 0xFFFF0013) != 0) error("PMU_IDLE write not OKAY");
    csr_expect(0x88, 0x0013, ~0u, "PMU_IDLE");
    csr_write(0x88, 256);
    if (csr_write(0x80, 0xFFFFFFFC) != 0) error("PMU_CONTROL write not OKAY");
    csr_expect(0x80, 0, ~0u, "PMU_CONTROL reserved bits");
    if (csr_write(0x84, 0) != 2) error("write to PMU_STATUS did not answer SLVERR");
  }

  // gap records, none used yet
  uint32_t pool = capability & 0x1FF;
  if (pool) {
    csr_expect(0x28, pool | pool << 16, ~0u, "GAP_STATUS reset");
    csr_expect(0x28, pool | pool << 16, ~0u, "GAP_STATUS after a read");
    if (csr_write(0x28, 0) != 2) error("write to GAP_STATUS did not answer SLVERR");
  }

  if (csr_write(0x0C, 0x12345678) != 0) error("CONTROL write not OKAY");
  csr_expect(0x0C, 0, ~0u, "CONTROL reads zero");
  if (csr_write(0x1C, 0x01020304) != 0) error("CLASS_SHARE write not OKAY");
  csr_expect(0x1C, 0x01020304, ~0u, "CLASS_SHARE");
  if (csr_write(0x18, 0x7, 0x3) != 2) error("partial write did not answer SLVERR");
  csr_expect(0x18, 0x3, ~0u, "IRQ_ENABLE after a partial write");
  if (csr_write(0x00, 0x1) != 2) error("write to ID did not answer SLVERR");
  if (csr_write(0x10, 0x0) != 2) error("write to STATUS did not answer SLVERR");
  if (csr_write(0x1000, 0x5) != 2) error("write to a port counter did not answer SLVERR");
  csr_read(0x00100, &resp);
  if (resp != 2) error("read of unmapped 0x00100 answered %u", resp);
  csr_read(0x0F000, &resp);
  if (resp != 2) error("read of unmapped 0x0F000 answered %u", resp);
  if (csr_write(0x00104, 1) != 2) error("write to unmapped 0x00104 did not answer SLVERR");

  // recovery sessions and templates without the engine
  if (!(capability & (1u << 10))) {
    if (csr_write(0x3000 + 0x20 * 3, 0xFFFFFFFF) != 0) error("session write not OKAY");
    csr_expect(0x3000 + 0x20 * 3, 0, ~0u, "recovery session without the engine");
    if (csr_write(0x4000 + 0x40 * 2 + 8, 0xFFFFFFFF) != 0) error("template write not OKAY");
    csr_expect(0x4000 + 0x40 * 2 + 8, 0, ~0u, "template without the engine");
  }

  // table read-back
  uint32_t channel_base = 0x10000 + 0x20 * 300;
  uint32_t channel_words[8] = {0x000FFF7E, 0x003F3F3F, 0x3FFF, 0xFFFFFF, 0xFFFFFFFF, 0xFFFFFF,
                               0xFFFFFFFF, 0xFFFFFFFF};
  for (int w = 0; w < 8; w++) csr_write(channel_base + 4 * w, channel_words[w]);
  for (int w = 0; w < 8; w++) csr_expect(channel_base + 4 * w, channel_words[w], ~0u, "channel table");
  uint32_t desc_base = 0x8000 + 0x20 * 63;
  uint32_t desc_words[5] = {0x073F073F, 0xFFFF3F03, 0x1F3F, 0xFF07FFFF, 0xFFFF3F3F};
  for (int w = 0; w < 5; w++) csr_write(desc_base + 4 * w, desc_words[w]);
  for (int w = 0; w < 5; w++) csr_expect(desc_base + 4 * w, desc_words[w], ~0u, "descriptor table");
  uint32_t ring_base = 0x2000 + 0x40 * 13;
  csr_write(ring_base + 0x00, 0xABCDE000);
  csr_write(ring_base + 0x04, 0x12345678);
  csr_write(ring_base + 0x08, 20);
  csr_write(ring_base + 0x18, 0x00000104);
  csr_write(ring_base + 0x20, 0xBEEF);
  csr_write(ring_base + 0x24, 0xABCDEF);
  csr_expect(ring_base + 0x00, 0xABCDE000, ~0u, "ring BASE_LO");
  csr_expect(ring_base + 0x04, 0x12345678, ~0u, "ring BASE_HI");
  csr_expect(ring_base + 0x08, 20, 0x1F, "ring SIZE");
  csr_expect(ring_base + 0x18, 0x104, ~0u, "ring WRITEBACK_LO");
  csr_expect(ring_base + 0x20, 0xBEEF, 0xFFFF, "ring IRQ_COUNT");
  csr_expect(ring_base + 0x24, 0xABCDEF, 0xFFFFFF, "ring IRQ_TIME");
  csr_expect(ring_base + 0x10, 0, ~0u, "ring PRODUCER");

  // lookup commands
  auto lookup = [&](uint32_t src, uint32_t dst, uint32_t port, uint32_t value, uint32_t op) {
    csr_write(0x40, src);
    csr_write(0x44, dst);
    csr_write(0x48, port);
    csr_write(0x4C, value);
    csr_write(0x50, op);
    if (!poll(0x10, 0x2, 0, 3000)) error("lookup command %u stayed busy", op);
    return csr_read(0x54);
  };
  uint32_t entries = csr_read(0x58) & 0xFFF;
  uint32_t result = lookup(0x0A000001, 0xE9003D01, 20061 | (0 << 16), 0, 1);
  if ((result & 0x103) != 0x102) error("insert of an existing key gave LKP_RESULT 0x%x", result);
  result = lookup(0x0B0B0B0B, 0xEF010203, 5555 | (6 << 16), 0, 3);
  if ((result & 0x103) != 0x103) error("search of a missing key gave 0x%x", result);
  result = lookup(0x0B0B0B0B, 0xEF010203, 5555 | (6 << 16), 0, 2);
  if ((result & 0x103) != 0x103) error("delete of a missing key gave 0x%x", result);
  result = lookup(0x0B0B0B0B, 0xEF010203, 5555 | (6 << 16), 0x2017B, 1);
  if ((result & 0x103) != 0x100) error("insert gave 0x%x", result);
  csr_expect(0x58, entries + 1, 0xFFF, "LKP_ENTRIES after insert");
  result = lookup(0x0B0B0B0B, 0xEF010203, 5555 | (6 << 16), 0, 3);
  if ((result & 0x0FFF0103) != (0x100 | (0x17B << 16) | (2u << 26)))
    error("search gave 0x%08x", result);
  result = lookup(0x0B0B0B0B, 0xEF010203, 5555 | (6 << 16), 0, 2);
  if ((result & 0x103) != 0x100) error("delete gave 0x%x", result);
  csr_expect(0x58, entries, 0xFFF, "LKP_ENTRIES after delete");
  csr_expect(0x14, 0x4, 0x4, "IRQ_STATUS lookup done");
  csr_write(0x14, 0x4);
  csr_expect(0x14, 0x0, 0x4, "IRQ_STATUS lookup done cleared");

  // counter latch
  csr_read(0x40000 + 0x40 * 61 + 8 * 0);
  csr_expect(0x40000 + 0x40 * 61 + 4, 0, ~0u, "PACKETS_A high word");
}

// Ones written to every table word and to each register with reserved bits must read back as
// the field bits alone. Each word is written back as it was before the next one.
void Bench::reserved_checks() {
  uint32_t capability = csr_read(0x08);
  struct Word {
    std::string group;
    uint32_t addr, ones, restore;
    bool any_response = false;
  };
  std::vector<Word> words;
  char name[64];
  for (int d = 0; d < NUM_DESCRIPTORS; d++)
    for (int w = 0; w < 8; w++) {
      snprintf(name, sizeof name, "descriptor word %d", w);
      words.push_back({name, 0x8000u + 0x20 * d + 4 * w, ~0u, model_->descriptor_words[d][w]});
    }
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int w = 0; w < 8; w++) {
      snprintf(name, sizeof name, "channel word %d", w);
      words.push_back({name, 0x10000u + 0x20 * c + 4 * w, ~0u, model_->channel_words[c][w]});
    }

  // sessions only where the scenario programs none, because they are written back as zero
  if ((capability & (1u << 10)) && scenario_.sessions.empty()) {
    for (int session = 0; session < 16; session++)
      for (int w = 0; w < 8; w++) {
        snprintf(name, sizeof name, "session word %d", w);
        words.push_back({name, 0x3000u + 0x20 * session + 4 * w, ~0u, 0});
      }
    // these read zero and ignore writes, and the specification gives no response for them
    for (uint32_t addr : {0x3200u, 0x3FFCu, 0x4400u, 0x4FFCu})
      words.push_back({"offset between sessions and templates", addr, ~0u, 0, true});
  }

  // an unused ring, left disabled, with the base and write-back alignment bits clear
  int unused = -1;
  for (int r = NUM_RINGS - 1; r >= 0 && unused < 0; r--)
    if (!ring_[r].configured) unused = r;
  if (unused >= 0) {
    uint32_t base = 0x2000 + 0x40 * unused;
    const std::pair<uint32_t, uint32_t> ring_words[] = {
        {0x00, 0xFFFFF000}, {0x04, ~0u}, {0x08, ~0u}, {0x0C, ~1u}, {0x14, ~0u},
        {0x18, 0xFFFFFFFC}, {0x1C, ~0u}, {0x20, ~0u}, {0x24, ~0u}};
    for (auto& [offset, ones] : ring_words) {
      snprintf(name, sizeof name, "ring register 0x%02x", offset);
      words.push_back({name, base + offset, ones, csr_read(base + offset)});
    }
  }

  std::vector<uint32_t> globals = {0x0C, 0x18, 0x1C, 0x20, 0x40, 0x44, 0x48, 0x4C};
  if (capability & (1u << 11)) {
    globals.push_back(0x80);
    globals.push_back(0x88);
  }
  for (uint32_t addr : globals) {
    snprintf(name, sizeof name, "register 0x%05x", addr);
    words.push_back({name, addr, ~0u, csr_read(addr)});
  }

  struct Outcome {
    unsigned wrong = 0, total = 0;
    uint32_t addr = 0, written = 0, seen = 0, want = 0;
  };
  std::map<std::string, Outcome> outcomes;
  std::vector<std::string> order;
  for (const Word& word : words) {
    if (!outcomes.count(word.group)) order.push_back(word.group);
    Outcome& outcome = outcomes[word.group];
    outcome.total++;
    unsigned resp = 0;
    if (csr_write(word.addr, word.ones) != 0 && !word.any_response)
      error("write of 0x%05x not OKAY", word.addr);
    uint32_t value = csr_read(word.addr, word.any_response ? &resp : nullptr);
    uint32_t want = word.ones & model_->field_mask(word.addr);
    if (value != want && !outcome.wrong++) {
      outcome.addr = word.addr;
      outcome.written = word.ones;
      outcome.seen = value;
      outcome.want = want;
    }
    csr_write(word.addr, word.restore);
  }
  for (const std::string& group : order) {
    const Outcome& outcome = outcomes[group];
    if (outcome.wrong)
      error("%s: %u of %u words read back other than their field bits, first 0x%05x read "
            "0x%08x after 0x%08x was written, expected 0x%08x",
            group.c_str(), outcome.wrong, outcome.total, outcome.addr, outcome.seen,
            outcome.written, outcome.want);
  }
  printf("measure reserved bits: %zu words written with ones and read back\n", words.size());
}

// A quiesce of a ring channel must stay busy until the write response for every slot that the
// model put in a ring before the command has been received, in its own ring and in the others,
// but never waits for records that a full ring owes. The host first holds awready and wready
// low, then lets the writes through and holds their responses back, each for the given cycles
// or until done.
void Bench::quiesce_held(int channel, int ring, uint64_t cycles, uint64_t response_cycles) {
  axi_hold_ = true;
  csr_write(0x60, uint32_t(channel) | 1u << 16);
  uint32_t want[NUM_RINGS];
  for (int r = 0; r < NUM_RINGS; r++) want[r] = model_->rings[r].reserved;
  uint64_t start = cycle_;
  auto phase = [&](const char* name, uint64_t limit) {
    uint64_t from = cycle_;
    bool done = false;
    while (!done && cycle_ - from < limit) {
      done = (csr_read(0x64) & 3) == 2;
      if (!done) wait(4);
    }
    printf("measure quiesce held: %s, %s %" PRIu64 " cycles after the command, %u of %u slots "
           "of ring %d written, %u acknowledged\n",
           name, done ? "done" : "busy", cycle_ - start, ring_[ring].written_slots, want[ring],
           ring, ring_[ring].acked_slots);
    for (int r = 0; r < NUM_RINGS && done; r++)
      if (ring_[r].configured && int32_t(ring_[r].acked_slots - want[r]) < 0)
        error("quiesce of channel %d done %" PRIu64 " cycles after its command (%s) with write "
              "responses for %u of %u slots of ring %d, %u written",
              channel, cycle_ - start, name, ring_[r].acked_slots, want[r], r,
              ring_[r].written_slots);
    return done;
  };

  bool done = phase("writes held", cycles);
  axi_hold_ = false;
  response_hold_ = true;
  if (!done) done = phase("responses held", response_cycles);
  response_hold_ = false;
  if (!done) done = phase("host resumed", 20000);
  if (!done) error("quiesce of channel %d did not complete after the host resumed", channel);
  quiesced_at_[channel] = cycle_;
}

// Every sequence of a range that the model lost at a gap's retry limit must lie in a request of
// the channel, because each part of a retransmission gap is asked for after its line wait.
void Bench::requests_cover(int channel, const std::string& text) {
  std::vector<std::pair<uint64_t, uint64_t>> asked;
  for (auto& r : request_log_)
    if (r.channel == channel) asked.push_back({r.start, r.start + r.count});
  std::sort(asked.begin(), asked.end());
  std::vector<std::pair<uint64_t, uint64_t>> merged;
  for (auto& range : asked) {
    if (!merged.empty() && range.first <= merged.back().second)
      merged.back().second = std::max(merged.back().second, range.second);
    else
      merged.push_back(range);
  }
  std::string union_text;
  for (auto& [from, to] : merged)
    union_text += " [" + std::to_string(from) + ", " + std::to_string(to) + ")";
  printf("measure requests of channel %d:%s\n", channel, union_text.c_str());

  unsigned ranges = 0;
  for (const Record& record : model_->stream[channel]) {
    if (record.type != REC_LOST || !record.due_ns || (record.flags & FLAG_GAP_BOUND)) continue;
    ranges++;
    uint64_t seq = record.seq;
    while (seq < record.end()) {
      auto covering = std::find_if(merged.begin(), merged.end(), [&](const auto& range) {
        return range.first <= seq && seq < range.second;
      });
      if (covering != merged.end()) {
        seq = covering->second;
        continue;
      }
      uint64_t next = record.end();
      for (auto& range : merged)
        if (range.first > seq) next = std::min(next, range.first);
      error("check%s: [%" PRIu64 ", %" PRIu64 ") of the range %s lost at the retry limit was "
            "never requested", text.c_str(), seq, next, record.str().c_str());
      seq = next;
    }
  }
  if (!ranges) error("check%s: the model lost no range at a retry limit", text.c_str());
}

void Bench::final_checks() {
  if (!pending_.empty()) error("%zu model events unresolved", pending_.size());
  for (int r = 0; r < NUM_RINGS; r++) consume_ring(r, true);
  if (order_search_) order_search();
  if (!follow_.empty()) {
    printf("measure follow reads: %" PRIu64 " rounds of counter and frontier reads\n", follow_reads_);
    if (!follow_reads_) error("no counter was read after a record");
  }
  std::vector<Model*> models;
  for (auto& m : finished_models_) models.push_back(m.get());
  models.push_back(model_.get());
  order_free_ = scenario_.param_int("order_free", 0) != 0;
  for (size_t epoch = 0; epoch < models.size(); epoch++) {
    Model& model = *models[epoch];
    copies_ = &model.copies;
    Observed& seen = observed_[epoch];
    bool last = epoch + 1 == models.size();
    std::string tag = models.size() > 1 ? " (epoch " + std::to_string(epoch) + ")" : "";
    std::set<int> channels;
    for (auto& [c, l] : model.stream) channels.insert(c);
    for (auto& [c, l] : seen.stream) channels.insert(c);
    for (auto& [c, reason] : model.inexact)
      printf("model: channel %d checked by invariants, %s\n", c, reason.c_str());
    std::istringstream wanted_exact(scenario_.param("exact", ""));
    int exact_channel;
    while (wanted_exact >> exact_channel)
      if (model.inexact.count(exact_channel))
        error("channel %d must be compared exactly, but %s", exact_channel,
              model.inexact[exact_channel].c_str());
    for (int c : channels) {
      std::string where = "stream channel " + std::to_string(c) + tag;
      check_tiling(where, seen.stream[c], false, model.stream[c]);
      if (model_free_)
        compare_content(where, model.stream[c], seen.stream[c]);
      else if (!exact(model, c))
        check_invariants(where, model, seen.stream[c]);
      else {
        compare(where, model.stream[c], seen.stream[c], !last, false);
        check_timer_records(where, model.stream[c], seen.stream[c], seen.stream_cycle[c]);
      }
    }
    std::set<int> rings;
    for (auto& [r, l] : model.ring_records) rings.insert(r);
    for (auto& [r, l] : seen.ring) rings.insert(r);
    for (int r : rings) {
      bool errors = last ? ring_[r].error_burst > 0 || scenario_.param("error_burst", "") != "" : true;
      std::set<int> ring_channels;
      for (auto& [c, l] : model.ring_records[r]) ring_channels.insert(c);
      for (auto& [c, l] : seen.ring[r]) ring_channels.insert(c);
      for (int c : ring_channels) {
        std::string where = "ring " + std::to_string(r) + " channel " + std::to_string(c) + tag;
        if (!errors) check_tiling(where, seen.ring[r][c], true, model.ring_records[r][c]);
        if (!exact(model, c))
          check_invariants(where, model, seen.ring[r][c]);
        else
          compare(where, model.ring_records[r][c], seen.ring[r][c], !last || errors, errors);
      }
    }
    for (auto& reason : model.unsupported) error("model: %s", reason.c_str());
  }
  if (timer_records_)
    printf("measure timer ranges: %" PRIu64 " left from %" PRId64 " to %" PRId64
           " ns after their nominal expiry\n", timer_records_, timer_earliest_, timer_latest_);
  check_counters();
  run_checks();
  bound_check(true);
  if (requests_ || (capability_ & (1u << 10)))
    printf("measure requests: %" PRIu64 " request frames, written to %s\n", requests_,
           req_pcap_path_.c_str());
  if (pool_poll_ && pool_low_ != ~0u)
    printf("measure gap pool: fewest free records %u (GAP_STATUS)\n", pool_low_);
  if (scenario_.params.count("requests_min") &&
      requests_ < uint64_t(scenario_.param_int("requests_min", 0)))
    error("%" PRIu64 " request frames, at least %ld expected", requests_,
          scenario_.param_int("requests_min", 0));
  if (scenario_.params.count("requests_max") &&
      requests_ > uint64_t(scenario_.param_int("requests_max", 0)))
    error("%" PRIu64 " request frames, at most %ld expected", requests_,
          scenario_.param_int("requests_max", 0));
  if (scenario_.param_int("check_irq", 0)) {
    for (int r = 0; r < NUM_RINGS; r++) {
      RingSoft& ring = ring_[r];
      if (!ring.configured) continue;
      if (ring.irq_count && ring.records >= ring.irq_count && ring.irq_rises == 0)
        error("ring %d wrote %" PRIu64 " records with IRQ_COUNT %u and never interrupted", r,
              ring.records, ring.irq_count);
      if (ring.irq_count && ring.irq_rises > ring.records / ring.irq_count + 1)
        error("ring %d interrupted %u times for %" PRIu64 " records", r, ring.irq_rises,
              ring.records);
      if (ring.irq_time && ring.records && ring.irq_rises == 0)
        error("ring %d with IRQ_TIME never interrupted", r);
      if (!ring.irq_count && !ring.irq_time && ring.irq_rises)
        error("ring %d interrupted without moderation settings", r);
      printf("ring %d: %" PRIu64 " records, %u interrupts\n", r, ring.records, ring.irq_rises);
      if (ring.irq_time && ring.irq_delay_max)
        printf("measure ring %d interrupt: %" PRId64 " to %" PRId64
               " cycles after the first completed record, IRQ_TIME %u us\n",
               r, ring.irq_delay_min, ring.irq_delay_max, ring.irq_time);
    }
  }
  latency_check();
  report_port_order();

  // cover points that the scenario asks for
  for (Model* model : models)
    for (auto& [name, count] : model->cover) cover_[name] += count;
  std::string line;
  for (auto& [name, count] : cover_) line += " " + name + "=" + std::to_string(count);
  printf("cover:%s\n", line.c_str());
  std::istringstream wanted(scenario_.param("cover", ""));
  std::string name;
  while (wanted >> name)
    if (!cover_[name]) error("cover point %s not reached", name.c_str());
}

int Bench::run() {
  try {
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    top_->eval();
    reset(16, scenario_.param_int("early_frames", -1) < 0);
    load_feeds();

    std::istringstream early(scenario_.param("early_frames", ""));
    int early_port, early_count;
    if (early >> early_port >> early_count) {
      // frames ahead of initialization, then a status read after their first beats
      model_.reset(new Model(csr_read(0x8) & 0x1FF));
      uint64_t start = cycle_;
      csr_expect(0x1C, 0x08080808, ~0u, "CLASS_SHARE during initialization");
      if (cycle_ - start > 40) error("a global register took %" PRIu64 " cycles during initialization",
                                     cycle_ - start);
      traffic_start_ = cycle_;
      traffic_paused_ = false;
      while (mac_[early_port].sent < uint64_t(early_count)) tick();
      traffic_paused_ = true;
      if (csr_read(0x10) & 1) error("initialization finished before the early frames, check cannot run");

      // table and counter reads wait for initialization and then read zero
      csr_expect(0x10000 + 0x20 * 5 + 4, 0, ~0u, "channel table during initialization");
      csr_expect(0x10, 1, 1, "STATUS right after a held-off table read");
      csr_expect(0x40000 + 0x40 * 7, 0, ~0u, "channel counter after initialization");
      wait_init();
      program();
    } else {
      wait_init();
      program();
    }
    if (scenario_.param_int("csr_checks", 0)) csr_checks();
    if (scenario_.param_int("reserved_checks", 0)) reserved_checks();
    load_stores();
    run_traffic();
    for (auto& mac : mac_)
      if (mac.skipped && !epoch_) error("port %d skipped %" PRIu64 " frames", mac.port, mac.skipped);
    final_checks();
    share_check();
    resume_check();
    gating_latency_check();
    if (scenario_.param_int("no_overflow", 0)) {
      uint64_t first = ~0ull, last_in = 0;
      for (auto& [port, list] : ingress_cycles_)
        for (auto& [cycle, stamp] : list) {
          first = std::min(first, cycle);
          last_in = std::max(last_in, cycle);
        }
      printf("measure throughput: %" PRIu64 " stream beats, last ingress at %" PRIu64
             ", last o_out beat %" PRId64 " cycles later\n",
             stream_beats_, last_in, int64_t(last_out_cycle_) - int64_t(last_in));
      long limit = scenario_.param_int("drain_limit", 0);
      if (limit && int64_t(last_out_cycle_) - int64_t(last_in) > limit)
        error("output finished %" PRId64 " cycles after the last frame, the block fell behind",
              int64_t(last_out_cycle_) - int64_t(last_in));
    }
  } catch (Failure& failure) {
    errors_.push_back(failure.text);
    printf("error @%" PRIu64 ": %s\n", cycle_, failure.text.c_str());
  } catch (std::exception& exception) {
    errors_.push_back(exception.what());
    printf("error @%" PRIu64 ": %s\n", cycle_, exception.what());
  }
  uint64_t frames = 0;
  for (auto& mac : mac_) frames += mac.sent;
  printf("%s: %" PRIu64 " cycles, %" PRIu64 " frames, %" PRIu64 " stream beats, %zu errors\n",
         test_.c_str(), cycle_, frames, stream_beats_, errors_.size());
  for (auto& [kind, count] : note_counts_) printf("notes: %s x%d\n", kind.c_str(), count);
  printf("%s %s\n", errors_.empty() ? "PASS" : "FAIL", test_.c_str());
  return errors_.empty() ? 0 : 1;
}

// the model alone on the scenario, to check generator and model against each other
int model_only(const std::string& test, const std::string& case_dir, unsigned pool,
               long quota, long line_wait, int dump) {
  Scenario scenario = load_scenario(case_dir);
  Model model(pool);
  for (auto& [index, words] : scenario.channels) {
    if (quota >= 0) words[2] = (words[2] & ~0x3FFFu) | uint32_t(quota);
    if (line_wait >= 0) words[3] = uint32_t(line_wait);
  }
  for (auto& [index, words] : scenario.descriptors)
    for (int w = 0; w < 8; w++) model.csr_write(0x8000 + 0x20 * index + 4 * w, words[w]);
  for (auto& [index, words] : scenario.channels)
    for (int w = 7; w >= 0; w--) model.csr_write(0x10000 + 0x20 * index + 4 * w, words[w]);
  for (auto& key : scenario.keys) {
    model.csr_write(0x40, key.src);
    model.csr_write(0x44, key.dst);
    model.csr_write(0x48, key.dport | (key.port << 16));
    model.csr_write(0x4C, key.channel | (key.line << 16));
    model.csr_write(0x50, 1);
  }
  for (auto& r : scenario.rings) {
    model.csr_write(0x2000 + 0x40 * r.index + 0x08, r.size_log2);
    model.csr_write(0x2000 + 0x40 * r.index + 0x0C, 1);
  }
  struct Item {
    uint64_t last;
    int port, index;
    std::vector<uint8_t> bytes;
  };
  std::vector<Item> items;
  for (auto& [port, path] : scenario.feeds) {
    uint64_t free_cycle = 0;
    int index = 0;
    for (auto& f : read_pcap(path)) {
      uint64_t start = std::max<uint64_t>(f.time_ns * 384 / 1000, free_cycle);
      uint64_t beats = (f.bytes.size() + 15) / 16;
      free_cycle = start + beats;
      items.push_back({start + beats - 1, port, index++, std::move(f.bytes)});
    }
  }
  std::stable_sort(items.begin(), items.end(), [](const Item& a, const Item& b) {
    return a.last != b.last ? a.last < b.last : a.port < b.port;
  });
  // a block without faults: one request per piece of each gap at its line wait
  std::map<int, std::vector<std::vector<uint8_t>>> store;
  for (auto& [index, path] : scenario.replies)
    for (auto& frame : read_pcap(path)) store[index].push_back(std::move(frame.bytes));
  ServerState server;
  std::mt19937_64 rng(1);
  std::map<std::string, uint64_t> server_cover;
  std::multimap<uint64_t, std::pair<int, const std::vector<uint8_t>*>> replies;
  std::multimap<uint64_t, size_t> requests;
  size_t opened_seen = 0;
  int errors = 0;
  size_t next_item = 0;
  while (next_item < items.size() || !replies.empty() || !requests.empty()) {
    uint64_t item_cycle = next_item < items.size() ? items[next_item].last : ~0ull;
    uint64_t reply_cycle = replies.empty() ? ~0ull : replies.begin()->first;
    uint64_t request_cycle = requests.empty() ? ~0ull : requests.begin()->first;
    if (request_cycle <= item_cycle && request_cycle <= reply_cycle) {
      size_t requests_index = requests.begin()->second;
      const Model::Opened gap = model.opened[requests_index];
      requests.erase(requests.begin());
      model.advance(ptp_time(request_cycle));
      ChannelConfig config = ChannelConfig::decode(model.channel_words[gap.channel]);
      int session = int(config.recovery_session);
      auto& fields = scenario.sessions[session];
      uint64_t piece = strtoull(fields["max_count"].c_str(), nullptr, 0);
      auto& open_gaps = model.state[gap.channel].gaps;
      if (open_gaps.empty()) continue;

      // every open gap of the channel again after a backoff, until the bound
      uint64_t retry = std::max<uint64_t>(strtoull(fields["backoff_us"].c_str(), nullptr, 0), 8) * 384;
      if (ptp_time(request_cycle + retry) < gap.bound_ns)
        requests.insert({request_cycle + retry, requests_index});
      for (auto& open : open_gaps) {
        uint64_t from = open.start, to = open.end;
        for (uint64_t at = from; at < to; at += piece ? piece : to - at) {
          uint64_t count = piece ? std::min(piece, to - at) : to - at;
          for (auto& reply : serve(scenario, server, store, session, gap.channel,
                                   session_hex(model.state[gap.channel].current_id), at, count,
                                   request_cycle, rng, server_cover))
            replies.insert({reply.cycle + (reply.bytes->size() + 15) / 16 - 1, {reply.port, reply.bytes}});
        }
      }
      continue;
    }
    int port;
    const std::vector<uint8_t>* bytes;
    uint64_t cycle;
    int index = -1;
    if (reply_cycle < item_cycle) {
      cycle = reply_cycle;
      port = replies.begin()->second.first;
      bytes = replies.begin()->second.second;
      replies.erase(replies.begin());
    } else {
      cycle = item_cycle;
      port = items[next_item].port;
      index = items[next_item].index;
      bytes = &items[next_item].bytes;
      next_item++;
    }
    model.advance(ptp_time(cycle));
    int outcome = model.frame(port, *bytes, index >= 0 && scenario.fcs.count({port, index}) > 0,
                              true, ptp_time(cycle));
    auto cause = scenario.causes.find({port, index});
    if (index >= 0 && cause != scenario.causes.end() && cause->second != port_counter_name(outcome)) {
      printf("error: port %d frame %d is %s, generator says %s\n", port, index,
             port_counter_name(outcome), cause->second.c_str());
      errors++;
    }
    for (; opened_seen < model.opened.size(); opened_seen++) {
      const Model::Opened& gap = model.opened[opened_seen];
      ChannelConfig config = ChannelConfig::decode(model.channel_words[gap.channel]);
      if (config.recovery_mode != RECOVERY_RETRANS) continue;
      uint64_t due = (gap.opened_ns - PTP_BASE_NS + uint64_t(config.line_wait_us) * 1000) * 384 / 1000;
      requests.insert({std::max(due, cycle + 1), opened_seen});
    }
  }
  model.advance(~0ull);
  for (auto& reason : model.unsupported) {
    printf("error: %s\n", reason.c_str());
    errors++;
  }
  for (auto& [channel, reason] : model.inexact)
    printf("channel %d depends on timing: %s\n", channel, reason.c_str());
  auto tiling = [&](const std::string& where, const std::vector<Record>& records) {
    uint64_t next = 0;
    bool started = false;
    for (auto& r : records) {
      if (r.type == REC_SESSION_START) {
        started = true;
        next = r.seq;
      } else if (r.type == REC_MESSAGE && (r.flags & FLAG_SNAPSHOT)) {
        continue;
      } else if (!started || r.seq != next) {
        printf("error: %s: %s breaks the tiling at %" PRIu64 "\n", where.c_str(), r.str().c_str(),
               next);
        errors++;
        return;
      } else {
        next = r.end();
      }
    }
  };
  uint64_t records = 0;
  for (auto& [channel, list] : model.stream) {
    if (channel == dump)
      for (auto& r : list) printf("record %s\n", r.str().c_str());
    tiling("stream channel " + std::to_string(channel), list);
    records += list.size();
    uint64_t messages = 0, lost = 0, starts = 0;
    for (auto& r : list) {
      if (r.type == REC_MESSAGE) messages++;
      if (r.type == REC_LOST) lost += r.count;
      if (r.type == REC_SESSION_START) starts++;
    }
    printf("channel %d: %" PRIu64 " messages, %" PRIu64 " lost, %" PRIu64 " sessions\n", channel,
           messages, lost, starts);
  }
  for (auto& [ring, channels] : model.ring_records)
    for (auto& [channel, list] : channels) {
      tiling("ring " + std::to_string(ring) + " channel " + std::to_string(channel), list);
      records += list.size();
    }
  for (int p = 0; p < NUM_PORTS; p++) {
    std::string line;
    for (int k = 0; k < 15; k++)
      if (model.port_counter[p][k])
        line += std::string(" ") + port_counter_name(k) + "=" + std::to_string(model.port_counter[p][k]);
    if (!line.empty()) printf("port %d:%s\n", p, line.c_str());
  }
  std::string line;
  for (auto& [name, count] : model.cover) line += " " + name + "=" + std::to_string(count);
  printf("cover:%s\n", line.c_str());

  // the scenario's lost-range checks against the model's own records
  for (auto& check : scenario.checks) {
    const std::string& kind = check.at(0);
    if (kind != "lost" && kind != "lost_range" && kind != "marker" && kind != "marker_flag" &&
        kind != "no_marker_flag")
      continue;
    auto arg = [&](size_t i) { return strtoull(check.at(i).c_str(), nullptr, 0); };
    uint64_t lost = 0, found = 0, matching = 0, any = 0;
    for (auto& r : model.stream[int(arg(1))]) {
      if (r.type != REC_LOST) continue;
      lost += r.count;
      if (kind == "marker" && r.seq == arg(2) && r.count == arg(3) &&
          (r.flags & ~r.flags_free) == (arg(4) & ~r.flags_free))
        found++;
      if (kind.find("marker_flag") != std::string::npos) {
        if ((r.flags & arg(2)) == arg(2)) matching++;
        if (r.flags & arg(2)) any++;
      }
    }
    bool ok = kind == "lost"             ? lost == arg(2)
              : kind == "lost_range"     ? lost >= arg(2) && lost <= arg(3)
              : kind == "marker"         ? found > 0
              : kind == "marker_flag"    ? matching >= arg(3)
                                         : any == 0;
    std::string text;
    for (auto& word : check) text += " " + word;
    printf("%s check%s (model lost %" PRIu64 ")\n", ok ? "model meets" : "model misses", text.c_str(),
           lost);
  }
  printf("%s: %zu frames, %" PRIu64 " records\n%s %s\n", test.c_str(), items.size(), records,
         errors ? "FAIL" : "PASS", test.c_str());
  return errors ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test, case_dir;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+case=", 0) == 0) case_dir = arg.substr(6);
  }
  bool only_model = false;
  unsigned pool = 0;
  long quota = -1, line_wait = -1, dump = -1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "+model_only") only_model = true;
    if (arg.rfind("+pool=", 0) == 0) pool = unsigned(strtoul(arg.c_str() + 6, nullptr, 0));
    if (arg.rfind("+quota=", 0) == 0) quota = strtol(arg.c_str() + 7, nullptr, 0);
    if (arg.rfind("+line_wait=", 0) == 0) line_wait = strtol(arg.c_str() + 11, nullptr, 0);
    if (arg.rfind("+dump=", 0) == 0) dump = strtol(arg.c_str() + 6, nullptr, 0);
  }
  if (test.empty() || case_dir.empty()) {
    fprintf(stderr, "usage: %s +test=NAME +case=DIR [+seed=N]\n", argv[0]);
    return 2;
  }
  try {
    if (only_model) return model_only(test, case_dir, pool, quota, line_wait, int(dump));
    Bench bench(test, seed, case_dir, argc, argv);
    return bench.run();
  } catch (Failure& failure) {
    printf("error: %s\nFAIL %s\n", failure.text.c_str(), test.c_str());
    return 1;
  } catch (std::exception& exception) {
    printf("error: %s\nFAIL %s\n", exception.what(), test.c_str());
    return 1;
  }
}
