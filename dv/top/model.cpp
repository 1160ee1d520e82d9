#include "model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace dfh {

namespace {

uint32_t read_be(const std::vector<uint8_t>& bytes, size_t offset, unsigned width) {
  uint32_t value = 0;
  for (unsigned i = 0; i < width; i++) value = (value << 8) | bytes[offset + i];
  return value;
}

uint64_t read_field(const std::vector<uint8_t>& bytes, size_t offset, unsigned width,
                    bool big_endian) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    uint64_t byte = bytes[offset + i];
    if (big_endian)
      value = (value << 8) | byte;
    else
      value |= byte << (8 * i);
  }
  return value;
}

uint32_t ones_sum(const std::vector<uint8_t>& bytes, size_t offset, size_t length,
                  uint32_t sum) {
  for (size_t i = 0; i + 1 < length; i += 2)
    sum += (uint32_t(bytes[offset + i]) << 8) | bytes[offset + i + 1];
  if (length & 1) sum += uint32_t(bytes[offset + length - 1]) << 8;
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return sum;
}

constexpr uint16_t TPID_CTAG = 0x8100;
constexpr uint16_t TPID_STAG = 0x88A8;
constexpr uint16_t ETHERTYPE_IPV4 = 0x0800;
constexpr unsigned MAX_PAYLOAD = 9000;
constexpr unsigned WINDOW = 64;
constexpr unsigned RECORD_BYTES = 32;
constexpr unsigned SLOT_BYTES = 64;

}  // namespace

uint64_t Record::end() const {
  if (type == REC_MESSAGE) return seq + 1;
  if (type == REC_LOST) return seq + count;
  return seq;
}

std::string Record::str() const {
  char text[200];
  static const char* names[] = {"?", "msg", "lost", "start"};
  snprintf(text, sizeof text,
           "%s ch %u seq %llu count %llu flags 0x%02x line %u port %u len %u ts %llu",
           type <= 3 ? names[type] : "?", channel, (unsigned long long)seq,
           (unsigned long long)count, flags, line_port & 3, (line_port >> 2) & 7, length,
           (unsigned long long)timestamp);
  return text;
}

Record decode_record(const uint8_t* header) {
  auto le = [&](int offset, int width) {
    uint64_t value = 0;
    for (int i = width - 1; i >= 0; i--) value = (value << 8) | header[offset + i];
    return value;
  };
  Record record;
  record.type = header[0];
  record.flags = header[1];
  record.channel = uint16_t(le(2, 2));
  record.line_port = header[4];
  record.length = uint16_t(le(6, 2));
  record.seq = le(8, 8);
  record.timestamp = le(16, 8);
  record.count = le(24, 8);
  return record;
}

const char* port_counter_name(int index) {
  static const char* names[NUM_PORT_COUNTERS] = {
      "FRAMES",  "FCS",    "IP_CHECKSUM", "UDP_CHECKSUM", "NOT_UDP",     "FRAGMENT",
      "LENGTH",  "OVERFLOW", "INIT_DISCARD", "LOOKUP_MISS", "DISABLED",   "MALFORMED",
      "DELIVERED", "HELD", "DROPPED",     "RESERVED"};
  return index >= 0 && index < NUM_PORT_COUNTERS ? names[index] : "?";
}

ParsedFrame parse_frame(const std::vector<uint8_t>& bytes, bool fcs_bad) {
  ParsedFrame result;
  size_t length = bytes.size();
  if (fcs_bad) {
    result.cause = CNT_FCS;
    return result;
  }
  if (length < 14) {
    result.cause = CNT_LENGTH;
    return result;
  }

  // ethernet and up to two tags
  size_t type_offset = 12;
  uint32_t ethertype = read_be(bytes, type_offset, 2);
  for (int tag = 0; tag < 2 && (ethertype == TPID_CTAG || ethertype == TPID_STAG); tag++) {
    type_offset += 4;
    if (length < type_offset + 2) {
      result.cause = CNT_LENGTH;
      return result;
    }
    ethertype = read_be(bytes, type_offset, 2);
  }
  if (ethertype != ETHERTYPE_IPV4) {
    result.cause = CNT_NOT_UDP;
    return result;
  }

  // ipv4
  size_t ip = type_offset + 2;
  if (length < ip + 10) {
    result.cause = length > ip && (bytes[ip] >> 4) != 4 ? CNT_NOT_UDP : CNT_LENGTH;
    return result;
  }
  if ((bytes[ip] >> 4) != 4 || bytes[ip + 9] != 17) {
    result.cause = CNT_NOT_UDP;
    return result;
  }
  unsigned header_len = (bytes[ip] & 0xF) * 4;
  if (header_len < 20 || length < ip + 20) {
    result.cause = CNT_LENGTH;
    return result;
  }
  unsigned total_len = read_be(bytes, ip + 2, 2);
  if (length - ip < total_len || total_len < header_len + 8) {
    result.cause = CNT_LENGTH;
    return result;
  }
  size_t udp = ip + header_len;
  unsigned udp_len = read_be(bytes, udp + 4, 2);
  if (udp_len != total_len - header_len || udp_len - 8 == 0 || udp_len - 8 > MAX_PAYLOAD) {
    result.cause = CNT_LENGTH;
    return result;
  }
  uint32_t fragment = read_be(bytes, ip + 6, 2);
  if ((fragment & 0x2000) || (fragment & 0x1FFF)) {
    result.cause = CNT_FRAGMENT;
    return result;
  }
  if (ones_sum(bytes, ip, header_len, 0) != 0xFFFF) {
    result.cause = CNT_IP_CHECKSUM;
    return result;
  }

  // udp checksum over the pseudo-header
  if (read_be(bytes, udp + 6, 2) != 0) {
    uint32_t sum = ones_sum(bytes, ip + 12, 8, 0);
    sum += 17 + udp_len;
    sum = ones_sum(bytes, udp, udp_len, sum);
    if (sum != 0xFFFF) {
      result.cause = CNT_UDP_CHECKSUM;
      return result;
    }
  }

  result.src_ip = read_be(bytes, ip + 12, 4);
  result.dst_ip = read_be(bytes, ip + 16, 4);
  result.dst_port = uint16_t(read_be(bytes, udp + 2, 2));
  result.payload.assign(bytes.begin() + udp + 8, bytes.begin() + udp + udp_len);
  return result;
}

uint64_t widen32(uint32_t low, uint64_t frontier) {
  const __int128 span = __int128(1) << 32;
  __int128 target = frontier;
  __int128 base = (__int128(frontier) & ~(span - 1)) | low;
  __int128 best = -1;
  for (__int128 candidate : {base - span, base, base + span}) {
    if (candidate < 0) continue;
    if (best < 0) {
      best = candidate;
      continue;
    }
    __int128 distance = candidate > target ? candidate - target : target - candidate;
    __int128 best_distance = best > target ? best - target : target - best;
    if (distance < best_distance || (distance == best_distance && candidate > best))
      best = candidate;
  }
  return uint64_t(best);
}

Descriptor Descriptor::decode(const std::array<uint32_t, 8>& w) {
  Descriptor d{};
  d.seq_offset = w[0] & 0x3F;
  d.seq_64 = (w[0] >> 8) & 1;
  d.seq_big_endian = (w[0] >> 9) & 1;
  d.per_message = (w[0] >> 10) & 1;
  d.count_offset = (w[0] >> 16) & 0x3F;
  d.count_width = (w[0] >> 24) & 3;
  d.count_big_endian = (w[0] >> 26) & 1;
  d.hb_match = w[1] & 1;
  d.hb_count_zero = (w[1] >> 1) & 1;
  d.hb_offset = (w[1] >> 8) & 0x3F;
  d.hb_value = (w[1] >> 16) & 0xFF;
  d.hb_mask = (w[1] >> 24) & 0xFF;
  d.session_offset = w[2] & 0x3F;
  d.session_len = (w[2] >> 8) & 0x1F;
  d.first_msg_offset = w[3] & 0xFF;
  d.len_offset = (w[3] >> 8) & 0xFF;
  d.len_width = (w[3] >> 16) & 3;
  d.len_big_endian = (w[3] >> 18) & 1;
  d.len_adder = (w[3] >> 24) & 0xFF;
  d.last_applied_offset = w[4] & 0x3F;
  d.flag_offset = (w[4] >> 8) & 0x3F;
  d.begin_mask = (w[4] >> 16) & 0xFF;
  d.end_mask = (w[4] >> 24) & 0xFF;
  return d;
}

Descriptor::Snapshot Descriptor::snapshot_fields(const std::vector<uint8_t>& payload) const {
  Snapshot fields;
  unsigned width = seq_64 ? 8 : 4;
  if (last_applied_offset + width <= payload.size())
    fields.last_applied = read_field(payload, last_applied_offset, width, seq_big_endian);
  if (flag_offset < payload.size()) {
    fields.begin = (payload[flag_offset] & begin_mask) != 0;
    fields.end = (payload[flag_offset] & end_mask) != 0;
  }
  return fields;
}

ChannelConfig ChannelConfig::decode(const std::array<uint32_t, 8>& w) {
  ChannelConfig c{};
  c.enable = w[0] & 1;
  c.arb_mode = (w[0] >> 1) & 3;
  c.recovery_mode = (w[0] >> 3) & 3;
  c.halt_on_session = (w[0] >> 5) & 1;
  c.join_on_first = (w[0] >> 6) & 1;
  c.class_id = (w[0] >> 8) & 3;
  c.dest_stream = (w[0] >> 10) & 1;
  c.dest_ring = (w[0] >> 11) & 1;
  c.ring = (w[0] >> 12) & 0xF;
  c.recovery_session = (w[0] >> 16) & 0xF;
  c.live_desc = w[1] & 0x3F;
  c.reply_desc = (w[1] >> 8) & 0x3F;
  c.snapshot_desc = (w[1] >> 16) & 0x3F;
  c.quota_cells = w[2] & 0x3FFF;
  c.line_wait_us = w[3] & 0xFFFFFF;
  c.staleness_ns = w[4];
  c.gap_bound_us = w[5] & 0xFFFFFF;
  c.max_gap = w[6];
  c.first_seq = w[7];
  return c;
}

bool LookupKey::operator<(const LookupKey& other) const {
  if (src_ip != other.src_ip) return src_ip < other.src_ip;
  if (dst_ip != other.dst_ip) return dst_ip < other.dst_ip;
  if (dst_port != other.dst_port) return dst_port < other.dst_port;
  return port < other.port;
}

Model::Model(unsigned gap_records) : gap_records_(gap_records) {}

// register effects

void Model::csr_write(uint32_t addr, uint32_t data) {
  if (addr == 0x14) {
    irq_status &= ~data;
    if (data & 2) halted_channel = 0;
    return;
  }
  if (addr == 0x20) {
    watermark_ = data & 0x3FFF;
    return;
  }
  if (addr >= 0x40 && addr <= 0x4C) {
    lookup_key[(addr - 0x40) / 4] = data;
    return;
  }
  if (addr == 0x50) {
    LookupKey key{lookup_key[0], lookup_key[1], uint16_t(lookup_key[2] & 0xFFFF),
                  uint8_t((lookup_key[2] >> 16) & 7)};
    uint32_t value = lookup_key[3] & 0x301FF;
    unsigned op = data & 3;
    unsigned status = 0;
    auto found = lookup.find(key);
    if (op == 1) {
      if (found != lookup.end())
        status = 2;
      else if (lookup.size() >= 2048 + 8)
        status = 1;
      else
        lookup[key] = value;
    } else if (op == 2) {
      if (found == lookup.end())
        status = 3;
      else
        lookup.erase(found);
    } else if (op == 3) {
      if (found == lookup.end()) {
        status = 3;
      } else {
        value = found->second;
      }
    }
    lookup_result = status | (1u << 8);
    if (op == 3 && status == 0)
      lookup_result |= ((value & 0x1FF) << 16) | (((value >> 16) & 3) << 26);
    irq_status |= 4;
    return;
  }
  if (addr == 0x60) {
    int channel = data & 0x1FF;
    unsigned command = (data >> 16) & 3;
    if (command == 1) quiesce(channel);
    if (command == 2) {
      reset_channel(channel);
      ChannelState fresh;
      fresh.a_seen = state[channel].a_seen;
      fresh.b_seen = state[channel].b_seen;
      fresh.last_a_ns = state[channel].last_a_ns;
      fresh.last_b_ns = state[channel].last_b_ns;
      fresh.last_release_ns = state[channel].last_release_ns;
      state[channel] = fresh;
    }
    return;
  }
  if (addr >= 0x2000 && addr < 0x2000 + 0x40 * NUM_RINGS) {
    RingState& ring = rings[(addr - 0x2000) / 0x40];
    int ring_index = (addr - 0x2000) / 0x40;
    switch (addr & 0x3F) {
      case 0x08:
        ring.size_log2 = data & 0x1F;
        break;
      case 0x0C: {
        bool enable = data & 1;
        if (enable && !ring.enable) {
          ring.reserved = 0;
          ring.stopped = false;
        }
        if (!enable) ring.pending.clear();
        ring.enable = enable;
        break;
      }
      case 0x14:
        ring.consumer = data;
        ring_flush(ring_index);
        break;
      default:
        break;
    }
    return;
  }
  if (addr >= 0x8000 && addr < 0x8000 + 0x20 * NUM_DESCRIPTORS) {
    descriptor_words[(addr - 0x8000) / 0x20][(addr & 0x1F) / 4] = data;
    return;
  }
  if (addr >= 0x10000 && addr < 0x10000 + 0x20 * NUM_CHANNELS) {
    channel_words[(addr - 0x10000) / 0x20][(addr & 0x1F) / 4] = data;
    return;
  }
}

uint32_t Model::field_mask(uint32_t addr) const {
  static const uint32_t descriptor[8] = {0x073F073F, 0xFFFF3F03, 0x00001F3F, 0xFF07FFFF,
                                         0xFFFF3F3F, 0, 0, 0};
  static const uint32_t channel[8] = {0x000FFF7F, 0x003F3F3F, 0xFFFF3FFF, 0x00FFFFFF,
                                      0xFFFFFFFF, 0x00FFFFFF, 0xFFFFFFFF, 0xFFFFFFFF};
  static const uint32_t session[8] = {0x3F077F07, 0x033F033F, 0x00001F3F, 0xFFFFFFFF,
                                      0xFFFFFFFF, 0x00FFFFFF, 0, 0};
  unsigned word = (addr & 0x1F) / 4;
  if (addr >= 0x8000 && addr < 0x8000 + 0x20 * NUM_DESCRIPTORS) return descriptor[word];
  if (addr >= 0x10000 && addr < 0x10000 + 0x20 * NUM_CHANNELS) return channel[word];
  if (addr >= 0x3000 && addr < 0x3200) return session[word];
  if ((addr >= 0x3200 && addr < 0x4000) || (addr >= 0x4400 && addr < 0x5000)) return 0;
  if (addr >= 0x2000 && addr < 0x2000 + 0x40 * NUM_RINGS) {
    switch (addr & 0x3F) {
      case 0x08: return 0x1F;
      case 0x0C: return 0x1;
      case 0x20: return 0xFFFF;
      case 0x24: return 0xFFFFFF;
      default: return 0xFFFFFFFF;
    }
  }
  switch (addr) {
    case 0x0C: return 0;
    case 0x18: return 0x7;
    case 0x20: return 0x3FFF;
    case 0x48: return 0x7FFFF;
    case 0x4C: return 0x301FF;
    case 0x80: return 0x3;
    case 0x88: return 0xFFFF;
    default: return 0xFFFFFFFF;
  }
}

void Model::ring_stop(int ring) {
  rings[ring].stopped = true;
  rings[ring].pending.clear();
  irq_status |= 1;
}

// ingress

int Model::frame(int port, const std::vector<uint8_t>& bytes, bool fcs_bad, bool init_done,
                 uint64_t timestamp) {
  port_counter[port][CNT_FRAMES]++;
  int outcome;
  if (!init_done) {
    outcome = CNT_INIT_DISCARD;
    port_counter[port][outcome]++;
    return outcome;
  }
  ParsedFrame parsed = parse_frame(bytes, fcs_bad);
  if (parsed.cause >= 0) {
    port_counter[port][parsed.cause]++;
    return parsed.cause;
  }

  // lookup
  LookupKey key{parsed.src_ip, parsed.dst_ip, parsed.dst_port, uint8_t(port)};
  auto found = lookup.find(key);
  if (found == lookup.end()) {
    port_counter[port][CNT_LOOKUP_MISS]++;
    return CNT_LOOKUP_MISS;
  }
  Packet packet;
  packet.port = port;
  packet.channel = found->second & 0x1FF;
  packet.line = (found->second >> 16) & 3;
  packet.timestamp = timestamp;
  packet.payload = std::move(parsed.payload);
  ChannelConfig config = ChannelConfig::decode(channel_words[packet.channel]);
  if (!config.enable || state[packet.channel].halted) {
    port_counter[port][CNT_DISABLED]++;
    return CNT_DISABLED;
  }

  // descriptor
  unsigned desc_index = packet.line == LINE_RETRANS    ? config.reply_desc
                        : packet.line == LINE_SNAPSHOT ? config.snapshot_desc
                                                       : config.live_desc;
  Descriptor desc = Descriptor::decode(descriptor_words[desc_index]);
  const std::vector<uint8_t>& payload = packet.payload;
  size_t limit = std::min<size_t>(payload.size(), WINDOW);
  unsigned seq_width = desc.seq_64 ? 8 : 4;
  bool malformed = false;
  if (desc.seq_offset + seq_width > limit) malformed = true;
  if (desc.count_width > 1) malformed = true;
  unsigned count_width = desc.count_width + 1;
  if (desc.per_message && desc.count_offset + count_width > limit) malformed = true;
  if (desc.session_len > 16) malformed = true;
  if (desc.session_len > 0 && desc.session_offset + desc.session_len > limit) malformed = true;
  if (desc.hb_match && desc.hb_offset + 1 > limit) malformed = true;
  if (packet.line == LINE_SNAPSHOT) {
    if (desc.last_applied_offset + seq_width > limit) malformed = true;
    if (desc.flag_offset + 1 > limit) malformed = true;
  }
  if (desc.first_msg_offset > payload.size()) malformed = true;
  uint64_t seq_raw = 0;
  uint64_t count = 1;
  bool heartbeat = false;
  std::vector<uint8_t> session_id;
  if (!malformed) {
    seq_raw = read_field(payload, desc.seq_offset, seq_width, desc.seq_big_endian);
    if (desc.per_message)
      count = read_field(payload, desc.count_offset, count_width, desc.count_big_endian);
    heartbeat = (desc.per_message && desc.hb_count_zero && count == 0) ||
                (desc.hb_match && (payload[desc.hb_offset] & desc.hb_mask) == desc.hb_value);
    if (desc.per_message && count == 0 && !heartbeat) malformed = true;
    session_id.assign(payload.begin() + desc.session_offset,
                      payload.begin() + desc.session_offset + desc.session_len);
    if (packet.line == LINE_SNAPSHOT) {
      Descriptor::Snapshot fields = desc.snapshot_fields(payload);
      packet.last_applied_raw = fields.last_applied;
      packet.snapshot_begin = fields.begin;
      packet.snapshot_end = fields.end;
    }
  }
  if (malformed) {
    port_counter[port][CNT_MALFORMED]++;
    return CNT_MALFORMED;
  }

  int outcome_sequenced = sequence(packet, config, desc, seq_raw, count, heartbeat, session_id);
  port_counter[port][outcome_sequenced]++;
  return outcome_sequenced;
}

// sequencing

uint64_t Model::widen(const Descriptor& desc, uint64_t seq_raw, uint64_t frontier) const {
  return desc.seq_64 ? seq_raw : widen32(uint32_t(seq_raw), frontier);
}

void Model::start_session(int channel, const ChannelConfig& config, const Descriptor& desc,
                          const Packet& packet, uint64_t seq_raw,
                          const std::vector<uint8_t>& session_id) {
  ChannelState& st = state[channel];
  if (st.session) {
    st.previous_id = st.current_id;
    st.prev_valid = true;

    // the old session's gaps end as lost ranges ahead of the new session
    // the pipeline makes these ranges for the packet, so they carry its line, port and time
    while (!st.gaps.empty()) gap_to_marker(channel, 0, FLAG_SESSION_END, 0, &packet);
    release(channel);
    st.snapshot_active = false;
    expired_.erase(channel);
  }
  st.session = true;
  st.current_id = session_id;
  session_ids[channel].push_back(session_id);
  uint64_t first = config.first_seq;
  if (config.join_on_first) first = widen(desc, seq_raw, first);
  cover[st.prev_valid ? "restart" : "session"]++;
  st.frontier = first;
  st.high_mark = first;

  Record record;
  record.type = REC_SESSION_START;
  record.channel = uint16_t(channel);
  record.line_port = uint8_t(packet.line | (packet.port << 2));
  record.seq = first;
  record.timestamp = packet.timestamp;
  record.count = 0;
  emit(config, record);
}

int Model::sequence(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                    uint64_t seq_raw, uint64_t count, bool heartbeat,
                    const std::vector<uint8_t>& session_id) {
  int channel = packet.channel;
  ChannelState& st = state[channel];
  uint64_t* counters = channel_counter[channel];
  counters[CH_PACKETS_A + packet.line]++;

  // arrival times and skew
  bool a_fresh = st.a_seen && int64_t(packet.timestamp - st.last_a_ns) < int64_t(config.staleness_ns);
  if (packet.line == LINE_A || packet.line == LINE_B) {
    uint64_t first = widen(desc, seq_raw, st.frontier);
    bool is_a = packet.line == LINE_A;
    if (is_a && st.b_first_valid && st.b_first_seq == first) {
      st.skew_valid = true;
      st.skew_ns = int64_t(st.last_b_ns - packet.timestamp);
    } else if (!is_a && st.a_first_valid && st.a_first_seq == first) {
      st.skew_valid = true;
      st.skew_ns = int64_t(packet.timestamp - st.last_a_ns);
    }
    if (is_a) {
      st.a_seen = true;
      st.last_a_ns = packet.timestamp;
      st.a_first_valid = true;
      st.a_first_seq = first;
    } else {
      st.b_seen = true;
      st.last_b_ns = packet.timestamp;
      st.b_first_valid = true;
      st.b_first_seq = first;
    }
  }

  // line policy, ahead of the session check so that a refused line never restarts the channel
  bool gap_path = gap_records_ > 0;
  bool snapshot = packet.line == LINE_SNAPSHOT && gap_path &&
                  config.recovery_mode == RECOVERY_SNAPSHOT;
  bool b_fills = false;
  if (gap_path && packet.line == LINE_B && st.session && session_id == st.current_id) {
    uint64_t first = widen(desc, seq_raw, st.frontier);
    uint64_t end = desc.per_message ? first + count : first + 1;
    for (const Gap& gap : st.gaps)
      if (gap.end > first && gap.start < end) b_fills = true;
  }
  bool refused = (packet.line == LINE_B && config.arb_mode == 2) ||
                 (packet.line == LINE_B && config.arb_mode == 1 && a_fresh && !b_fills) ||
                 (packet.line == LINE_SNAPSHOT && !snapshot);
  if (packet.line == LINE_B && config.arb_mode == 1 && !a_fresh) cover["failover"]++;
  if (refused) {
    if (packet.line == LINE_SNAPSHOT && config.recovery_mode == RECOVERY_SNAPSHOT && !gap_path)
      unsupported.push_back("snapshot line sequencing needs the recovery engine");
    cover["line_policy"]++;
    return CNT_DROPPED;
  }
  if (snapshot) {
    // an all-zero session ID, as a descriptor without one gives, matches any session
    bool any_session = std::all_of(session_id.begin(), session_id.end(),
                                   [](uint8_t byte) { return byte == 0; });
    if (!st.session || (!any_session && session_id != st.current_id)) return CNT_DROPPED;
    uint64_t first = widen(desc, seq_raw, st.frontier);
    uint64_t end = desc.per_message ? first + count : first + 1;
    if (heartbeat) end = first;
    int outcome = snapshot_packet(packet, config, desc, first, end);
    // a heartbeat's flags act, and the packet itself carries nothing to deliver
    return heartbeat ? CNT_DROPPED : outcome;
  }

  // sessions
  if (!st.session) {
    start_session(channel, config, desc, packet, seq_raw, session_id);
  } else if (session_id != st.current_id) {
    if (st.prev_valid && session_id == st.previous_id) {
      never_duplicate[channel]++;
      cover["stale"]++;
      return CNT_DROPPED;
    }
    if (config.halt_on_session) {
      cover["halt"]++;
      st.halted = true;
      halted_channel = uint32_t(channel) | 0x80000000u;
      irq_status |= 2;
      return CNT_DISABLED;
    }
    start_session(channel, config, desc, packet, seq_raw, session_id);
  }

  uint64_t first = widen(desc, seq_raw, st.frontier);
  uint64_t end = desc.per_message ? first + count : first + 1;
  if (heartbeat) {
    end = first;
    never_duplicate[channel]++;
  }

  // the port arbiter may take two packets of a channel within a few cycles in either order,
  // which changes records only when both are new and one of them reveals a missing range
  bool fresh = !heartbeat && end > st.frontier;
  bool reveals = first > st.high_mark;
  if (!order_known && st.last_port >= 0 && st.last_port != packet.port &&
      now_ns_ < st.last_ns + 40 && st.last_first != first && fresh && st.last_fresh) {
    port_counters_inexact = true;
    if (reveals || st.last_reveals || !st.gaps.empty() || !st.held.empty())
      set_inexact(channel, "two packets on two ports within 16 cycles", DUPLICATE_ONE | GAP_ONE);
    else
      same_records_slack[channel]++;
  }
  st.last_port = packet.port;
  st.last_first = first;
  st.last_ns = now_ns_;
  st.last_fresh = fresh;
  st.last_reveals = reveals;
  if (!desc.seq_64 && first >> 32) cover["widened_above_2^32"]++;
  if (!desc.seq_64 && (first >> 32) != (st.frontier >> 32)) cover["wrap"]++;
  if (!heartbeat && keep_sources) {
    for (uint64_t seq = first; seq < end && seq - first < 4096; seq++)
      copies[{channel, seq}].push_back({uint8_t(packet.line | (packet.port << 2)), packet.timestamp});
    record_source(packet, desc, first, end - first);
  }
  if (gap_path) return sequence_gaps(packet, config, desc, first, end, heartbeat);

  // a missing range below the packet or the heartbeat
  if (first > st.high_mark) {
    uint64_t missing = first - st.high_mark;
    counters[CH_GAPS]++;
    mark_lost(packet, config, st.high_mark, first, 0);
    cover[heartbeat ? "heartbeat_gap" : "lost"]++;
    counters[CH_LOST] += missing;
    st.high_mark = first;
    st.frontier = first;
  }
  if (heartbeat) {
    cover["heartbeat"]++;
    return CNT_DROPPED;
  }

  if (end <= st.frontier) {
    cover["duplicate"]++;
    counters[CH_DUPLICATES]++;
    return CNT_DROPPED;
  }
  uint64_t skip = st.frontier > first ? st.frontier - first : 0;
  if (skip) cover["trim"]++;
  if (packet.line == LINE_RETRANS) cover["recovered"]++;
  deliver(packet, config, desc, first, end - first, skip);
  if (packet.line == LINE_RETRANS) counters[CH_RECOVERED] += end - first - skip;
  st.frontier = end;
  st.high_mark = end;
  return CNT_DELIVERED;
}

void Model::mark_lost(const Packet& packet, const ChannelConfig& config, uint64_t first,
                      uint64_t end, uint8_t flags) {
  Record record;
  record.type = REC_LOST;
  record.flags = flags;
  record.channel = uint16_t(packet.channel);
  record.line_port = uint8_t(packet.line | (packet.port << 2));
  record.seq = first;
  record.timestamp = packet.timestamp;
  record.count = end - first;
  emit(config, record);
}

// message walk

void Model::deliver(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                    uint64_t first, uint64_t count, uint64_t skip) {
  walk(packet, config, desc, first, count, skip, true);
}

void Model::record_source(const Packet& packet, const Descriptor& desc, uint64_t first,
                          uint64_t count) {
  ChannelConfig config{};
  walk(packet, config, desc, first, std::min<uint64_t>(count, 4096), 0, false);
}

void Model::walk(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                 uint64_t first, uint64_t count, uint64_t skip, bool emit_records) {
  const std::vector<uint8_t>& payload = packet.payload;
  uint8_t flags = packet.line == LINE_RETRANS    ? FLAG_RECOVERED
                  : packet.line == LINE_SNAPSHOT ? FLAG_SNAPSHOT
                                                 : 0;
  auto message = [&](uint64_t seq, size_t offset, size_t length) {
    if (!emit_records) {
      auto key = std::make_tuple(packet.channel, int(session_ids[packet.channel].size()) - 1, seq);
      if (!sources.count(key))
        sources[key].assign(payload.begin() + offset, payload.begin() + offset + length);
      return;
    }
    Record record;
    record.type = REC_MESSAGE;
    record.flags = flags;
    record.channel = uint16_t(packet.channel);
    record.line_port = uint8_t(packet.line | (packet.port << 2));
    record.length = uint16_t(length);
    record.seq = seq;
    record.timestamp = packet.timestamp;
    record.count = 1;
    record.message.assign(payload.begin() + offset, payload.begin() + offset + length);
    emit(config, record);
  };

  if (!desc.per_message) {
    if (count && skip == 0)
      message(first, desc.first_msg_offset, payload.size() - desc.first_msg_offset);
    return;
  }
  size_t position = desc.first_msg_offset;
  unsigned len_width = 1u << desc.len_width;
  for (uint64_t index = 0; index < count; index++) {
    bool ok = position + desc.len_offset + len_width <= payload.size();
    uint64_t length = 0;
    if (ok) {
      length = read_field(payload, position + desc.len_offset, len_width, desc.len_big_endian) +
               desc.len_adder;
      ok = length != 0 && length >= desc.len_offset + len_width &&
           position + length <= payload.size();
    }
    if (!ok) {
      if (!emit_records) return;
      uint64_t missing = std::max(index, skip);
      if (missing < count) mark_lost(packet, config, first + missing, first + count, FLAG_MALFORMED);
      cover["walk_overrun"]++;
      return;
    }
    if (index >= skip) message(first + index, position, size_t(length));
    position += length;
  }
}

// destinations

void Model::emit(const ChannelConfig& config, const Record& record) {
  if (config.dest_stream) stream[record.channel].push_back(record);
  if (config.dest_ring) ring_accept(config.ring, record);
}

bool Model::ring_fits(const RingState& ring, uint32_t slots) const {
  uint32_t capacity = (1u << ring.size_log2) / SLOT_BYTES;

  // A consumer past the reserved count has read records that the block made before the model,
  // as a timer may fire up to 1 us early, so those slots are free again.
  uint32_t used = int32_t(ring.reserved - ring.consumer) < 0 ? 0 : ring.reserved - ring.consumer;
  return used <= capacity && slots <= capacity - used;
}

void Model::ring_accept(int ring_index, const Record& record) {
  RingState& ring = rings[ring_index];
  if (!ring.enable || ring.stopped) {
    ring.dropped++;
    return;
  }

  // records still owed to the channel's previous ring go there first
  for (int other = 0; other < NUM_RINGS; other++) {
    auto owed = rings[other].pending.find(record.channel);
    if (other == ring_index || owed == rings[other].pending.end() || owed->second.empty()) continue;
    ring_flush(other);
    if (owed->second.empty()) continue;
    ring.dropped++;
    cover["ring_change_owed"]++;
    owe(owed->second, record);
    return;
  }

  // an overflow marker goes out as soon as one slot is free, so before the record and
  // again after a dropped record that needed more than the slot left
  ring_flush(ring_index);
  uint32_t slots = (RECORD_BYTES + record.length + SLOT_BYTES - 1) / SLOT_BYTES;
  std::vector<Record>& pending = ring.pending[record.channel];
  if (pending.empty() && ring_fits(ring, slots)) {
    ring_records[ring_index][record.channel].push_back(record);
    ring.reserved += slots;
    return;
  }
  ring.dropped++;
  cover["ring_full"]++;
  owe(pending, record);
  ring_flush(ring_index);
}

// At most three owed records: the range before a dropped session start, that start, and the
// range after it. A later dropped start replaces the owed start and the range behind it.
void Model::owe(std::vector<Record>& pending, const Record& record) {
  // snapshot messages lie outside the channel's sequence space, so only DROPPED counts them
  if (record.type == REC_MESSAGE && (record.flags & FLAG_SNAPSHOT)) {
    cover["ring_full_snapshot"]++;
    return;
  }
  Record marker;
  marker.channel = record.channel;
  marker.flags = FLAG_RING_OVERFLOW;
  if (record.type == REC_SESSION_START) {
    auto start = std::find_if(pending.begin(), pending.end(),
                              [](const Record& owed) { return owed.type == REC_SESSION_START; });
    if (start != pending.end()) cover["ring_full_session_replaced"]++;
    pending.erase(start, pending.end());
    marker.type = REC_SESSION_START;
    marker.seq = record.seq;
    pending.push_back(marker);
    cover["ring_full_session"]++;
  } else if (!pending.empty() && pending.back().type == REC_LOST) {
    pending.back().count = record.end() - pending.back().seq;
  } else {
    marker.type = REC_LOST;
    marker.seq = record.seq;
    marker.count = record.end() - record.seq;
    pending.push_back(marker);
  }
  if (pending.size() > 3)
    unsupported.push_back("channel " + std::to_string(record.channel) + " owes " +
                          std::to_string(pending.size()) + " ring records");
}

void Model::ring_flush(int ring_index) {
  RingState& ring = rings[ring_index];
  if (!ring.enable || ring.stopped) return;
  for (auto& [channel, pending] : ring.pending) {
    size_t written = 0;
    while (written < pending.size() && ring_fits(ring, 1)) {
      ring_records[ring_index][channel].push_back(pending[written++]);
      ring.reserved += 1;
    }
    pending.erase(pending.begin(), pending.begin() + written);
  }
}

// gap path

void Model::set_inexact(int channel, const std::string& reason, unsigned effect) {
  if (!inexact.count(channel)) inexact[channel] = reason;
  if (effect & DUPLICATE_ONE) duplicates_slack[channel]++;
  if (effect & GAP_ONE) gaps_slack[channel]++;
  if (effect & DUPLICATES_ANY) duplicates_unbounded.insert(channel);
  if (effect & GAPS_ANY) gaps_unbounded.insert(channel);
  port_counters_inexact = true;
  cover["timing_dependent"]++;
}

// A gap's one timer entry is for the earlier of its bound and the deadline that makes a range
// without a flag (the line wait in mark-lost mode, the end of a known retry schedule). Timers
// fire from 1 us early to 8 us late, so the flag is free only when the two lie within 9 us.
void Model::arm(int channel, const ChannelConfig& config, Gap& gap) const {
  uint64_t bound = gap.opened_ns + uint64_t(config.gap_bound_us) * 1000;
  bool plain = false;
  uint64_t plain_ns = 0;
  auto session = retry.find(int(config.recovery_session));
  if (config.recovery_mode == RECOVERY_MARK_LOST) {
    plain = true;
    plain_ns = gap.opened_ns + uint64_t(config.line_wait_us) * 1000;
    if (!config.gap_bound_us) bound = ~0ull;
  } else if (config.recovery_mode == RECOVERY_RETRANS && session != retry.end()) {
    plain = true;
    plain_ns = gap.opened_ns + (config.line_wait_us + session->second.give_up_us) * 1000;
    gap.margin_ns = 0;
  }
  gap.due_ns = plain && plain_ns <= bound ? plain_ns : bound;
  gap.due_flags = plain && plain_ns <= bound ? 0 : FLAG_GAP_BOUND;
  uint64_t apart = plain ? std::max(bound, plain_ns) - std::min(bound, plain_ns) : ~0ull;
  gap.due_flags_free = apart <= 9000 + timer_margin_ns ? FLAG_GAP_BOUND : 0;

  // a bound equal to the line wait, zero included, fires in the same window as it
  if (config.recovery_mode == RECOVERY_MARK_LOST && config.gap_bound_us == config.line_wait_us)
    gap.due_flags_free = FLAG_GAP_BOUND;
  auto override_us = deadline_override_us.find(channel);
  if (override_us != deadline_override_us.end()) {
    gap.due_ns = gap.opened_ns + override_us->second * 1000;
    gap.due_flags_free = FLAG_GAP_BOUND;
  }
}

uint64_t Model::lost_due_by(int channel, uint64_t ns) const {
  uint64_t lost = 0;
  for (const Gap& gap : state[channel].gaps)
    if (gap.due_ns <= ns) lost += gap.end - gap.start;
  return lost;
}

// a packet that meets a gap close to its timer may fill it in the block and not in the model
bool Model::timing_near(int channel, uint64_t first, uint64_t end) {
  if (timers_searched) return false;
  ChannelState& st = state[channel];
  for (const Gap& gap : st.gaps)
    if (gap.end > first && gap.start < end && gap.due_ns < now_ns_ + timer_margin_ns + gap.margin_ns) {
      set_inexact(channel, "a packet met a gap near its timer", DUPLICATE_ONE);
      return true;
    }
  auto& expired = expired_[channel];
  expired.erase(std::remove_if(expired.begin(), expired.end(),
                               [&](const std::pair<Gap, uint64_t>& e) {
                                 return e.second + 8000 + timer_margin_ns + e.first.margin_ns <
                                        now_ns_;
                               }),
                expired.end());
  for (auto& [gap, when] : expired)
    if (gap.end > first && gap.start < end &&
        now_ns_ < when + 8000 + timer_margin_ns + gap.margin_ns) {
      set_inexact(channel, "a packet met a gap just after its timer", DUPLICATE_ONE);
      return true;
    }
  return false;
}

unsigned Model::cells_of(const Packet& packet) {
  return unsigned((32 + packet.payload.size() + 255) / 256);
}

// the quota, the watermark and the buffer's 8,192 cells
bool Model::within_limits(const ChannelConfig& config, unsigned channel_cells,
                          unsigned block_cells) const {
  return channel_cells <= config.quota_cells && block_cells <= watermark_ && block_cells <= 8192;
}

bool Model::room(int channel, const ChannelConfig& config, unsigned cells) {
  ChannelState& st = state[channel];
  bool fits = within_limits(config, st.held_cells + cells, cells_held_ + cells);

  // cells freed by a recent release may still be held in the block
  unsigned recent = 0, recent_total = 0;
  for (auto& [chan, list] : freed_) {
    auto keep = std::remove_if(list.begin(), list.end(), [&](const std::pair<uint64_t, unsigned>& f) {
      return f.first + release_margin_ns < now_ns_;
    });
    list.erase(keep, list.end());
    for (auto& f : list) {
      recent_total += f.second;
      if (chan == channel) recent += f.second;
    }
  }
  bool fits_late = st.held_cells + recent + cells <= config.quota_cells &&
                   cells_held_ + recent_total + cells <= watermark_;
  if (fits != fits_late)
    set_inexact(channel, "a hold decided near the quota or watermark", DUPLICATES_ANY | GAP_ONE);
  if (!fits) cover["no_room"]++;
  return fits;
}

// room once the held packets from a sequence on are discarded
bool Model::fits_without(int channel, const ChannelConfig& config, unsigned cells,
                         uint64_t from) const {
  const ChannelState& st = state[channel];
  unsigned discarded = 0;
  for (auto it = st.held.lower_bound(from); it != st.held.end(); ++it)
    if (!it->second.lost) discarded += it->second.cells;
  return within_limits(config, st.held_cells - discarded + cells, cells_held_ - discarded + cells);
}

// the block may still be releasing, and then appends the packet, which needs room
void Model::direct_after_release(const Packet& packet, const ChannelConfig& config) {
  ChannelState& st = state[packet.channel];
  if (now_ns_ >= st.last_release_ns + release_margin_ns) return;
  port_counters_inexact = true;
  unsigned cells = cells_of(packet);
  unsigned recent = 0;
  for (auto& f : freed_[packet.channel])
    if (f.first + release_margin_ns >= now_ns_) recent += f.second;
  if (st.held_cells + recent + cells > config.quota_cells ||
      cells_held_ + recent + cells > watermark_)
    set_inexact(packet.channel, "a direct delivery near a release at the quota",
                DUPLICATES_ANY | GAP_ONE);
}

void Model::hold(const Packet& packet, const Descriptor& desc, uint64_t first, uint64_t count,
                 uint64_t skip) {
  ChannelState& st = state[packet.channel];
  unsigned cells = cells_of(packet);
  Held item;
  item.start = first + skip;
  item.end = first + count;
  item.packet = packet;
  item.desc = desc;
  item.first = first;
  item.count = count;
  item.cells = cells;
  st.held[item.start] = item;
  st.held_cells += cells;
  cells_held_ += cells;
  if (packet.line == LINE_RETRANS || packet.line == LINE_SNAPSHOT)
    channel_counter[packet.channel][CH_RECOVERED] += count - skip;
  cover["held"]++;
}

void Model::queue_lost(const Packet& packet, uint64_t first, uint64_t end, uint8_t flags,
                       bool control, bool origin_free, uint8_t flags_free) {
  ChannelState& st = state[packet.channel];
  Held item;
  item.lost = true;
  item.start = first;
  item.end = end;
  item.packet = packet;
  item.control = control;
  item.flags = flags;
  item.flags_free = flags_free;
  item.origin_free = origin_free;
  st.held[first] = item;
  if (control) controls_used_++;
}

void Model::close_gap(int channel, size_t index) {
  ChannelState& st = state[channel];
  st.gaps.erase(st.gaps.begin() + index);
  open_gaps_--;
  records_used_--;
}

void Model::gap_to_marker(int channel, size_t index, uint8_t flags, uint8_t flags_free,
                          const Packet* cause, bool timer) {
  ChannelState& st = state[channel];
  Gap gap = st.gaps[index];
  Packet origin;
  origin.channel = channel;
  origin.port = cause ? cause->port : 0;
  origin.line = cause ? cause->line : 0;
  origin.timestamp = cause ? cause->timestamp : 0;
  queue_lost(origin, gap.start, gap.end, flags, false, cause == nullptr, flags_free);
  if (timer) {
    Held& item = st.held[gap.start];
    item.due_ns = gap.due_ns;
    item.opener_line_port = gap.opener_line_port;
    item.opener_ns = gap.opener_ns;
    timer_lost[channel].push_back({gap.due_ns, gap.end - gap.start});
    expired_[channel].push_back({gap, now_ns_});
  }
  st.gaps.erase(st.gaps.begin() + index);
  open_gaps_--;
  channel_counter[channel][CH_LOST] += gap.end - gap.start;
  cover["gap_marker"]++;
}

void Model::discard_behind(int channel, uint64_t from, uint64_t to) {
  ChannelState& st = state[channel];
  for (auto it = st.held.lower_bound(from); it != st.held.end() && it->first < to;) {
    Held& item = it->second;

    // discarded data makes no record, so its ranges leave LOST and its replies RECOVERED
    if (item.lost) {
      if (item.control) controls_used_--;
      else records_used_--;
      channel_counter[channel][CH_LOST] -= item.end - item.start;
      cover["discard_lost"]++;
    } else {
      st.held_cells -= item.cells;
      cells_held_ -= item.cells;
      if (item.packet.line == LINE_RETRANS || item.packet.line == LINE_SNAPSHOT) {
        channel_counter[channel][CH_RECOVERED] -= item.end - item.start;
        cover["discard_recovered"]++;
      }
    }
    cover["discard"]++;
    it = st.held.erase(it);
  }
}

// every sequence of the range above E lies in a queued lost range
bool Model::inside_lost(int channel, uint64_t first, uint64_t end) const {
  const ChannelState& st = state[channel];
  uint64_t seq = std::max(first, st.frontier);
  for (auto& [start, item] : st.held) {
    if (seq >= end) break;
    if (item.end <= seq) continue;
    if (start > seq || !item.lost) return false;
    seq = item.end;
  }
  return seq >= end;
}

void Model::release(int channel) {
  ChannelState& st = state[channel];
  ChannelConfig config = ChannelConfig::decode(channel_words[channel]);
  bool released = false;
  while (!st.held.empty()) {
    if (!st.gaps.empty() && st.gaps.front().start <= st.frontier) break;
    auto it = st.held.begin();
    Held item = it->second;
    if (item.start > st.frontier) break;
    st.held.erase(it);
    if (item.lost) {
      if (item.control) controls_used_--;
      else records_used_--;
    } else {
      st.held_cells -= item.cells;
      cells_held_ -= item.cells;
      freed_[channel].push_back({now_ns_, item.cells});
    }

    // a queued range that a snapshot end has passed keeps in LOST only what it still records
    if (item.lost && item.start < st.frontier) {
      channel_counter[channel][CH_LOST] -= std::min(item.end, st.frontier) - item.start;
      cover["lost_trimmed"]++;
    }

    // and trimmed messages of a held recovery-line packet leave RECOVERED
    bool recovery_line = item.packet.line == LINE_RETRANS || item.packet.line == LINE_SNAPSHOT;
    if (!item.lost && recovery_line && item.start < st.frontier) {
      channel_counter[channel][CH_RECOVERED] -= std::min(item.end, st.frontier) - item.start;
      cover["recovered_trimmed"]++;
    }
    if (item.end <= st.frontier) continue;

    // data below E, as after a snapshot, is trimmed at release
    uint64_t from = std::max(item.start, st.frontier);
    if (item.lost) {
      Record record;
      record.type = REC_LOST;
      record.flags = item.flags;
      record.flags_free = item.flags_free;
      record.origin_free = item.origin_free;
      record.channel = uint16_t(channel);
      record.line_port = uint8_t(item.packet.line | (item.packet.port << 2));
      record.seq = from;
      record.timestamp = item.packet.timestamp;
      record.count = item.end - from;
      record.due_ns = item.due_ns;
      record.opener_line_port = item.opener_line_port;
      record.opener_ns = item.opener_ns;
      emit(config, record);
    } else {
      walk(item.packet, config, item.desc, item.first, item.count, from - item.first, true);
    }
    st.frontier = item.end;
    released = true;
  }
  if (released) st.last_release_ns = now_ns_;
  if (st.gaps.empty() && st.held.empty() && st.frontier != st.high_mark) {
    unsupported.push_back("model: channel " + std::to_string(channel) + " has E " +
                          std::to_string(st.frontier) + " and H " + std::to_string(st.high_mark) +
                          " with nothing open");
    st.frontier = st.high_mark;
  }
}

bool Model::open_missing(const Packet& packet, const ChannelConfig& config, uint64_t first,
                         uint64_t end, bool limited) {
  int channel = packet.channel;
  ChannelState& st = state[channel];
  uint64_t width = end - first;
  uint64_t* counters = channel_counter[channel];

  // too wide, lost at once, behind the last gap while one is open
  if ((limited && width > config.max_gap) || (st.gaps.empty() && records_used_ >= gap_records_)) {
    if (st.gaps.empty() && st.held.empty()) {
      mark_lost(packet, config, first, end, 0);
      counters[CH_LOST] += width;
      st.frontier = end;
      st.high_mark = end;
      cover["lost"]++;
      return true;
    }
    if (controls_used_ >= 64) {
      cover["control_pool_empty"]++;
      return false;
    }
    queue_lost(packet, first, end, 0, true, false, 0);
    counters[CH_LOST] += width;
    st.high_mark = end;
    cover["lost_behind_gap"]++;
    return true;
  }

  // the block's timer fires from 1 us before to 8 us after the model's, so with four gaps open
  // one may already be gone there and the block opens where the model merges, and with three
  // open one that the model closed may still be open there and the block merges
  bool near = false;
  if (st.gaps.size() == 4)
    for (const Gap& other : st.gaps)
      if (other.due_ns < now_ns_ + timer_margin_ns + other.margin_ns + 1000) near = true;
  if (st.gaps.size() == 3)
    for (auto& [other, when] : expired_[channel])
      if (when + timer_margin_ns + other.margin_ns + 8000 > now_ns_) near = true;
  if (near)
    set_inexact(channel, "a gap opened or merged near another gap's timer",
                DUPLICATES_ANY | GAPS_ANY);

  if (records_used_ < gap_records_ && st.gaps.size() < 4) {
    Gap gap;
    gap.start = first;
    gap.end = end;
    gap.opened_ns = now_ns_;
    gap.opener_line_port = uint8_t(packet.line | (packet.port << 2));
    gap.opener_ns = packet.timestamp;
    arm(channel, config, gap);
    st.gaps.push_back(gap);
    records_used_++;
    open_gaps_++;
    st.high_mark = end;
    opened.push_back({channel, first, end, now_ns_,
                      now_ns_ + uint64_t(config.gap_bound_us) * 1000});
    missing_history[channel].push_back({first, end});
    cover["gap_open"]++;
    return true;
  }

  // no record or a fifth gap, merged into the last gap and its segment discarded, which is
  // then missing again
  Gap& last = st.gaps.back();
  discard_behind(channel, last.end);
  missing_history[channel].push_back({last.end, end});
  last.end = end;
  st.high_mark = end;
  cover["gap_merge"]++;
  return true;
}

int Model::sequence_gaps(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                         uint64_t first, uint64_t end, bool heartbeat) {
  int channel = packet.channel;
  ChannelState& st = state[channel];
  uint64_t* counters = channel_counter[channel];

  if (heartbeat) {
    if (first > st.high_mark) {
      cover["heartbeat_gap"]++;
      if (open_missing(packet, config, st.high_mark, first, true)) {
        counters[CH_GAPS]++;
        release(channel);
      }
    }
    cover["heartbeat"]++;
    return CNT_DROPPED;
  }
  timing_near(channel, first, end);

  // the first gap that the packet overlaps, else the range from H on
  size_t index = 0;
  while (index < st.gaps.size() && !(st.gaps[index].end > first && st.gaps[index].start < end))
    index++;
  if (index == st.gaps.size()) {
    if (end <= st.high_mark) {
      if (end > st.frontier)
        cover[inside_lost(channel, first, end) ? "duplicate_queued_lost" : "duplicate_held"]++;
      cover["duplicate"]++;
      counters[CH_DUPLICATES]++;
      return CNT_DROPPED;
    }
    bool reveals = first > st.high_mark;
    bool lost_at_once = reveals && (first - st.high_mark > config.max_gap ||
                                    (st.gaps.empty() && records_used_ >= gap_records_));
    bool direct = st.gaps.empty() && st.held.empty() && (!reveals || lost_at_once);

    // Room is counted before the missing range below the packet is opened or merged. The
    // interface fixes that order only for a run, so a packet that fits once its merge has
    // discarded the last gap's held segment may be held or refused.
    if (!direct) {
      unsigned cells = cells_of(packet);
      bool fits = room(channel, config, cells);
      bool merges = reveals && !lost_at_once && !st.gaps.empty() &&
                    (st.gaps.size() >= 4 || records_used_ >= gap_records_);
      if (!fits && merges && fits_without(channel, config, cells, st.gaps.back().end))
        set_inexact(channel, "a packet that fits only once its merge has discarded held data",
                    DUPLICATES_ANY);
      if (!fits) {
        refuse_above(packet, config, first, end);
        return CNT_DROPPED;
      }
    }

    // a packet dropped for lack of a control element leaves GAPS as it was
    if (reveals) {
      if (!open_missing(packet, config, st.high_mark, first, true)) return CNT_DROPPED;
      counters[CH_GAPS]++;
    }
    uint64_t start = std::max(first, st.high_mark);
    if (direct) {
      if (start > first) cover["trim"]++;
      if (packet.line == LINE_RETRANS) cover["recovered"]++;
      direct_after_release(packet, config);
      deliver(packet, config, desc, first, end - first, start - first);
      if (packet.line == LINE_RETRANS) counters[CH_RECOVERED] += end - start;
      st.frontier = end;
      st.high_mark = end;
      return CNT_DELIVERED;
    }
    hold(packet, desc, first, end - first, start - first);
    st.high_mark = end;
    return CNT_HELD;
  }

  Gap& gap = st.gaps[index];
  uint64_t segment_end = index + 1 < st.gaps.size() ? st.gaps[index + 1].start : st.high_mark;
  if (end > gap.end && end >= segment_end) return fill_gaps(packet, config, desc, first, end, index);

  uint64_t start = std::max(first, gap.start);
  uint64_t stop = std::min(end, gap.end);
  if (start > first) cover["trim"]++;
  if (packet.line == LINE_RETRANS) cover["recovered"]++;
  if (start == st.frontier && index == 0 && st.held.lower_bound(0) == st.held.lower_bound(start)) {
    direct_after_release(packet, config);
    deliver(packet, config, desc, first, stop - first, start - first);
    if (packet.line == LINE_RETRANS || packet.line == LINE_SNAPSHOT)
      counters[CH_RECOVERED] += stop - start;
    st.frontier = stop;
    gap.start = stop;
    cover["gap_fill_direct"]++;
    if (gap.start == gap.end) close_gap(channel, 0);
    release(channel);
    return CNT_DELIVERED;
  }
  bool split = start > gap.start && stop < gap.end;
  if (split && (records_used_ >= gap_records_ || st.gaps.size() >= 4)) {
    cover["split_no_record"]++;
    return CNT_DROPPED;
  }
  if (!room(channel, config, cells_of(packet))) return CNT_DROPPED;
  hold(packet, desc, first, stop - first, start - first);
  if (split) {
    Gap upper = gap;
    upper.start = stop;
    gap.end = start;
    st.gaps.insert(st.gaps.begin() + index + 1, upper);
    records_used_++;
    open_gaps_++;
    cover["gap_split"]++;
  } else if (start == gap.start && stop == gap.end) {
    close_gap(channel, index);
    cover["gap_fill"]++;
  } else if (start == gap.start) {
    gap.start = stop;
  } else {
    gap.end = start;
  }
  return CNT_HELD;
}

// H moves to the end of a refused packet. Above H the missing range is counted and its gap or
// merge also takes the packet. At or below H the last gap takes [H, e) when it ends at H, and
// otherwise [H, e) is covered as a missing range without max_gap. A channel that already depends
// on timing may have other gaps in the block, so each refusal keeps its slack.
void Model::refuse_above(const Packet& packet, const ChannelConfig& config, uint64_t first,
                         uint64_t end) {
  int channel = packet.channel;
  ChannelState& st = state[channel];
  if (inexact.count(channel))
    set_inexact(channel, "a packet refused for room", DUPLICATES_ANY | GAP_ONE);

  if (first > st.high_mark) {
    if (first - st.high_mark > config.max_gap ||
        (st.gaps.empty() && records_used_ >= gap_records_)) {
      cover["no_room_kept"]++;
      return;
    }
    channel_counter[channel][CH_GAPS]++;
    open_missing(packet, config, st.high_mark, end, false);
    cover["no_room_gap"]++;
    return;
  }
  if (end <= st.high_mark) return;
  if (!st.gaps.empty() && st.gaps.back().end == st.high_mark) {
    missing_history[channel].push_back({st.high_mark, end});
    st.gaps.back().end = end;
    st.high_mark = end;
    cover["no_room_extend"]++;
    return;
  }
  if (open_missing(packet, config, st.high_mark, end, false)) cover["no_room_cover"]++;
}

// A packet that covers the held segment behind the gap it overlaps runs on into the next gap, or
// above H behind the last gap. It takes the place of every segment that it covers whole, and
// stops at the first segment that it covers in part, whose held data then leaves as it is.
int Model::fill_gaps(const Packet& packet, const ChannelConfig& config, const Descriptor& desc,
                     uint64_t first, uint64_t end, size_t index) {
  int channel = packet.channel;
  ChannelState& st = state[channel];
  uint64_t* counters = channel_counter[channel];
  cover["fill_beyond_gap"]++;

  // kept range and the segments it replaces
  uint64_t kept_start = std::max(first, st.gaps[index].start);
  uint64_t kept_end = st.gaps[index].end;
  uint64_t replaced_end = kept_end;
  for (size_t i = index; i < st.gaps.size(); i++) {
    bool last = i + 1 == st.gaps.size();
    uint64_t segment_end = last ? st.high_mark : st.gaps[i + 1].start;
    if (end < segment_end) break;
    replaced_end = segment_end;
    kept_end = last ? end : std::min(end, st.gaps[i + 1].end);
  }
  bool recovered = packet.line == LINE_RETRANS || packet.line == LINE_SNAPSHOT;
  bool direct = kept_start == st.frontier &&
                st.held.lower_bound(0) == st.held.lower_bound(kept_start);
  unsigned cells = cells_of(packet);

  // room is counted with the replaced segments still held, and a refusal keeps them
  if (!direct && !room(channel, config, cells)) {
    cover["no_room_run"]++;
    refuse_above(packet, config, first, end);
    return CNT_DROPPED;
  }
  if (st.held.lower_bound(st.gaps[index].end) != st.held.lower_bound(replaced_end))
    cover["fill_over_held"]++;
  if (kept_end > st.high_mark) cover["fill_above_h"]++;

  // the interface does not say whether such a packet counts as delivered or held
  port_counters_inexact = true;
  discard_behind(channel, st.gaps[index].end, replaced_end);

  // gaps under the kept range
  for (size_t i = st.gaps.size(); i-- > index;) {
    Gap& gap = st.gaps[i];
    if (gap.end <= kept_start || gap.start >= kept_end) continue;
    if (kept_start <= gap.start && kept_end >= gap.end)
      close_gap(channel, i);
    else if (kept_start <= gap.start)
      gap.start = kept_end;
    else
      gap.end = kept_start;
  }
  st.high_mark = std::max(st.high_mark, kept_end);
  if (recovered) counters[CH_RECOVERED] += kept_end - kept_start;

  if (direct) {
    direct_after_release(packet, config);
    deliver(packet, config, desc, first, kept_end - first, kept_start - first);
    st.frontier = kept_end;
    release(channel);
    return CNT_DELIVERED;
  }
  Held item;
  item.start = kept_start;
  item.end = kept_end;
  item.packet = packet;
  item.desc = desc;
  item.first = first;
  item.count = kept_end - first;
  item.cells = cells;
  st.held[item.start] = item;
  st.held_cells += cells;
  cells_held_ += cells;
  cover["held"]++;
  release(channel);
  return CNT_HELD;
}

int Model::snapshot_packet(const Packet& packet, const ChannelConfig& config,
                           const Descriptor& desc, uint64_t first, uint64_t end) {
  int channel = packet.channel;
  ChannelState& st = state[channel];
  if (packet.snapshot_begin) {
    // only a gap past its line wait takes a snapshot, and that timer fires from 1 us early
    // to 8 us late
    bool recovering = false, near = false;
    for (const Gap& gap : st.gaps) {
      uint64_t wait_ns = gap.opened_ns + uint64_t(config.line_wait_us) * 1000;
      if (now_ns_ >= wait_ns + 8000 + timer_margin_ns) recovering = true;
      else if (now_ns_ + 1000 + timer_margin_ns >= wait_ns) near = true;
    }
    if (!recovering && near)
      set_inexact(channel, "a snapshot began near a line wait", DUPLICATES_ANY | GAPS_ANY);
    if (!recovering && !near) {
      cover["snapshot_early"]++;
      st.snapshot_active = false;
      return CNT_DROPPED;
    }
    uint64_t last = widen(desc, packet.last_applied_raw, st.frontier);
    if (last + 1 <= st.frontier) {
      cover["snapshot_stale"]++;
      st.snapshot_active = false;
      return CNT_DROPPED;
    }
    if (last >= st.high_mark) cover["snapshot_above_h"]++;
    st.snapshot_active = true;
    st.snapshot_last = last;
  }
  if (!st.snapshot_active) return CNT_DROPPED;

  // snapshot messages leave at the frontier, flagged, ahead of what the snapshot covers, and
  // go through the release queue while the block may still be releasing
  if (now_ns_ < st.last_release_ns + release_margin_ns) port_counters_inexact = true;
  if (end > first) {
    deliver(packet, config, desc, first, end - first, 0);
    channel_counter[channel][CH_RECOVERED] += end - first;
  }
  if (!packet.snapshot_end) return CNT_DELIVERED;
  st.snapshot_active = false;
  uint64_t covered = st.snapshot_last + 1;
  if (covered <= st.frontier) {
    cover["snapshot_end_unchanged"]++;
    return CNT_DELIVERED;
  }
  cover["snapshot_covered"]++;
  for (size_t i = 0; i < st.gaps.size();) {
    if (st.gaps[i].end <= covered) {
      close_gap(channel, i);
    } else {
      if (st.gaps[i].start < covered) st.gaps[i].start = covered;
      i++;
    }
  }
  mark_lost(packet, config, st.frontier, covered, FLAG_SNAPSHOT_COVERED);
  channel_counter[channel][CH_LOST] += covered - st.frontier;
  st.frontier = covered;
  st.high_mark = std::max(st.high_mark, covered);
  release(channel);
  return CNT_DELIVERED;
}

void Model::advance(uint64_t now_ns) {
  now_ns_ = std::max(now_ns_, now_ns);
  if (!open_gaps_) return;
  for (int channel = 0; channel < NUM_CHANNELS; channel++) {
    ChannelState& st = state[channel];
    if (st.gaps.empty()) continue;
    bool changed = false;
    for (size_t i = 0; i < st.gaps.size();) {
      if (st.gaps[i].due_ns <= now_ns_ && !(hold_expiry && hold_expiry(*this, channel, st.gaps[i]))) {
        gap_to_marker(channel, i, st.gaps[i].due_flags, st.gaps[i].due_flags_free, nullptr, true);
        changed = true;
      } else {
        i++;
      }
    }
    if (changed) release(channel);
  }
}

void Model::expire(int channel, size_t index) {
  const Gap& gap = state[channel].gaps[index];
  gap_to_marker(channel, index, gap.due_flags, gap.due_flags_free, nullptr, true);
  release(channel);
}

void Model::quiesce(int channel) {
  ChannelState& st = state[channel];
  while (!st.gaps.empty()) gap_to_marker(channel, 0, 0, FLAG_QUIESCE | FLAG_GAP_BOUND);
  release(channel);
  st.snapshot_active = false;
}

void Model::reset_channel(int channel) {
  ChannelState& st = state[channel];

  // the session ends as at a session change, but no packet is behind these ranges
  Packet none{};
  none.channel = channel;
  while (!st.gaps.empty()) gap_to_marker(channel, 0, FLAG_SESSION_END, 0, &none);
  release(channel);
  if (!st.held.empty()) {
    unsupported.push_back("model: channel " + std::to_string(channel) +
                          " holds data after its reset-state release");
    discard_behind(channel, 0);
  }
  expired_.erase(channel);
}

bool Model::was_missing(int channel, uint64_t first, uint64_t end) const {
  auto it = missing_history.find(channel);
  if (it == missing_history.end()) return false;
  for (uint64_t seq = first; seq < end;) {
    bool found = false;
    for (auto& [from, to] : it->second)
      if (from <= seq && seq < to) {
        seq = to;
        found = true;
        break;
      }
    if (!found) return false;
  }
  return true;
}

bool Model::packet_range(int channel, int line, const std::vector<uint8_t>& payload,
                         uint64_t* first, uint64_t* end, bool* begin, bool* finish) const {
  ChannelConfig config = ChannelConfig::decode(channel_words[channel]);
  unsigned index = line == LINE_RETRANS    ? config.reply_desc
                   : line == LINE_SNAPSHOT ? config.snapshot_desc
                                           : config.live_desc;
  Descriptor desc = Descriptor::decode(descriptor_words[index]);
  unsigned width = desc.seq_64 ? 8 : 4;
  unsigned count_width = desc.count_width + 1;
  if (desc.seq_offset + width > payload.size()) return false;
  if (desc.per_message && desc.count_offset + count_width > payload.size()) return false;
  uint64_t raw = read_field(payload, desc.seq_offset, width, desc.seq_big_endian);
  *first = desc.seq_64 ? raw : widen32(uint32_t(raw), state[channel].frontier);
  uint64_t count =
      desc.per_message ? read_field(payload, desc.count_offset, count_width, desc.count_big_endian) : 1;
  *end = *first + count;
  Descriptor::Snapshot fields = desc.snapshot_fields(payload);
  if (begin) *begin = fields.begin;
  if (finish) *finish = fields.end;
  return true;
}

}  // namespace dfh
