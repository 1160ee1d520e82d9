#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

namespace dfh {

constexpr int NUM_PORTS = 8;
constexpr int NUM_CHANNELS = 512;
constexpr int NUM_RINGS = 16;
constexpr int NUM_DESCRIPTORS = 64;

enum PortCounter {
  CNT_FRAMES = 0,
  CNT_FCS = 1,
  CNT_IP_CHECKSUM = 2,
  CNT_UDP_CHECKSUM = 3,
  CNT_NOT_UDP = 4,
  CNT_FRAGMENT = 5,
  CNT_LENGTH = 6,
  CNT_OVERFLOW = 7,
  CNT_INIT_DISCARD = 8,
  CNT_LOOKUP_MISS = 9,
  CNT_DISABLED = 10,
  CNT_MALFORMED = 11,
  CNT_DELIVERED = 12,
  CNT_HELD = 13,
  CNT_DROPPED = 14,
  NUM_PORT_COUNTERS = 16
};

enum ChannelCounter {
  CH_PACKETS_A = 0,
  CH_PACKETS_B = 1,
  CH_PACKETS_RETRANS = 2,
  CH_PACKETS_SNAPSHOT = 3,
  CH_DUPLICATES = 4,
  CH_GAPS = 5,
  CH_RECOVERED = 6,
  CH_LOST = 7,
  NUM_CHANNEL_COUNTERS = 8
};

enum RecordType { REC_MESSAGE = 1, REC_LOST = 2, REC_SESSION_START = 3 };

enum RecordFlag {
  FLAG_SNAPSHOT = 0x01,
  FLAG_RECOVERED = 0x02,
  FLAG_SNAPSHOT_COVERED = 0x04,
  FLAG_MALFORMED = 0x08,
  FLAG_RING_OVERFLOW = 0x10,
  FLAG_GAP_BOUND = 0x20,
  FLAG_SESSION_END = 0x40,
  FLAG_QUIESCE = 0x80
};

// flags that a lost range may carry on the stream
constexpr uint8_t LOST_FLAGS = FLAG_SNAPSHOT_COVERED | FLAG_MALFORMED | FLAG_GAP_BOUND |
                               FLAG_SESSION_END | FLAG_QUIESCE;

enum RecoveryMode { RECOVERY_MARK_LOST = 0, RECOVERY_RETRANS = 1, RECOVERY_SNAPSHOT = 2 };

enum Line { LINE_A = 0, LINE_B = 1, LINE_RETRANS = 2, LINE_SNAPSHOT = 3 };

struct Record {
  uint8_t type = 0;
  uint8_t flags = 0;
  uint16_t channel = 0;
  uint8_t line_port = 0;
  uint16_t length = 0;
  uint64_t seq = 0;
  uint64_t timestamp = 0;
  uint64_t count = 0;
  std::vector<uint8_t> message;

  // model side only: flag bits either way, and line, port and timestamp not fixed
  uint8_t flags_free = 0;
  bool origin_free = false;

  // model side only: a range made by a gap's timer, its nominal expiry and the packet that
  // opened the gap, whose line, port and timestamp the record may carry instead of zero
  uint64_t due_ns = 0;
  uint8_t opener_line_port = 0;
  uint64_t opener_ns = 0;

  uint64_t end() const;
  std::string str() const;
};

Record decode_record(const uint8_t* header);

struct ParsedFrame {
  int cause = -1;
  uint32_t src_ip = 0;
  uint32_t dst_ip = 0;
  uint16_t dst_port = 0;
  std::vector<uint8_t> payload;
};

ParsedFrame parse_frame(const std::vector<uint8_t>& bytes, bool fcs_bad);
const char* port_counter_name(int index);

uint64_t widen32(uint32_t low, uint64_t frontier);

struct Descriptor {
  unsigned seq_offset, count_offset, count_width, hb_offset, hb_value, hb_mask;
  unsigned session_offset, session_len, first_msg_offset, len_offset, len_width;
  unsigned len_adder, last_applied_offset, flag_offset;
  bool seq_64, seq_big_endian, per_message, count_big_endian, hb_match, hb_count_zero;
  bool len_big_endian;
  unsigned begin_mask, end_mask;
  struct Snapshot {
    uint64_t last_applied = 0;
    bool begin = false;
    bool end = false;
  };
  Snapshot snapshot_fields(const std::vector<uint8_t>& payload) const;
  static Descriptor decode(const std::array<uint32_t, 8>& words);
};

struct ChannelConfig {
  bool enable, halt_on_session, join_on_first, dest_stream, dest_ring;
  unsigned arb_mode, recovery_mode, class_id, ring, recovery_session;
  unsigned live_desc, reply_desc, snapshot_desc;
  uint32_t quota_cells, line_wait_us, staleness_ns, gap_bound_us, max_gap, first_seq;
  static ChannelConfig decode(const std::array<uint32_t, 8>& words);
};

struct Packet {
  int port;
  int line;
  int channel;
  uint64_t timestamp;
  std::vector<uint8_t> payload;
  bool snapshot_begin = false;
  bool snapshot_end = false;
  uint64_t last_applied_raw = 0;
};

// an open gap, timed from the decision that opened it
struct Gap {
  uint64_t start = 0;
  uint64_t end = 0;
  uint64_t opened_ns = 0;
  uint64_t due_ns = 0;
  uint8_t due_flags = 0;
  uint8_t due_flags_free = 0;
  uint64_t margin_ns = 0;
  uint8_t opener_line_port = 0;
  uint64_t opener_ns = 0;
};

// held packet or queued lost range, released in sequence order
struct Held {
  bool lost = false;
  uint64_t start = 0;
  uint64_t end = 0;
  Packet packet;
  Descriptor desc{};
  uint64_t first = 0;
  uint64_t count = 0;
  unsigned cells = 0;
  bool control = false;
  uint8_t flags = 0;
  uint8_t flags_free = 0;
  bool origin_free = false;
  uint64_t due_ns = 0;
  uint8_t opener_line_port = 0;
  uint64_t opener_ns = 0;
};

struct ChannelState {
  bool session = false;
  bool prev_valid = false;
  bool halted = false;
  std::vector<uint8_t> current_id;
  std::vector<uint8_t> previous_id;
  uint64_t frontier = 0;
  uint64_t high_mark = 0;
  bool a_seen = false;
  bool b_seen = false;
  uint64_t last_a_ns = 0;
  uint64_t last_b_ns = 0;
  bool a_first_valid = false;
  bool b_first_valid = false;
  uint64_t a_first_seq = 0;
  uint64_t b_first_seq = 0;
  bool skew_valid = false;
  int64_t skew_ns = 0;

  std::vector<Gap> gaps;
  std::map<uint64_t, Held> held;
  unsigned held_cells = 0;
  bool snapshot_active = false;
  uint64_t snapshot_last = 0;
  uint64_t last_release_ns = 0;
  int last_port = -1;
  uint64_t last_first = 0;
  uint64_t last_ns = 0;
  bool last_fresh = false;
  bool last_reveals = false;
};

struct LookupKey {
  uint32_t src_ip, dst_ip;
  uint16_t dst_port;
  uint8_t port;
  bool operator<(const LookupKey& other) const;
};

struct RingState {
  bool enable = false;
  bool stopped = false;
  unsigned size_log2 = 12;
  uint32_t consumer = 0;
  uint32_t reserved = 0;
  uint32_t dropped = 0;
  // records dropped for room and not yet made up for, by channel, in the order they are
  // written: a range, a session start and a range, each with the ring-overflow flag
  std::map<int, std::vector<Record>> pending;
};

class Model {
 public:
  explicit Model(unsigned gap_records);

  void csr_write(uint32_t addr, uint32_t data);

  // bits of a table word or register that hold a field, all others reading zero
  uint32_t field_mask(uint32_t addr) const;
  int frame(int port, const std::vector<uint8_t>& bytes, bool fcs_bad, bool init_done,
            uint64_t timestamp);
  void ring_stop(int ring);

  // expire the timers of open gaps up to now
  void advance(uint64_t now_ns);
  bool gaps_open() const { return open_gaps_ > 0; }

  // sequences of the channel's open gaps due by then, which a timer may already have lost
  uint64_t lost_due_by(int channel, uint64_t ns) const;

  // every range made by a gap's timer, by channel: nominal expiry and sequences
  std::map<int, std::vector<std::pair<uint64_t, uint64_t>>> timer_lost;
  unsigned gap_records() const { return gap_records_; }
  unsigned records_free() const { return gap_records_ - records_used_; }

  // a request range lies in what the channel has missed at some point
  bool was_missing(int channel, uint64_t first, uint64_t end) const;

  // first and end sequence of a packet on the line's descriptor, or false
  bool packet_range(int channel, int line, const std::vector<uint8_t>& payload, uint64_t* first,
                    uint64_t* end, bool* begin, bool* finish) const;

  uint32_t port_counter[NUM_PORTS][NUM_PORT_COUNTERS] = {};
  uint64_t channel_counter[NUM_CHANNELS][NUM_CHANNEL_COUNTERS] = {};
  ChannelState state[NUM_CHANNELS];
  std::array<uint32_t, 8> channel_words[NUM_CHANNELS] = {};
  std::array<uint32_t, 8> descriptor_words[NUM_DESCRIPTORS] = {};
  RingState rings[NUM_RINGS];
  std::map<LookupKey, uint32_t> lookup;
  uint32_t lookup_key[4] = {};
  uint32_t lookup_result = 0;
  uint32_t irq_status = 0;
  uint32_t halted_channel = 0;

  // every copy that reached sequencing, by channel and sequence
  std::map<std::pair<int, uint64_t>, std::vector<std::pair<uint8_t, uint64_t>>> copies;

  // session IDs of each channel in the order they started
  std::map<int, std::vector<std::vector<uint8_t>>> session_ids;

  // source bytes of every message seen, by channel, session number and sequence
  std::map<std::tuple<int, int, uint64_t>, std::vector<uint8_t>> sources;

  // channels whose records depend on timing that the model does not follow, with the reason
  std::map<int, std::string> inexact;
  bool port_counters_inexact = false;

  // how far DUPLICATES and GAPS of a timing-dependent channel may lie from the model, with
  // the channels where no bound is known, and the packets that can never be duplicates
  std::map<int, uint64_t> duplicates_slack;
  std::map<int, uint64_t> gaps_slack;
  std::set<int> duplicates_unbounded;
  std::set<int> gaps_unbounded;
  std::map<int, uint64_t> never_duplicate;

  // two overlapping packets taken in either order give the same ranges from other copies, and
  // DUPLICATES may then differ by one for each such pair
  std::map<int, uint64_t> same_records_slack;

  // the order of packets on two ports is given by the caller, as in the replay of a search
  bool order_known = false;

  // copies and sources are left out of the many copies that a search makes
  bool keep_sources = true;

  // a search decides where a timer falls among the channel's packets: it may hold an expiry
  // back, and a packet that meets a gap near its timer then leaves the channel exact
  bool timers_searched = false;
  std::function<bool(const Model&, int, const Gap&)> hold_expiry;
  void expire(int channel, size_t index);

  // offsets from channel_counter that another allowed order of the packets gives, by channel
  std::map<int, std::set<std::array<int64_t, NUM_CHANNEL_COUNTERS>>> counter_choices;

  // every missing range opened, for the request and bound checks
  struct Opened {
    int channel;
    uint64_t start, end, opened_ns, bound_ns;
  };
  std::vector<Opened> opened;
  std::map<int, std::vector<std::pair<uint64_t, uint64_t>>> missing_history;

  // tolerances of the timer comparison
  uint64_t timer_margin_ns = 1500;
  uint64_t release_margin_ns = 2000;
  std::map<int, uint64_t> deadline_override_us;

  // retry schedule of a recovery session, the last wait known only within a slack
  struct Retry {
    uint64_t give_up_us = 0;
    uint64_t slack_us = 0;
  };
  std::map<int, Retry> retry;

  std::map<int, std::vector<Record>> stream;
  std::map<int, std::map<int, std::vector<Record>>> ring_records;
  std::vector<std::string> unsupported;
  std::map<std::string, uint64_t> cover;

 private:
  unsigned gap_records_;

  unsigned open_gaps_ = 0;
  unsigned records_used_ = 0;
  unsigned controls_used_ = 0;
  unsigned cells_held_ = 0;
  uint32_t watermark_ = 7936;
  uint64_t now_ns_ = 0;
  std::map<int, std::vector<std::pair<Gap, uint64_t>>> expired_;
  std::map<int, std::vector<std::pair<uint64_t, unsigned>>> freed_;

  int sequence_gaps(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                    uint64_t first, uint64_t end, bool heartbeat);
  int snapshot_packet(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                      uint64_t first, uint64_t end);
  bool open_missing(const Packet& packet, const ChannelConfig& config, uint64_t first,
                    uint64_t end, bool limited);
  bool timing_near(int channel, uint64_t first, uint64_t end);
  static unsigned cells_of(const Packet& packet);
  bool within_limits(const ChannelConfig& config, unsigned channel_cells,
                     unsigned block_cells) const;
  bool room(int channel, const ChannelConfig& config, unsigned cells);
  bool fits_without(int channel, const ChannelConfig& config, unsigned cells, uint64_t from) const;
  void direct_after_release(const Packet& packet, const ChannelConfig& config);
  void hold(const Packet& packet, const Descriptor& desc, uint64_t first, uint64_t count,
            uint64_t skip);
  int fill_gaps(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                uint64_t first, uint64_t end, size_t index);
  void refuse_above(const Packet& packet, const ChannelConfig& config, uint64_t first,
                    uint64_t end);
  void queue_lost(const Packet& packet, uint64_t first, uint64_t end, uint8_t flags, bool control,
                  bool origin_free, uint8_t flags_free);
  void gap_to_marker(int channel, size_t index, uint8_t flags, uint8_t flags_free,
                     const Packet* cause = nullptr, bool timer = false);
  void close_gap(int channel, size_t index);
  void release(int channel);
  void discard_behind(int channel, uint64_t from, uint64_t to = ~0ull);
  bool inside_lost(int channel, uint64_t first, uint64_t end) const;
  void quiesce(int channel);
  void reset_channel(int channel);
  enum Effect { DUPLICATE_ONE = 1, GAP_ONE = 2, DUPLICATES_ANY = 4, GAPS_ANY = 8 };
  void set_inexact(int channel, const std::string& reason, unsigned effect);
  void arm(int channel, const ChannelConfig& config, Gap& gap) const;
  void record_source(const Packet& packet, const Descriptor& desc, uint64_t first, uint64_t count);
  void walk(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
            uint64_t first, uint64_t count, uint64_t skip, bool emit_records);

  int sequence(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
               uint64_t seq_raw, uint64_t count, bool heartbeat,
               const std::vector<uint8_t>& session_id);
  void start_session(int channel, const ChannelConfig& config, const Descriptor& desc,
                     const Packet& packet, uint64_t seq_raw,
                     const std::vector<uint8_t>& session_id);
  uint64_t widen(const Descriptor& desc, uint64_t seq_raw, uint64_t frontier) const;
  void mark_lost(const Packet& packet, const ChannelConfig& config, uint64_t first,
                 uint64_t end, uint8_t flags);
  void deliver(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
               uint64_t first, uint64_t count, uint64_t skip);
  void emit(const ChannelConfig& config, const Record& record);
  void ring_accept(int ring, const Record& record);
  void ring_flush(int ring);
  void owe(std::vector<Record>& pending, const Record& record);
  bool ring_fits(const RingState& ring, uint32_t slots) const;
};

}  // namespace dfh
