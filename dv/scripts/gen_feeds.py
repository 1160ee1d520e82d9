#!/usr/bin/env python3
import argparse
import random
import shutil
import struct
import sys
import traceback
from pathlib import Path

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import RawPcapWriter

CLOCK_MHZ = 384
US = CLOCK_MHZ
MIN_FRAME = 60
LINE_A, LINE_B, LINE_RETRANS, LINE_SNAPSHOT = 0, 1, 2, 3
ARB_FIRST, ARB_A_PRIMARY, ARB_SINGLE = 0, 1, 2
RECOVERY_LOST, RECOVERY_RETRANS, RECOVERY_SNAPSHOT = 0, 1, 2
# max_gap that marks every missing range lost at once, with or without a gap-record pool
LOST_AT_ONCE = 0
FLAG_COVERED, FLAG_GAP_BOUND, FLAG_SESSION_END, FLAG_QUIESCE = 0x04, 0x20, 0x40, 0x80

# framing descriptors, fields as in the descriptor table
FORMATS = {
    "mold": dict(seq_offset=10, seq_64=1, seq_big_endian=1, per_message=1, count_offset=18,
                 count_width=1, count_big_endian=1, hb_count_zero=1, session_offset=0,
                 session_len=10, first_msg_offset=20, len_offset=0, len_width=1,
                 len_big_endian=1, len_adder=2),
    "pp32le": dict(seq_offset=0, hb_match=1, hb_offset=4, hb_value=0x80, hb_mask=0x80,
                   first_msg_offset=5),
    "pm32be": dict(session_offset=0, session_len=4, seq_offset=4, seq_big_endian=1,
                   per_message=1, count_offset=8, count_width=0, hb_count_zero=1,
                   first_msg_offset=9, len_offset=1, len_width=0, len_adder=0),
    "pp64le": dict(session_offset=0, session_len=2, seq_offset=2, seq_64=1, hb_match=1,
                   hb_offset=10, hb_value=0xE0, hb_mask=0xF0, first_msg_offset=10),
    "pm64le": dict(seq_offset=0, seq_64=1, per_message=1, count_offset=8, count_width=1,
                   hb_count_zero=1, first_msg_offset=10, len_offset=0, len_width=1,
                   len_adder=0),
    "pp32be": dict(seq_offset=0, seq_big_endian=1, first_msg_offset=4),
    "moldle": dict(seq_offset=10, seq_64=1, per_message=1, count_offset=18, count_width=1,
                   hb_count_zero=1, session_offset=0, session_len=10, first_msg_offset=20,
                   len_offset=0, len_width=1, len_adder=2),
}

# snapshot line, kept apart so that tests drawing from FORMATS keep their draws
SNAPSHOT_FORMATS = {
    "snap64le": dict(seq_offset=0, seq_64=1, per_message=1, last_applied_offset=8,
                     flag_offset=16, begin_mask=0x01, end_mask=0x02, count_offset=17,
                     count_width=1, first_msg_offset=19, len_offset=0, len_width=1),
    "snap64be": dict(seq_offset=0, seq_64=1, seq_big_endian=1, per_message=1, count_offset=8,
                     count_width=1, count_big_endian=1, hb_count_zero=1, last_applied_offset=12,
                     flag_offset=20, begin_mask=0x01, end_mask=0x02, first_msg_offset=24,
                     len_offset=0, len_width=1, len_big_endian=1),
}
SNAPSHOT_BEGIN, SNAPSHOT_END = 0x01, 0x02


# per-packet 8-byte little-endian, per-message 8-byte big-endian with 2-byte lengths, and
# per-packet 4-byte big-endian with a 4-byte session ID, also kept apart from FORMATS
PLAIN_FORMATS = {
    "p64le": dict(seq_offset=0, seq_64=1, first_msg_offset=8),
    "m64be": dict(seq_offset=0, seq_64=1, seq_big_endian=1, per_message=1, count_offset=8,
                  count_width=1, count_big_endian=1, hb_count_zero=1, first_msg_offset=12,
                  len_offset=0, len_width=1, len_big_endian=1, len_adder=0),
    "s32be": dict(seq_offset=4, seq_big_endian=1, session_offset=8, session_len=4,
                  first_msg_offset=12),
}


def format_fields(name):
    for table in (FORMATS, SNAPSHOT_FORMATS, PLAIN_FORMATS):
        if name in table:
            return table[name]
    raise KeyError(name)


def descriptor_words(f):
    g = lambda name: int(f.get(name, 0))
    return [
        g("seq_offset") | g("seq_64") << 8 | g("seq_big_endian") << 9 | g("per_message") << 10
        | g("count_offset") << 16 | g("count_width") << 24 | g("count_big_endian") << 26,
        g("hb_match") | g("hb_count_zero") << 1 | g("hb_offset") << 8 | g("hb_value") << 16
        | g("hb_mask") << 24,
        g("session_offset") | g("session_len") << 8,
        g("first_msg_offset") | g("len_offset") << 8 | g("len_width") << 16
        | g("len_big_endian") << 18 | g("len_adder") << 24,
        g("last_applied_offset") | g("flag_offset") << 8 | g("begin_mask") << 16
        | g("end_mask") << 24,
        0, 0, 0,
    ]


def channel_words(enable=1, arb=ARB_FIRST, recovery=0, halt=0, join=0, klass=0, stream=1,
                  to_ring=0, ring=0, session=0, live=0, reply=0, snapshot=0, quota=0,
                  line_wait=0, staleness=0, gap_bound=0, max_gap=0xFFFFFFFF, first_seq=1,
                  reply_port=0):
    return [
        enable | arb << 1 | recovery << 3 | halt << 5 | join << 6 | klass << 8 | stream << 10
        | to_ring << 11 | ring << 12 | session << 16,
        live | reply << 8 | snapshot << 16,
        quota | reply_port << 16, line_wait, staleness, gap_bound, max_gap & 0xFFFFFFFF,
        first_seq & 0xFFFFFFFF,
    ]


def message_body(channel, seq, rng_range):
    rng = random.Random(channel * 1000003 + seq)
    low, high = rng_range
    return bytes(rng.randrange(256) for _ in range(rng.randint(low, high)))


class Format:
    def __init__(self, name):
        self.name = name
        self.f = format_fields(name)
        self.per_message = bool(self.f.get("per_message"))

    def message(self, channel, seq, sizes):
        body = message_body(channel, seq, sizes)
        n = self.name
        if n == "mold":
            return struct.pack(">H", len(body)) + body
        if n == "moldle":
            return struct.pack("<H", len(body)) + body
        if n == "pm32be":
            body = body[:253]
            return bytes([0x41, len(body) + 2]) + body
        if n in ("pm64le", "snap64le"):
            return struct.pack("<H", len(body) + 2) + body
        if n in ("m64be", "snap64be"):
            return struct.pack(">H", len(body) + 2) + body
        if n == "pp64le" and body and (body[0] & 0xF0) == 0xE0:
            body = bytes([body[0] ^ 0x80]) + body[1:]
        return body

    def payload(self, seq, messages, session=b"", heartbeat=False, count=None, last_applied=0,
                flags=0):
        n = self.name
        count = len(messages) if count is None else count
        body = b"".join(messages)
        seq64 = seq & (2**64 - 1)
        if n == "mold":
            return session.ljust(10, b" ")[:10] + struct.pack(">QH", seq64, count) + body
        if n == "moldle":
            return session.ljust(10, b" ")[:10] + struct.pack("<QH", seq64, count) + body
        # the pattern bytes carry noise outside their mask
        noise = random.Random(seq).randrange(256)
        if n == "pp32le":
            flag = 0x80 | noise if heartbeat else noise & 0x7F
            return struct.pack("<IB", seq & 0xFFFFFFFF, flag) + body
        if n == "pm32be":
            return session.ljust(4, b"\0")[:4] + struct.pack(">IB", seq & 0xFFFFFFFF, count) + body
        if n == "pp64le":
            tail = bytes([0xE0 | noise & 0x0F]) if heartbeat else body
            return session.ljust(2, b"\0")[:2] + struct.pack("<Q", seq64) + tail
        if n == "pm64le":
            return struct.pack("<QH", seq64, count) + body
        if n == "pp32be":
            return struct.pack(">I", seq & 0xFFFFFFFF) + body
        if n == "snap64le":
            return struct.pack("<QQBH", seq64, last_applied, flags, count) + body
        if n == "snap64be":
            return struct.pack(">QH2xQB3x", seq64, count, last_applied, flags) + body
        if n == "p64le":
            return struct.pack("<Q", seq64) + body
        if n == "m64be":
            return struct.pack(">QH", seq64, count) + bytes(2) + body
        if n == "s32be":
            return (bytes(4) + struct.pack(">I", seq & 0xFFFFFFFF) + session.ljust(4, b"\0")[:4]
                    + body)
        raise ValueError(n)


def endpoint(channel, line, port):
    src = "10.%d.%d.1" % (line, port)
    dst = "233.%d.%d.%d" % (channel >> 8, channel & 0xFF, 1 + line)
    return src, dst, 20000 + channel


def ip_value(text):
    a, b, c, d = (int(x) for x in text.split("."))
    return a << 24 | b << 16 | c << 8 | d


# A case is a folder holding scenario.txt and the files it names. Every line of scenario.txt
# starts with its kind, and a reader skips kinds it does not know, so new kinds may be added.
# Numbers are decimal unless the kind says hex, and a value with 0x is taken as hex.
#
#   test NAME
#   desc INDEX W0 .. W7               descriptor table words, hex
#   chan INDEX W0 .. W7               channel table words, hex (word 2 bits 31:16 reply_port)
#   key SRC DST DPORT PORT CHANNEL LINE   lookup entry, addresses in hex
#   ring INDEX BASE SIZE_LOG2 WRITEBACK IRQ_COUNT IRQ_TIME   base and write-back in hex
#   feed PORT FILE                    frames of one MAC port, a frame starts at time_ns * 384 / 1000
#   fcs PORT INDEX                    frame INDEX of the port's feed has a bad FCS
#   cause PORT INDEX COUNTER          port counter that frame INDEX must end in
#   param NAME VALUE ...              harness setting
#   event CYCLE OP ARGS ...           harness action at a traffic cycle
#   note WORDS ...                    ignored
#
# The gap and recovery cases add these kinds.
#
#   source FILE
#       Message bytes that every record of a sequence must carry, whatever line brought it.
#       One message a line: CHANNEL SESSION SEQ HEX, with SESSION the session ID in hex or "-".
#   session INDEX NAME=VALUE ...
#       Recovery session INDEX. Names: port (egress MAC, o_req_tdest), template (request frame
#       in hex, its checksums zero), start_offset, start_width, start_big_endian, count_offset,
#       count_width, count_big_endian (byte offsets into the frame), session_id_offset (-1 for
#       none), session_id_len, snapshot_request, ip_offset, max_count (largest count of one
#       request), bucket (token bucket depth, requests), refill_us (microseconds per token),
#       backoff_us (first retry wait, doubled per retry), retry_limit (retries after the first
#       request).
#   server INDEX NAME=VALUE ...
#       Retransmission server behind session INDEX. A request reaches it rtt_us / 2 after its
#       last beat and its first reply frame leaves rtt_us / 2 later, then one frame every
#       spacing cycles. The server finds the channel by the request's UDP source port (the
#       channel's reply_port) and sends, in order, every reply frame of that channel whose
#       range overlaps [start, start + count) and whose SESSION equals the session ID that
#       the request carries (trailing spaces and zero bytes dropped, "-" for none), on the
#       ingress port of the channel's retransmission key. Requests are numbered per session
#       from 1. The request of every ordinal in the comma list req_drop never arrives, and all
#       replies to an ordinal in reply_drop are lost. The first reply frame carrying a sequence
#       in reply_drop_seq is lost. req_loss_pct and reply_loss_pct drop at random with the
#       run's seed, and silent=1 answers nothing. A list of "-" is empty.
#   reply INDEX FILE
#       Reply frames of session INDEX (pcap, Ethernet). Every frame is described by a line
#       replyframe INDEX FRAME CHANNEL SESSION FIRST COUNT, FRAME counting from 0.
#   check NAME ARGS ...
#       Outcome checked after the run, from what the generator sent:
#       lost CHANNEL N              sequences in the channel's lost-range records, exactly
#       lost_range CHANNEL MIN MAX  the same, within bounds
#       marker CHANNEL FIRST COUNT FLAGS   a lost-range record with exactly these fields
#       marker_flag CHANNEL FLAGS MIN      at least MIN lost-range records carry all of FLAGS
#       no_marker_flag CHANNEL FLAGS       no lost-range record carries any of FLAGS
#       recovered CHANNEL MIN [MAX] messages with the recovered flag, at least MIN and at most MAX
#       snapshot CHANNEL MIN        messages with the snapshot flag, at least
#       counter CHANNEL INDEX MIN MAX      channel counter at the end of the run
#       port_counter PORT INDEX MIN MAX    port counter at the end of the run
#       held_frozen PORT CYCLE      port counter HELD does not change after CYCLE
#       latency_every CHANNEL FIRST STEP LIMIT   every STEP-th message from FIRST leaves within
#                                   LIMIT cycles of its packet's last beat
#       requests SESSION MIN MAX    request frames sent for the session
#       request_count_max SESSION N every request asks for at most N sequences
#       request_rate SESSION BURST REFILL_NS   no more than BURST + t / REFILL_NS in any window t
#       retries CHANNEL FIRST N     requests starting at FIRST, exactly
#       backoff CHANNEL FIRST US    request i of FIRST from 1 us before to 9 us after its due time,
#                                   the line wait plus US (2^i - 1) after the gap opened
#       no_request CHANNEL FIRST END       no request overlaps [FIRST, END)
#       request CHANNEL START COUNT FROM TO   a request for exactly [START, START + COUNT)
#                                   leaves between traffic cycles FROM and TO
#       requests_cover CHANNEL      every sequence that the model lost at a retry limit lies in a
#                                   request of the channel
#       requests_valid              every request frame passes dv/scripts/check_requests.py
class Case:
    def __init__(self, name, seed, out):
        self.name = name
        self.rng = random.Random(seed)
        self.dir = Path(out) / name
        self.lines = ["test %s" % name]
        self.frames = {p: [] for p in range(8)}
        self.formats = {}
        self.sizes = (4, 40)
        self.templates = {}
        self.close_copies = False
        self.sources = {}
        self.sent = {}
        self.replies = {}
        self.reply_keys = {}
        self.tail = []

    def line(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def param(self, name, value):
        self.line("param", name, value)

    def check(self, *words):
        self.tail.append(" ".join(str(w) for w in ("check",) + words))

    def event(self, cycle, *args):
        self.line("event", cycle, *args)

    def descriptor(self, index, fmt, **overrides):
        fields = dict(format_fields(fmt))
        fields.update(overrides)
        self.line("desc", index, *("%08x" % w for w in descriptor_words(fields)))

    def channel(self, index, fmt, desc, **kw):
        self.formats[index] = Format(fmt)
        kw.setdefault("live", desc)
        kw.setdefault("reply", desc)
        self.line("chan", index, *("%08x" % w for w in channel_words(**kw)))

    def key(self, channel, line, port, address=None):
        src, dst, dport = address or endpoint(channel, line, port)
        self.line("key", "%08x" % ip_value(src), "%08x" % ip_value(dst), dport, port, channel, line)

    def recovery_session(self, index, port, max_count=64, bucket=8, refill_us=1, backoff_us=30,
                         retry_limit=3, session_id=False, snapshot_request=0):
        self.line("session", index, "port=%d" % port,
                  "template=" + request_template(index, port).hex(),
                  "start_offset=%d" % REQUEST_START, "start_width=8", "start_big_endian=1",
                  "count_offset=%d" % REQUEST_COUNT, "count_width=2", "count_big_endian=1",
                  "session_id_offset=%d" % (REQUEST_SESSION if session_id else -1),
                  "session_id_len=%d" % (REQUEST_SESSION_LEN if session_id else 0),
                  "snapshot_request=%d" % snapshot_request, "ip_offset=14",
                  "max_count=%d" % max_count, "bucket=%d" % bucket, "refill_us=%d" % refill_us,
                  "backoff_us=%d" % backoff_us, "retry_limit=%d" % retry_limit)

    def server(self, index, rtt_us=4, spacing=40, req_drop=(), reply_drop=(), reply_drop_seq=(),
               req_loss_pct=0, reply_loss_pct=0, silent=0):
        lists = {"req_drop": req_drop, "reply_drop": reply_drop, "reply_drop_seq": reply_drop_seq}
        self.line("server", index, "rtt_us=%d" % rtt_us, "spacing=%d" % spacing,
                  *("%s=%s" % (name, ",".join(str(v) for v in values) or "-")
                    for name, values in lists.items()),
                  "req_loss_pct=%d" % req_loss_pct, "reply_loss_pct=%d" % reply_loss_pct,
                  "silent=%d" % silent)

    def serve(self, channel, index, first, end, session=b"", msgs=(1, 1), cuts=None):
        # reply frames for [first, end), cut at the given sequences or at random sizes
        fmt = self.formats[channel]
        port = self.reply_keys[channel][1]
        address = self.reply_keys[channel][0]
        seq = first
        while seq < end:
            later = [c for c in cuts or () if c > seq]
            if not fmt.per_message:
                n = 1
            elif later:
                n = min(later + [end]) - seq
            else:
                n = min(self.rng.randint(*msgs), end - seq)
            messages = [fmt.message(channel, seq + i, self.sizes) for i in range(n)]
            for i, message in enumerate(messages):
                self.sources[(channel, session, seq + i)] = message
            raw = self.fast_frame(channel, LINE_RETRANS, port,
                                  fmt.payload(seq, messages, session=session), key=address)
            raw = raw + bytes(max(0, MIN_FRAME - len(raw)))
            self.replies.setdefault(index, []).append((raw, channel, session, seq, n))
            seq += n

    def snapshot(self, port, cycle, channel, last_applied, packets=3, count=2, spacing=60,
                 fmt_name="snap64le"):
        # one snapshot pass, begin flag on its first packet and end flag on its last
        fmt = Format(fmt_name)
        for k in range(packets):
            flags = (0x01 if k == 0 else 0) | (0x02 if k == packets - 1 else 0)
            first = (last_applied << 8) + k * count
            messages = [fmt.message(channel + 1024, first + i, (4, 24)) for i in range(count)]
            payload = fmt.payload(1 + k * count, messages, last_applied=last_applied, flags=flags)
            self.add_frame(port, cycle + k * spacing,
                           self.fast_frame(channel, LINE_SNAPSHOT, port, payload))

    def missing(self, channel, first, end, session=b""):
        sent = self.sent.get((channel, session), set())
        return sum(1 for seq in range(first, end) if seq not in sent)

    def ring(self, index, base, size_log2, writeback, irq_count=0, irq_time=0):
        self.line("ring", index, "%x" % base, size_log2, "%x" % writeback, irq_count, irq_time)

    def add_frame(self, port, cycle, frame, fcs=False, cause=None):
        raw = bytes(frame)
        if len(raw) < MIN_FRAME:
            raw = raw + bytes(MIN_FRAME - len(raw))
        self.frames[port].append((cycle, raw, fcs, cause))

    def udp_frame(self, channel, line, port, payload, tags=(), key=None, **ip_opts):
        src, dst, dport = key or endpoint(channel, line, port)
        frame = Ether(src="02:00:00:00:%02x:%02x" % (line, port), dst="01:00:5e:00:00:01")
        for tpid in tags:
            frame = frame / (Dot1AD(vlan=100) if tpid == 0x88A8 else Dot1Q(vlan=200))
        if tags:
            frame.type = tags[0]
        return frame / IP(src=src, dst=dst, **ip_opts) / UDP(sport=30000 + port, dport=dport) / Raw(payload)

    def fast_frame(self, channel, line, port, payload, key=None):
        # scapy builds each endpoint's header once, and lengths and checksums are patched here
        cached = (channel, line, port, key)
        if cached not in self.templates:
            frame = self.udp_frame(channel, line, port, b"\0", key=key)
            self.templates[cached] = bytes(frame)[:42]
            check = self.udp_frame(channel, line, port, b"check", key=key)
            assert self.fast_frame(channel, line, port, b"check", key=key) == bytes(check)
        head = bytearray(self.templates[cached])
        head[16:18] = struct.pack(">H", 28 + len(payload))
        head[24:26] = b"\0\0"
        head[24:26] = struct.pack(">H", ~checksum(head[14:34]) & 0xFFFF)
        head[38:40] = struct.pack(">H", 8 + len(payload))
        head[40:42] = b"\0\0"
        pseudo = bytes(head[26:34]) + struct.pack(">HH", 17, 8 + len(payload))
        udp_sum = ~checksum(pseudo + bytes(head[34:42]) + payload) & 0xFFFF
        head[40:42] = struct.pack(">H", udp_sum or 0xFFFF)
        return bytes(head) + payload

    def packet(self, port, cycle, channel, line, seq, count=1, session=b"", heartbeat=False,
               sizes=None, **frame_opts):
        frame = self.packet_frame(port, channel, line, seq, count, session, heartbeat, sizes,
                                  **frame_opts)
        self.add_frame(port, cycle, frame)

    def packet_frame(self, port, channel, line, seq, count=1, session=b"", heartbeat=False,
                     sizes=None, **frame_opts):
        fmt = self.formats[channel]
        sizes = sizes or self.sizes
        if heartbeat:
            messages = []
            count = 0
        elif fmt.per_message:
            # sizes may also be a function of the sequence
            messages = [fmt.message(channel, seq + i, sizes(seq + i) if callable(sizes) else sizes)
                        for i in range(count)]
        else:
            messages = [fmt.message(channel, seq, sizes)]
            count = 1
        for i, message in enumerate(messages):
            self.sources[(channel, session, seq + i)] = message
        self.sent.setdefault((channel, session), set()).update(range(seq, seq + count))
        payload = fmt.payload(seq, messages, session=session, heartbeat=heartbeat)
        if frame_opts:
            return self.udp_frame(channel, line, port, payload, **frame_opts)
        return self.fast_frame(channel, line, port, payload)

    def separate(self, gap=16):
        # copies of one channel on different ports end at least gap cycles apart, so the
        # order in which they reach the channel pipeline does not depend on the port arbiter
        def channel_of(raw):
            if len(raw) < 42 or raw[12:14] != b"\x08\x00":
                return None
            return raw[30:34] + raw[36:38]
        for _ in range(200):
            ends = []
            for port, frames in self.frames.items():
                frames.sort(key=lambda f: f[0])
                free = 0
                for i, (cycle, raw, fcs, cause) in enumerate(frames):
                    start = max(cycle, free)
                    free = start + (len(raw) + 15) // 16
                    ends.append((free - 1, port, i, channel_of(raw)))
            ends.sort()
            moves = {}
            last_seen = {}
            for end, port, i, key in ends:
                if key is None:
                    continue
                previous = last_seen.get(key)
                if previous and previous[1] != port and end - previous[0] < gap:
                    moves[(port, i)] = gap - (end - previous[0])
                    continue
                last_seen[key] = (end, port)
            if not moves:
                return
            for (port, i), delay in moves.items():
                cycle, raw, fcs, cause = self.frames[port][i]
                self.frames[port][i] = (cycle + delay, raw, fcs, cause)
        raise RuntimeError("frames of one channel could not be separated")

    def write(self):
        if not self.close_copies:
            self.separate()
        self.dir.mkdir(parents=True, exist_ok=True)
        for port, frames in self.frames.items():
            if not frames:
                continue
            frames.sort(key=lambda f: f[0])
            name = "port%d.pcap" % port
            writer = RawPcapWriter(str(self.dir / name), nano=True, linktype=1, sync=False)
            writer.write_header(None)
            for index, (cycle, raw, fcs, cause) in enumerate(frames):
                ns = (cycle * 1000 + CLOCK_MHZ - 1) // CLOCK_MHZ
                writer.write_packet(raw, sec=ns // 10**9, usec=ns % 10**9)
                if fcs:
                    self.line("fcs", port, index)
                if cause:
                    self.line("cause", port, index, cause)
            writer.close()
            self.line("feed", port, name)
        for index, frames in sorted(self.replies.items()):
            name = "reply%d.pcap" % index
            writer = RawPcapWriter(str(self.dir / name), nano=True, linktype=1, sync=False)
            writer.write_header(None)
            for number, (raw, channel, session, first, count) in enumerate(frames):
                writer.write_packet(raw, sec=0, usec=0)
                self.line("replyframe", index, number, channel, session.hex() or "-", first, count)
            writer.close()
            self.line("reply", index, name)
        if self.tail:
            rows = ("%d %s %d %s" % (channel, session.hex() or "-", seq, message.hex())
                    for (channel, session, seq), message in sorted(self.sources.items()))
            (self.dir / "source.txt").write_text("\n".join(rows) + "\n")
            self.line("source", "source.txt")
        (self.dir / "scenario.txt").write_text("\n".join(self.lines + self.tail) + "\n")


REQUEST_START, REQUEST_COUNT, REQUEST_SESSION = 44, 52, 54
REQUEST_SESSION_LEN = 10


def request_template(index, port):
    # 64 bytes: "RQ", start (8 bytes), count (2 bytes) and a 10-byte session ID after the UDP header
    frame = (Ether(src="02:00:00:00:10:%02x" % port, dst="02:00:00:00:20:%02x" % index)
             / IP(src=HANDLER_IP, dst=SERVER_IP % index, id=0)
             / UDP(sport=0, dport=31000 + index) / Raw(b"RQ" + bytes(20)))
    raw = bytearray(bytes(frame))
    raw[24:26] = b"\0\0"
    raw[40:42] = b"\0\0"
    assert len(raw) == 64
    return bytes(raw)


SERVER_IP = "10.200.%d.1"
HANDLER_IP = "10.100.0.1"


def reply_port(channel):
    return 40000 + channel


def checksum(data):
    data = bytes(data)
    if len(data) & 1:
        data += b"\0"
    total = sum(struct.unpack(">%dH" % (len(data) // 2), data))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ab_feed(case, channel, ports, count, start, period, skew, loss=(0.0, 0.0), reorder=0.0,
            duplicate=0.0, msgs=(1, 1), first=1, session=b"", lines=(LINE_A, LINE_B), pauses=()):
    # one packetization on both lines, independent loss, reordering and duplication per line
    rng = case.rng
    packets = []
    seq = first
    for _ in range(count):
        n = rng.randint(*msgs) if case.formats[channel].per_message else 1
        packets.append((seq, n))
        seq += n
    for line_index, (port, line) in enumerate(zip(ports, lines)):
        if port is None:
            continue
        offset = start + (skew if line_index else 0)
        slots = list(range(len(packets)))
        for i in range(len(slots) - 1):
            if rng.random() < reorder:
                slots[i], slots[i + 1] = slots[i + 1], slots[i]
        for position, index in enumerate(slots):
            if rng.random() < loss[line_index]:
                continue
            s, n = packets[index]
            cycle = start + position * period
            for at, length in sorted(pauses):
                if cycle >= at:
                    cycle += length
            cycle += offset - start
            case.packet(port, cycle, channel, line, s, n, session=session)
            if rng.random() < duplicate:
                case.packet(port, cycle + period // 4, channel, line, s, n, session=session)
    return seq


# tests

def t_inorder(case):
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.channel(0, "pp32le", 0, arb=ARB_SINGLE)
    case.channel(1, "mold", 1, arb=ARB_SINGLE)
    case.key(0, LINE_A, 0)
    case.key(1, LINE_A, 2)
    ab_feed(case, 0, (0, None), 300, 100, 40, 0)
    ab_feed(case, 1, (2, None), 200, 117, 60, 0, msgs=(1, 5), session=b"SESSION001")


def t_ab_skew(case):
    case.param("cover", "duplicate lost")
    case.descriptor(0, "mold")
    case.descriptor(1, "pp32le")
    case.channel(2, "mold", 0, max_gap=LOST_AT_ONCE)
    case.channel(3, "pp32le", 1, max_gap=LOST_AT_ONCE)
    for ch, (a, b) in ((2, (0, 1)), (3, (2, 3))):
        case.key(ch, LINE_A, a)
        case.key(ch, LINE_B, b)
    # b behind a, then a behind b after a pause longer than the skew
    nxt = ab_feed(case, 2, (0, 1), 150, 100, 48, 504, loss=(0.06, 0.06), reorder=0.03,
                  duplicate=0.03, msgs=(1, 4), session=b"S1")
    ab_feed(case, 2, (1, 0), 150, 9000, 48, 744, loss=(0.05, 0.08), reorder=0.03,
            duplicate=0.03, msgs=(1, 4), session=b"S1", first=nxt, lines=(LINE_B, LINE_A))
    nxt = ab_feed(case, 3, (2, 3), 200, 124, 48, 768, loss=(0.05, 0.05), reorder=0.02,
                  duplicate=0.02)
    ab_feed(case, 3, (3, 2), 200, 11000, 48, 408, loss=(0.05, 0.05), reorder=0.02,
            duplicate=0.02, first=nxt, lines=(LINE_B, LINE_A))
    # a pair within one packet of each other samples the skew on every packet
    case.channel(22, "pp32le", 1, max_gap=LOST_AT_ONCE)
    case.key(22, LINE_A, 4)
    case.key(22, LINE_B, 5)
    nxt = ab_feed(case, 22, (4, 5), 80, 100, 96, 30)
    ab_feed(case, 22, (5, 4), 80, 9000, 96, 40, first=nxt, lines=(LINE_B, LINE_A))
    case.param("check_skew", 1)
    for cycle in (3000, 5000, 12000, 14000):
        case.event(cycle, "skew", 22)


def t_ab_consecutive(case):
    case.param("cover", "duplicate")
    case.descriptor(0, "pp32le")
    case.channel(3, "pp32le", 0)
    case.key(3, LINE_A, 4)
    case.key(3, LINE_B, 5)
    case.close_copies = True
    case.param("order_free", 1)
    rng = case.rng
    for i in range(300):
        seq = 1 + i
        base = 100 + 30 * i
        lead_a = rng.random() < 0.5
        drop = rng.random()
        ca, cb = (base, base + 1) if lead_a else (base + 1, base)
        if drop > 0.1:
            case.packet(4, ca, 3, LINE_A, seq)
        if drop < 0.9 or drop <= 0.1:
            case.packet(5, cb, 3, LINE_B, seq)
    case.param("check_skew", 1)


def t_lines(case):
    case.param("cover", "recovered line_policy duplicate")
    case.descriptor(0, "mold")
    case.descriptor(1, "moldle")
    case.descriptor(2, "pp32le")
    # replies use their own descriptor, snapshot packets are dropped without snapshot recovery
    case.channel(20, "mold", 0, reply=1, snapshot=2, max_gap=LOST_AT_ONCE)
    case.formats[20] = Format("mold")
    case.key(20, LINE_A, 4)
    case.key(20, LINE_B, 5)
    case.key(20, LINE_RETRANS, 6)
    case.key(20, LINE_SNAPSHOT, 7)
    rng = case.rng
    reply = Format("moldle")
    seq = 1
    for i in range(250):
        n = rng.randint(1, 3)
        cycle = 100 + 64 * i
        r = rng.random()
        if r > 0.15:
            case.packet(4, cycle, 20, LINE_A, seq, n, session=b"LN")
        if rng.random() > 0.3:
            case.packet(5, cycle + 32, 20, LINE_B, seq, n, session=b"LN")
        if r < 0.1 or rng.random() < 0.1:
            msgs = [reply.message(20, seq + k, (4, 30)) for k in range(n)]
            payload = reply.payload(seq, msgs, session=b"LN")
            case.add_frame(6, cycle - 24 if r < 0.1 else cycle + 400,
                           case.fast_frame(20, LINE_RETRANS, 6, payload))
        if rng.random() < 0.05:
            payload = Format("pp32le").payload(seq, [b"snapshot"])
            case.add_frame(7, cycle + 16, case.fast_frame(20, LINE_SNAPSHOT, 7, payload))
        seq += n
    # four copies of each packet within four cycles
    case.descriptor(3, "pp32le")
    case.channel(21, "pp32le", 3, max_gap=LOST_AT_ONCE)
    for port, line in ((0, LINE_A), (1, LINE_B), (2, LINE_A), (3, LINE_B)):
        case.key(21, line, port)
    case.close_copies = True
    case.param("order_free", 1)
    for i in range(300):
        for port, line in ((0, LINE_A), (1, LINE_B), (2, LINE_A), (3, LINE_B)):
            if rng.random() > 0.2:
                case.packet(port, 90 + 36 * i + rng.randint(0, 3), 21, line, 1 + i)


def t_dup_trim(case):
    case.param("cover", "trim duplicate")
    case.descriptor(0, "mold")
    case.descriptor(1, "pm32be")
    case.channel(4, "mold", 0)
    case.channel(5, "pm32be", 1)
    for ch, (a, b) in ((4, (0, 1)), (5, (2, 3))):
        case.key(ch, LINE_A, a)
        case.key(ch, LINE_B, b)
    rng = case.rng
    for ch, (pa, pb), session in ((4, (0, 1), b"TRIM"), (5, (2, 3), b"tr")):
        seq = 1
        cycle = 100
        for i in range(200):
            n = rng.randint(1, 6)
            if rng.random() > 0.25:
                case.packet(pa, cycle, ch, LINE_A, seq, n, session=session)
            # b repacks the range so that it straddles the frontier
            back = rng.randint(0, 3)
            ahead = rng.randint(1, 4)
            start = max(1, seq - back)
            case.packet(pb, cycle + 24, ch, LINE_B, start, seq + n + ahead - start - ahead,
                        session=session)
            if rng.random() < 0.1:
                case.packet(pa, cycle + 36, ch, LINE_A, seq, n, session=session)
            seq += n
            cycle += 64


def t_heartbeat(case):
    case.param("cover", "heartbeat heartbeat_gap")
    case.descriptor(0, "mold")
    case.descriptor(1, "pp32le")
    case.descriptor(2, "pp64le")
    case.channel(5, "mold", 0, arb=ARB_SINGLE)
    case.channel(6, "pp32le", 1, arb=ARB_SINGLE)
    case.channel(7, "pp64le", 2, arb=ARB_SINGLE)
    case.key(5, LINE_A, 0)
    case.key(6, LINE_A, 1)
    case.key(7, LINE_A, 2)
    rng = case.rng
    for ch, port, session in ((5, 0, b"HB"), (6, 1, b""), (7, 2, b"hb")):
        seq = 1
        cycle = 100 + 8 * ch
        for i in range(200):
            r = rng.random()
            if r < 0.15:
                # heartbeat revealing a gap
                seq += rng.randint(1, 5)
                case.packet(port, cycle, ch, LINE_A, seq, heartbeat=True, session=session)
            elif r < 0.25:
                # heartbeat at or below the high mark
                case.packet(port, cycle, ch, LINE_A, max(1, seq - rng.randint(0, 3)), heartbeat=True,
                            session=session)
            else:
                n = rng.randint(1, 3) if case.formats[ch].per_message else 1
                case.packet(port, cycle, ch, LINE_A, seq, n, session=session)
                seq += n
            cycle += 50


def t_numbering(case):
    chans = [(8, "pm32be"), (9, "pm64le"), (10, "pp64le"), (11, "pp32be"), (12, "pp32le"),
             (13, "mold")]
    for d, (ch, fmt) in enumerate(chans):
        case.descriptor(d, fmt)
        case.channel(ch, fmt, d, arb=ARB_SINGLE)
        case.key(ch, LINE_A, d)
        first = case.rng.choice([1, 1000, 2**31 - 10, 2**32 + 5]) if fmt.endswith("64le") else \
            case.rng.choice([1, 70000, 2**31 + 3])
        case.line("note", ch, fmt, first)
        ab_feed(case, ch, (d, None), 150, 100 + 7 * d, 56, 0, loss=(0.05, 0), reorder=0.04,
                duplicate=0.04, msgs=(1, 5), first=first,
                session=b"NUM" if fmt in ("mold", "pm32be", "pp64le") else b"")


def t_wrap32(case):
    case.param("cover", "wrap widened_above_2^32 duplicate")
    case.descriptor(0, "pp32le")
    case.descriptor(1, "pm32be")
    case.descriptor(2, "pp32be")
    case.channel(13, "pp32le", 0, arb=ARB_SINGLE, first_seq=0xFFFFFF00)
    case.channel(14, "pm32be", 1, arb=ARB_SINGLE, first_seq=0xFFFFFFF0)
    case.channel(15, "pp32be", 2, first_seq=0xFFFFFFC0)
    case.key(13, LINE_A, 0)
    case.key(14, LINE_A, 1)
    case.key(15, LINE_A, 2)
    case.key(15, LINE_B, 3)
    ab_feed(case, 13, (0, None), 400, 100, 40, 0, loss=(0.03, 0), reorder=0.05, duplicate=0.03,
            first=0xFFFFFF00)
    ab_feed(case, 14, (1, None), 120, 110, 56, 0, loss=(0.03, 0), reorder=0.05, duplicate=0.03,
            msgs=(1, 6), first=0xFFFFFFF0, session=b"WRAP")
    ab_feed(case, 15, (2, 3), 200, 123, 48, 360, loss=(0.05, 0.05), reorder=0.03, first=0xFFFFFFC0)
    # an old copy from before the wrap is widened below the frontier
    case.packet(0, 100 + 40 * 420, 13, LINE_A, 0xFFFFFFF0)
    case.packet(0, 100 + 40 * 425, 13, LINE_A, 0x00000010)


def t_session(case):
    case.param("cover", "halt restart stale lost")
    case.descriptor(0, "mold")
    case.descriptor(1, "pm32be")
    case.channel(15, "mold", 0, first_seq=1, max_gap=LOST_AT_ONCE)
    case.channel(16, "pm32be", 1, halt=1, first_seq=1, max_gap=LOST_AT_ONCE)
    case.channel(17, "mold", 0, join=1, first_seq=1, max_gap=LOST_AT_ONCE)
    case.key(15, LINE_A, 0)
    case.key(15, LINE_B, 1)
    case.key(16, LINE_A, 2)
    case.key(17, LINE_A, 3)
    lag = 7680
    # session one, then two with b lagging 20 us, then three whose first packets are lost
    ab_feed(case, 15, (0, 1), 80, 100, 48, lag, msgs=(1, 3), session=b"ONE", loss=(0.02, 0.02))
    ab_feed(case, 15, (0, 1), 150, 100 + 80 * 48, 48, lag, msgs=(1, 3), session=b"TWO",
            loss=(0.03, 0.03), first=1)
    case.packet(0, 30000, 15, LINE_A, 1, 2, session=b"ONE")
    start = 36000
    seq = 1
    for i in range(60):
        n = 2
        if i >= 3:
            case.packet(0, start + 48 * i, 15, LINE_A, seq, n, session=b"THREE")
            case.packet(1, start + 48 * i + 1000, 15, LINE_B, seq, n, session=b"THREE")
        seq += n
    # halting channel, reset-state command, then a fresh session
    ab_feed(case, 16, (2, None), 40, 200, 60, 0, msgs=(1, 3), session=b"h1")
    ab_feed(case, 16, (2, None), 20, 3000, 60, 0, msgs=(1, 3), session=b"h2", first=1)
    case.event(5000, "expect", "0x24", "0x80000010")
    case.event(5000, "expect_mask", "0x14", "0x2", "0x2")
    case.event(5200, "chcmd", 16, 2)
    case.event(5400, "write", "0x14", "0x2")
    case.event(5600, "expect", "0x24", "0x0")
    ab_feed(case, 16, (2, None), 40, 6000, 60, 0, msgs=(1, 3), session=b"h2", first=50)
    # join on first: each session starts at its first packet
    ab_feed(case, 17, (3, None), 40, 400, 60, 0, msgs=(1, 3), session=b"J1", first=500)
    ab_feed(case, 17, (3, None), 40, 4000, 60, 0, msgs=(1, 3), session=b"J2", first=90)


def t_session_review(case):
    case.param("cover", "restart")
    case.descriptor(0, "pm32be")
    case.channel(18, "pm32be", 0, first_seq=1)
    case.key(18, LINE_A, 0)
    case.key(18, LINE_B, 1)
    e = 3000000000
    ab_feed(case, 18, (0, 1), 60, 100, 48, 216, msgs=(1, 3), session=b"OLD1", first=e - 40)
    ab_feed(case, 18, (0, 1), 60, 100 + 70 * 48, 48, 216, msgs=(1, 3), session=b"NEW2", first=1)
    # the copy one cycle behind the restarting packet must be widened against the new frontier
    case.channel(19, "pm32be", 0, first_seq=1)
    case.key(19, LINE_A, 2)
    case.key(19, LINE_B, 3)
    case.close_copies = True
    case.param("order_free", 1)
    seq = e - 20
    for i in range(20):
        case.packet(2, 130 + 48 * i, 19, LINE_A, seq, 2, session=b"OLD1")
        case.packet(3, 131 + 48 * i, 19, LINE_B, seq, 2, session=b"OLD1")
        seq += 2
    seq = 1
    for i in range(20):
        case.packet(2, 3000 + 48 * i + (i % 2), 19, LINE_A, seq, 2, session=b"NEW2")
        case.packet(3, 3001 + 48 * i - (i % 2), 19, LINE_B, seq, 2, session=b"NEW2")
        seq += 2


def t_bad_frames(case):
    case.param("cover", "walk_overrun")
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.descriptor(2, "pm64le", hb_count_zero=0)
    case.descriptor(3, "pp32le", session_offset=60, session_len=8)
    case.descriptor(4, "pp32le", first_msg_offset=200)
    case.descriptor(5, "mold", session_len=17)
    for port in range(8):
        case.channel(40 + port, "pp32le", 0, arb=ARB_SINGLE)
        case.key(40 + port, LINE_A, port)
    case.channel(48, "mold", 1, arb=ARB_SINGLE)
    case.key(48, LINE_A, 0)
    case.channel(49, "pm64le", 2, arb=ARB_SINGLE)
    case.key(49, LINE_A, 1)
    case.channel(50, "pp32le", 0, enable=0)
    case.key(50, LINE_A, 2)
    case.channel(51, "pp32le", 3, arb=ARB_SINGLE)
    case.key(51, LINE_A, 3)
    case.channel(52, "pp32le", 4, arb=ARB_SINGLE)
    case.key(52, LINE_A, 4)
    case.channel(53, "mold", 5, arb=ARB_SINGLE)
    case.key(53, LINE_A, 5)
    rng = case.rng
    fmt = Format("pp32le")
    seqs = {p: 1 for p in range(8)}

    def good(port, ch, **kw):
        s = seqs[port]
        seqs[port] += 1
        payload = fmt.payload(s, [message_body(ch, s, (4, 30))])
        return case.udp_frame(ch, LINE_A, port, payload, **kw)

    def raw_edit(frame, offset, data):
        b = bytearray(bytes(frame))
        b[offset:offset + len(data)] = data
        return bytes(b)

    def ip_checksum_fix(b, ip=14):
        b = bytearray(b)
        ihl = (b[ip] & 0xF) * 4
        b[ip + 10:ip + 12] = b"\0\0"
        s = sum(struct.unpack(">%dH" % (ihl // 2), bytes(b[ip:ip + ihl])))
        while s >> 16:
            s = (s & 0xFFFF) + (s >> 16)
        b[ip + 10:ip + 12] = struct.pack(">H", ~s & 0xFFFF)
        return bytes(b)

    cycle = 200
    kinds = ["good", "vlan", "qinq", "stag", "options", "ihl15", "zero_udp", "pad", "fcs",
             "not_ipv4", "tcp", "ipv6ver", "three_tags", "ihl4", "runt", "total_long",
             "udp_len", "empty", "fragment_mf", "fragment_off", "ip_checksum", "udp_checksum",
             "fcs_and_tcp", "frag_and_csum", "miss", "wrong_port", "disabled",
             "malformed_short", "malformed_session", "malformed_first", "malformed_len",
             "walk_overrun", "walk_zero", "count_zero", "jumbo_ok", "jumbo_over"]
    for i in range(8 * 40):
        port = i % 8
        ch = 40 + port
        kind = kinds[i % len(kinds)] if i < 2 * len(kinds) else rng.choice(kinds)
        cause = None
        fcs = False
        if kind == "good":
            frame = good(port, ch)
        elif kind == "vlan":
            frame = good(port, ch, tags=(0x8100,))
        elif kind == "qinq":
            frame = good(port, ch, tags=(0x88A8, 0x8100))
        elif kind == "stag":
            frame = good(port, ch, tags=(0x88A8,))
        elif kind == "options":
            frame = good(port, ch, options=[b"\x01\x01\x01\x00"])
        elif kind == "ihl15":
            frame = good(port, ch, options=[b"\x01" * 39 + b"\x00"])
        elif kind == "zero_udp":
            frame = bytes(good(port, ch))
            frame = raw_edit(frame, 14 + 20 + 6, b"\0\0")
        elif kind == "pad":
            frame = bytes(good(port, ch)) + bytes(20)
        elif kind == "fcs":
            frame, fcs, cause = good(port, ch), True, "FCS"
        elif kind == "not_ipv4":
            frame, cause = Ether(dst="ff:ff:ff:ff:ff:ff", type=0x0806) / Raw(bytes(46)), "NOT_UDP"
        elif kind == "tcp":
            frame = ip_checksum_fix(raw_edit(good(port, ch), 14 + 9, b"\x06"))
            cause = "NOT_UDP"
        elif kind == "ipv6ver":
            frame, cause = raw_edit(good(port, ch), 14, b"\x65"), "NOT_UDP"
        elif kind == "three_tags":
            base = bytes(good(port, ch))
            frame = base[:12] + b"\x81\x00\x00\x01" * 3 + base[12:]
            cause = "NOT_UDP"
        elif kind == "ihl4":
            frame, cause = raw_edit(good(port, ch), 14, b"\x44"), "LENGTH"
        elif kind == "runt":
            frame, cause = bytes(good(port, ch))[:30], "LENGTH"
        elif kind == "total_long":
            b = bytes(good(port, ch))
            total = struct.unpack(">H", b[16:18])[0]
            frame = ip_checksum_fix(raw_edit(b, 16, struct.pack(">H", total + 200)))
            cause = "LENGTH"
        elif kind == "udp_len":
            b = bytes(good(port, ch))
            frame = raw_edit(b, 14 + 20 + 4, struct.pack(">H", struct.unpack(">H", b[38:40])[0] - 1))
            cause = "LENGTH"
        elif kind == "empty":
            frame, cause = case.udp_frame(ch, LINE_A, port, b""), "LENGTH"
        elif kind == "fragment_mf":
            frame, cause = good(port, ch, flags="MF"), "FRAGMENT"
        elif kind == "fragment_off":
            frame, cause = good(port, ch, frag=10), "FRAGMENT"
        elif kind == "ip_checksum":
            frame, cause = good(port, ch, chksum=0x1234), "IP_CHECKSUM"
        elif kind == "udp_checksum":
            b = bytes(good(port, ch))
            c = struct.unpack(">H", b[40:42])[0]
            frame, cause = raw_edit(b, 40, struct.pack(">H", c ^ 0x0101 or 1)), "UDP_CHECKSUM"
        elif kind == "fcs_and_tcp":
            frame = ip_checksum_fix(raw_edit(good(port, ch), 14 + 9, b"\x06"))
            fcs, cause = True, "FCS"
        elif kind == "frag_and_csum":
            frame, cause = good(port, ch, flags="MF", chksum=0x1111), "FRAGMENT"
        elif kind == "miss":
            frame = case.udp_frame(ch, LINE_A, port, fmt.payload(1, [b"x"]),
                                   key=("10.9.9.9", "239.9.9.9", 999))
            cause = "LOOKUP_MISS"
        elif kind == "wrong_port":
            other = (port + 1) % 8
            frame = case.udp_frame(40 + other, LINE_A, port, fmt.payload(1, [b"y"]),
                                   key=endpoint(40 + other, LINE_A, other))
            cause = "LOOKUP_MISS"
        elif kind == "disabled":
            frame = case.udp_frame(50, LINE_A, port, fmt.payload(1, [b"d"]),
                                   key=endpoint(50, LINE_A, 2))
            port, cause = 2, "DISABLED"
        elif kind == "malformed_short":
            frame = case.udp_frame(ch, LINE_A, port, b"\x01\x02\x03")
            cause = "MALFORMED"
        elif kind == "malformed_session":
            frame = case.udp_frame(51, LINE_A, 3, fmt.payload(7, [bytes(80)]),
                                   key=endpoint(51, LINE_A, 3))
            port, cause = 3, "MALFORMED"
        elif kind == "malformed_first":
            frame = case.udp_frame(52, LINE_A, 4, fmt.payload(7, [bytes(40)]),
                                   key=endpoint(52, LINE_A, 4))
            port, cause = 4, "MALFORMED"
        elif kind == "malformed_len":
            frame = case.udp_frame(53, LINE_A, 5, Format("mold").payload(1, [b"\0\x01z"]),
                                   key=endpoint(53, LINE_A, 5))
            port, cause = 5, "MALFORMED"
        elif kind in ("walk_overrun", "walk_zero"):
            mold = case.formats[48]
            s = seqs.setdefault("mold", 1)
            msgs = [mold.message(48, s + k, (3, 12)) for k in range(3)]
            if kind == "walk_zero":
                msgs[1] = b"\0\0"
                payload = mold.payload(s, msgs, session=b"BAD", count=3)
            else:
                payload = mold.payload(s, msgs, session=b"BAD", count=5)
            seqs["mold"] = s + (3 if kind == "walk_zero" else 5)
            frame = case.udp_frame(48, LINE_A, 0, payload, key=endpoint(48, LINE_A, 0))
            port = 0
        elif kind == "count_zero":
            frame = case.udp_frame(49, LINE_A, 1, Format("pm64le").payload(5, [], count=0),
                                   key=endpoint(49, LINE_A, 1))
            port, cause = 1, "MALFORMED"
        elif kind == "jumbo_ok":
            s = seqs[port]
            seqs[port] += 1
            frame = case.udp_frame(ch, LINE_A, port, fmt.payload(s, [bytes(8995)]))
        elif kind == "jumbo_over":
            frame = case.udp_frame(ch, LINE_A, port, fmt.payload(1, [bytes(8996)]))
            cause = "LENGTH"
        case.add_frame(port, cycle, frame, fcs=fcs, cause=cause)
        cycle += 150 if "jumbo" not in kind else 800


def t_backpressure(case):
    case.param("cover", "stream_stall")
    case.descriptor(0, "mold")
    case.descriptor(1, "pm64le")
    for i, ch in enumerate((19, 20, 21, 22)):
        case.channel(ch, "mold" if i % 2 == 0 else "pm64le", i % 2, klass=i)
        case.key(ch, LINE_A, 2 * i)
        case.key(ch, LINE_B, 2 * i + 1)
        ab_feed(case, ch, (2 * i, 2 * i + 1), 250, 100 + 13 * i, 180, 90 + 10 * i,
                loss=(0.05, 0.05), msgs=(1, 4), session=b"BP" if i % 2 == 0 else b"")
    case.param("tready_pct", 55)
    case.param("tready_stall", 1500)
    case.param("bubble_pct", 10)


def t_arb_modes(case):
    case.param("cover", "failover line_policy")
    case.descriptor(0, "pp32le")
    stale_ns = 5000
    case.channel(23, "pp32le", 0, arb=ARB_A_PRIMARY, staleness=stale_ns)
    case.channel(24, "pp32le", 0, arb=ARB_SINGLE)
    case.key(23, LINE_A, 2)
    case.key(23, LINE_B, 3)
    case.key(24, LINE_A, 4)
    case.key(24, LINE_B, 5)
    # b leads a, a goes silent for 10 us twice
    rng = case.rng
    silent = [(4000, 8000), (12000, 16000)]
    for i in range(400):
        seq = 1 + i
        cycle = 100 + 48 * i
        a_live = not any(lo <= cycle < hi for lo, hi in silent)
        if a_live and rng.random() > 0.03:
            case.packet(2, cycle + 247, 23, LINE_A, seq)
        if rng.random() > 0.03:
            case.packet(3, cycle, 23, LINE_B, seq)
    ab_feed(case, 24, (4, 5), 300, 120, 48, -60 + 96, loss=(0.05, 0.0))


def ring_channels(case, chans, ring, fmt, desc, stream=0):
    for ch in chans:
        case.channel(ch, fmt, desc, arb=ARB_SINGLE, stream=stream, to_ring=1, ring=ring)


def t_ring_full(case):
    case.param("cover", "ring_full overflow_marker burst_to_ring_end")
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    ring_channels(case, (25, 26), 1, "pp32le", 0)
    case.channel(27, "mold", 1, arb=ARB_SINGLE, stream=1, to_ring=1, ring=2)
    case.ring(1, 0x100000000, 12, 0x7000000)
    case.ring(2, 0x200000000, 14, 0x7000040)
    case.key(25, LINE_A, 0)
    case.key(26, LINE_A, 1)
    case.key(27, LINE_A, 2)
    case.param("consumer_1", "hold")
    ab_feed(case, 25, (0, None), 60, 100, 64, 0, loss=(0.05, 0))
    ab_feed(case, 26, (1, None), 60, 132, 64, 0)
    case.event(6000, "consumer", 1, "drain")
    case.event(6200, "consumer", 1, "follow")
    ab_feed(case, 25, (0, None), 60, 7000, 64, 0, first=61)
    ab_feed(case, 26, (1, None), 60, 7032, 64, 0, first=61)
    # multi-slot records wrap at the ring end
    case.sizes = (4, 60)
    ab_feed(case, 27, (2, None), 200, 150, 90, 0, msgs=(1, 3), session=b"RING")


def t_ring_session_full(case):
    # A ring of 64 slots fills in the middle of a session, drops its last records and the
    # start of the next session with that session's first records, and then gets room. The
    # new session restarts below the old one on channel 41 and above it on channel 42.
    # Channels 43 and 44 change session twice while their rings stay full, so the second
    # dropped start replaces the first and the range behind it.
    case.descriptor(0, "pm32be")
    case.sizes = (4, 20)
    for ch, ring, restart in ((41, 8, 500), (42, 9, 5000)):
        port = ring - 8
        case.channel(ch, "pm32be", 0, arb=ARB_SINGLE, join=1, stream=0, to_ring=1, ring=ring)
        case.ring(ring, 0x900000000 + 0x10000 * port, 12, 0x7000240 + 0x40 * port)
        case.key(ch, LINE_A, port)
        case.param("consumer_%d" % ring, "hold")
        for i in range(70):
            case.packet(port, 200 + 100 * i + 7 * port, ch, LINE_A, 1000 + i, 1, session=b"S1")
        for i in range(3):
            case.packet(port, 7400 + 100 * i + 7 * port, ch, LINE_A, restart + i, 1, session=b"S2")
        case.event(8000, "consumer", ring, "follow")
        for i in range(3, 20):
            case.packet(port, 9000 + 100 * i + 7 * port, ch, LINE_A, restart + i, 1,
                        session=b"S2")
        case.check("marker", ch, 1063, 7, 0x10)
        case.check("session_start", ch, restart, 0x10)
        case.check("marker", ch, restart, 3, 0x10)
    for ch, ring, second, third in ((43, 10, 500, 3000), (44, 11, 5000, 200)):
        port = ring - 8
        case.channel(ch, "pm32be", 0, arb=ARB_SINGLE, join=1, stream=0, to_ring=1, ring=ring)
        case.ring(ring, 0x900000000 + 0x10000 * port, 12, 0x7000240 + 0x40 * port)
        case.key(ch, LINE_A, port)
        case.param("consumer_%d" % ring, "hold")
        for i in range(70):
            case.packet(port, 200 + 100 * i + 7 * port, ch, LINE_A, 1000 + i, 1, session=b"S1")
        for i in range(3):
            case.packet(port, 7400 + 100 * i + 7 * port, ch, LINE_A, second + i, 1, session=b"S2")
        for i in range(4):
            case.packet(port, 7800 + 100 * i + 7 * port, ch, LINE_A, third + i, 1, session=b"S3")
        case.event(8600, "consumer", ring, "follow")
        for i in range(4, 20):
            case.packet(port, 9000 + 100 * i + 7 * port, ch, LINE_A, third + i, 1, session=b"S3")
        case.check("marker", ch, 1063, 7, 0x10)
        case.check("session_start", ch, third, 0x10)
        case.check("marker", ch, third, 4, 0x10)
        case.check("session_starts", ch, 2)
    case.param("exact", "41 42 43 44")
    case.param("cover", "ring_full_session ring_full_session_replaced overflow_marker")


def t_ring_owed_snapshot(case):
    # Channel 310 fills its ring of 64 slots from sequence 82 on and owes [82, 110) when a
    # snapshot begins with three messages, which the full ring drops as well. They add nothing
    # to the owed range. Channel 311 fills its ring exactly with [30, 93), so its snapshot
    # messages are dropped with nothing owed and no overflow marker may follow.
    case.descriptor(0, "m64be")
    case.descriptor(1, "snap64be")
    case.recovery_session(1, 7, max_count=5, snapshot_request=1)
    for channel, ring, port in ((310, 4, 0), (311, 5, 1)):
        case.channel(channel, "m64be", 0, recovery=RECOVERY_SNAPSHOT, session=1, snapshot=1,
                     stream=0, to_ring=1, ring=ring, line_wait=3, gap_bound=30, first_seq=30,
                     quota=64, reply_port=reply_port(channel))
        case.ring(ring, 0xA00000000 + 0x10000 * port, 12, 0x7000500 + 0x40 * port)
        case.param("consumer_%d" % ring, "hold")
        case.key(channel, LINE_A, port)
        case.key(channel, LINE_SNAPSHOT, 3)

    # records of 42 bytes take two slots and those of 22 one
    def size(seq):
        return (40, 40) if seq < 41 else (20, 20)

    slots, first_dropped = 1, None
    for seq in range(30, 110):
        slots += (32 + 2 + size(seq)[0] + 63) // 64
        if slots > 64:
            first_dropped = seq
            break
    assert first_dropped == 82
    for k, (seq, count) in enumerate(((30, 60), (90, 10), (100, 10), (120, 6))):
        case.packet(0, 200 + 100 * k, 310, LINE_A, seq, count, sizes=size)
    case.packet(1, 250, 311, LINE_A, 30, 63, sizes=(20, 20))
    case.packet(1, 350, 311, LINE_A, 100, 6, sizes=(20, 20))

    # the begin flag comes after the latest line-wait expiry, and the gap bounds close
    # [110, 120) and [93, 100) after the consumers move
    for channel, ring, opened in ((310, 4, 500), (311, 5, 350)):
        snapshot_part(case, 3, opened + 15 * US, channel, 0, 3, 121, SNAPSHOT_BEGIN)
        case.event(opened + 15 * US + 3000, "consumer", ring, "follow")
    case.check("marker", 310, 82, 28, 0x10)
    case.check("marker", 310, 110, 10, FLAG_GAP_BOUND)
    case.check("no_marker_flag", 311, 0x10)
    case.check("marker", 311, 93, 7, FLAG_GAP_BOUND)
    case.param("exact", "310 311")
    case.param("cover", "ring_full ring_full_snapshot overflow_marker")


def t_dma(case):
    case.param("cover", "burst_to_ring_end burst_to_4k")
    case.descriptor(0, "mold")
    case.descriptor(1, "pm64le")
    specs = [(28, 0, "mold", 0, 16, 0x300000000), (29, 3, "pm64le", 1, 13, 0x4000A0000),
             (30, 15, "mold", 0, 12, 0x500003000), (31, 3, "mold", 0, 13, 0x4000A0000)]
    for ch, ring, fmt, desc, _, _ in specs:
        case.channel(ch, fmt, desc, arb=ARB_SINGLE, stream=int(ch == 28), to_ring=1, ring=ring)
    case.ring(0, 0x300000000, 16, 0x7000080)
    case.ring(3, 0x4000A0000, 13, 0x70000C4, irq_count=8)
    case.ring(15, 0x500003000, 12, 0x7000108, irq_time=2)
    case.sizes = (4, 200)
    for i, (ch, ring, fmt, desc, _, _) in enumerate(specs):
        case.key(ch, LINE_A, i)
        ab_feed(case, ch, (i, None), 150, 100 + 11 * i, 160, 0, loss=(0.04, 0), msgs=(1, 4),
                session=b"DMA")
    case.param("aw_ready_pct", 60)
    case.param("w_ready_pct", 70)
    case.param("b_latency", "5 120")
    case.param("check_irq", 1)


def t_axi_error(case):
    case.param("cover", "slverr")
    case.descriptor(0, "pp32le")
    case.channel(32, "pp32le", 0, arb=ARB_SINGLE, stream=1, to_ring=1, ring=4)
    case.channel(33, "pp32le", 0, arb=ARB_SINGLE, stream=0, to_ring=1, ring=5)
    case.ring(4, 0x600000000, 13, 0x7000140)
    case.ring(5, 0x600100000, 13, 0x7000180)
    case.key(32, LINE_A, 0)
    case.key(33, LINE_A, 1)
    # channel 32 pauses around the re-enable, because a record still in the pipeline at the
    # enable may go either way
    ab_feed(case, 32, (0, None), 300, 100, 40, 0, pauses=((6000, 600),))
    ab_feed(case, 33, (1, None), 300, 120, 40, 0)
    case.param("error_burst", "4 6")
    case.param("b_latency", "2 40")
    case.event(6000, "write", "0x18", "0x1")
    case.event(6000, "expect_mask", hex(0x2000 + 0x40 * 4 + 0x28), "0x1", "0x1")
    case.event(6100, "expect_mask", "0x14", "0x1", "0x1")
    case.event(6150, "expect_irq", 16, 1)
    case.event(6200, "ring_reenable", 4)
    case.event(6400, "write", "0x14", "0x1")
    case.event(6450, "expect_irq", 16, 0)


def t_reset(case):
    case.descriptor(0, "mold")
    case.descriptor(1, "pp32le")
    case.channel(34, "mold", 0)
    case.channel(35, "pp32le", 1, to_ring=1, ring=6, stream=1)
    case.ring(6, 0x700000000, 14, 0x70001C0)
    case.key(34, LINE_A, 0)
    case.key(34, LINE_B, 1)
    case.key(35, LINE_A, 2)
    ab_feed(case, 34, (0, 1), 400, 100, 48, 300, loss=(0.05, 0.05), msgs=(1, 3), session=b"RST")
    ab_feed(case, 35, (2, None), 500, 120, 40, 0, loss=(0.03, 0))
    case.event(8000, "reset", 40)
    case.param("tready_pct", 70)
    case.param("aw_ready_pct", 70)
    case.param("w_ready_pct", 70)
    case.param("b_latency", "5 80")


def t_quiesce(case):
    case.param("cover", "session line_policy")
    case.param("cover", "line_policy")
    case.descriptor(0, "pp32le")
    case.channel(36, "pp32le", 0)
    case.channel(37, "pp32le", 0, arb=ARB_SINGLE)
    case.channel(38, "pp32le", 0, arb=ARB_SINGLE)
    case.key(36, LINE_A, 0)
    case.key(36, LINE_B, 1)
    case.key(37, LINE_A, 2)
    case.key(38, LINE_A, 3)
    ab_feed(case, 36, (0, 1), 400, 100, 40, 300, loss=(0.05, 0.05),
            pauses=((5500, 900), (8500, 900)))
    ab_feed(case, 37, (2, None), 450, 110, 36, 0, pauses=((11600, 800),))
    ab_feed(case, 38, (3, None), 450, 127, 36, 0)
    w0 = channel_words(arb=ARB_FIRST)[0]
    w0_single = channel_words(arb=ARB_SINGLE)[0]
    case.event(6000, "write", "0x%x" % (0x10000 + 0x20 * 36), "0x%x" % (w0 & ~1))
    case.event(6050, "chcmd", 36, 1)
    case.event(6100, "status_bit", 36, 4, 1)
    # reset-state of a running channel: its next packet starts a session at first_seq
    case.event(12000, "chcmd", 37, 2)
    case.event(9000, "write", "0x%x" % (0x10000 + 0x20 * 36), "0x%x" % w0_single)


def t_quiesce_ring_stall(case):
    # Channel 47 fills its 64-slot ring, whose consumer is held, and owes it a range. The host
    # then holds awready and wready low from before the three packets of channels 40 and 46,
    # channel 40 is disabled and quiesced, the writes are held for 6,000 cycles and their
    # responses for 2,000 more. The quiesce waits for the records of both channels and not
    # for the range owed to the full ring.
    case.descriptor(0, "pp32le")
    case.sizes = (4, 20)
    case.channel(40, "pp32le", 0, arb=ARB_SINGLE, stream=0, to_ring=1, ring=7)
    case.channel(46, "pp32le", 0, arb=ARB_SINGLE, stream=0, to_ring=1, ring=11)
    case.channel(47, "pp32le", 0, arb=ARB_SINGLE, stream=0, to_ring=1, ring=12)
    case.ring(7, 0x800000000, 14, 0x7000200)
    case.ring(11, 0x800100000, 14, 0x7000280)
    case.ring(12, 0x800200000, 12, 0x70002C0)
    case.key(40, LINE_A, 0)
    case.key(46, LINE_A, 1)
    case.key(47, LINE_A, 2)
    case.param("consumer_12", "hold")
    for i in range(70):
        case.packet(2, 100 + 30 * i, 47, LINE_A, 1 + i)
    start = 2600
    case.event(start + 100, "axi_hold", 1)
    for i in range(3):
        case.packet(0, start + 200 + 100 * i, 40, LINE_A, 1 + i)
        case.packet(1, start + 250 + 100 * i, 46, LINE_A, 1 + i)
    w0 = channel_words(arb=ARB_SINGLE, stream=0, to_ring=1, ring=7)[0]
    case.event(start + 700, "write", "0x%x" % (0x10000 + 0x20 * 40), "0x%x" % (w0 & ~1))
    case.event(start + 800, "quiesce_held", 40, 7, 6000, 2000)
    case.event(14000, "consumer", 12, "follow")
    case.check("marker", 47, 64, 7, 0x10)
    case.param("exact", "40 46 47")


def t_latency(case):
    case.descriptor(0, "pp32le")
    case.channel(39, "pp32le", 0, arb=ARB_SINGLE)
    case.key(39, LINE_A, 6)
    ab_feed(case, 39, (6, None), 60, 100, 400, 0)
    case.param("latency_channel", 39)
    case.param("latency_limit", 40)


def line_rate(case, frames, period_x100):
    case.descriptor(0, "pp32le")
    for port in range(8):
        ch = 56 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE)
        case.key(ch, LINE_A, port)
        for k in range(frames):
            cycle = 100 + port + (k * period_x100) // 100
            case.packet(port, cycle, ch, LINE_A, 1 + k, sizes=(13, 13))
    case.param("no_overflow", 1)


def t_line_rate(case):
    line_rate(case, 1200, 1032)
    case.param("drain_limit", 200)


def t_burst(case):
    line_rate(case, 100, 400)


def t_init_discard(case):
    case.descriptor(0, "pp32le")
    case.channel(60, "pp32le", 0, arb=ARB_SINGLE)
    case.key(60, LINE_A, 0)
    for i in range(20):
        case.packet(0, 100 + 40 * i, 60, LINE_A, 1 + i)
    case.param("early_frames", "0 5")


def t_csr(case):
    case.descriptor(0, "pp32le")
    case.channel(61, "pp32le", 0, arb=ARB_SINGLE)
    case.key(61, LINE_A, 0)
    ab_feed(case, 61, (0, None), 20, 100, 40, 0)
    case.param("csr_checks", 1)


def t_table_reserved(case):
    # ones in every descriptor, channel and session word and in each register with reserved
    # bits, then the csr test's traffic
    case.descriptor(0, "pp32le")
    case.channel(61, "pp32le", 0, arb=ARB_SINGLE)
    case.key(61, LINE_A, 0)
    ab_feed(case, 61, (0, None), 20, 100, 40, 0)
    case.param("reserved_checks", 1)
    case.param("watchdog", 1500000)


def t_random(case, pauses=()):
    case.param("cover", "duplicate lost")
    rng = case.rng
    fmts = list(FORMATS)
    for d, fmt in enumerate(fmts):
        case.descriptor(d, fmt)
    for i in range(6):
        ch = 64 + i * 37
        d = rng.randrange(len(fmts))
        fmt = fmts[d]
        arb = rng.choice([ARB_FIRST, ARB_FIRST, ARB_SINGLE])
        to_ring = int(rng.random() < 0.4)
        case.channel(ch, fmt, d, arb=arb, klass=rng.randrange(4), to_ring=to_ring,
                     ring=8 + i, stream=1 if not to_ring or rng.random() < 0.5 else 0,
                     first_seq=rng.choice([1, 0xFFFFFF80]) if fmt.endswith("32le") or fmt.endswith("32be") else 1,
                     max_gap=LOST_AT_ONCE)
        if to_ring:
            case.ring(8 + i, 0x800000000 + (i << 20), 15, 0x7000200 + 0x40 * i)
        pa, pb = (2 * i) % 8, (2 * i + 1) % 8
        case.key(ch, LINE_A, pa)
        case.key(ch, LINE_B, pb)
        skew = rng.choice([48, 240, 336, -48])
        first = 0xFFFFFF80 if (fmt.endswith("32le") or fmt.endswith("32be")) else 1
        ab_feed(case, ch, (pa, pb), 200, 100 + 13 * i, 96, skew, loss=(0.04, 0.04), reorder=0.03,
                duplicate=0.03, msgs=(1, 4), first=first,
                session=b"RND" if fmt in ("mold", "pm32be", "pp64le") else b"", pauses=pauses)
    case.param("tready_pct", 80)
    case.param("bubble_pct", 5)
    case.param("aw_ready_pct", 70)
    case.param("w_ready_pct", 80)
    case.param("b_latency", "1 60")


def t_lookup_live(case):
    case.descriptor(0, "pp32le")
    for i in range(5):
        case.channel(70 + i, "pp32le", 0, arb=ARB_SINGLE, max_gap=LOST_AT_ONCE)
        case.key(70 + i, LINE_A, i)
    for i in range(4):
        ab_feed(case, 70 + i, (i, None), 300, 100 + 9 * i, 40, 0)
    # channel 74 loses its key between two commands and gets it back
    ab_feed(case, 74, (4, None), 300, 130, 40, 0, pauses=((3900, 300), (8900, 300)))
    src, dst, dport = endpoint(74, LINE_A, 4)
    key = ["0x%08x" % ip_value(src), "0x%08x" % ip_value(dst), "0x%x" % (dport | 4 << 16)]
    case.event(4000, "lookup", 2, *key, "0x4a")
    case.event(9000, "lookup", 1, *key, "0x4a")
    # unrelated inserts, searches and deletes while the others run
    rng = case.rng
    keys = []
    for k in range(40):
        cycle = 500 + 250 * k
        if cycle in range(3800, 4400) or cycle in range(8800, 9400):
            continue
        if keys and rng.random() < 0.4:
            old = keys.pop(rng.randrange(len(keys)))
            case.event(cycle, "lookup", rng.choice([2, 3]), *old, "0")
        else:
            new_key = ["0x%08x" % rng.getrandbits(32), "0x%08x" % rng.getrandbits(32),
                       "0x%x" % (rng.getrandbits(16) | rng.randrange(8) << 16)]
            keys.append(new_key)
            case.event(cycle, "lookup", 1, *new_key, "0x%x" % (rng.randrange(512) | 1 << 16))
    case.param("cover", "lost")


def t_overflow(case):
    # the stream stalls long enough for every port FIFO to fill
    case.param("cover", "overflow stream_stall")
    case.param("overflow", 1)
    case.param("tready_pct", 3)
    case.descriptor(0, "mold")
    for port in range(8):
        ch = 80 + port
        case.channel(ch, "mold", 0, arb=ARB_SINGLE, klass=port % 4)
        case.key(ch, LINE_A, port)
        case.sizes = (100, 300)
        ab_feed(case, ch, (port, None), 150, 100 + 5 * port, 60, 0, msgs=(1, 4),
                session=b"OVF")


def t_many(case):
    case.param("cover", "duplicate lost")
    fmts = ["pp32le", "mold", "pm32be", "pm64le"]
    for d, fmt in enumerate(fmts):
        case.descriptor(d, fmt)
    rng = case.rng
    for i in range(48):
        ch = 100 + 7 * i
        d = i % len(fmts)
        case.channel(ch, fmts[d], d, arb=rng.choice([ARB_FIRST, ARB_FIRST, ARB_SINGLE]),
                     klass=rng.randrange(4), max_gap=LOST_AT_ONCE)
        pa = i % 8
        pb = (i + 3) % 8
        case.key(ch, LINE_A, pa)
        case.key(ch, LINE_B, pb)
        ab_feed(case, ch, (pa, pb), 60, 400 + 37 * i, 800, rng.choice([200, 400, -200]),
                loss=(0.05, 0.05), reorder=0.05, duplicate=0.03, msgs=(1, 4),
                session=b"MANY" if fmts[d] in ("mold", "pm32be") else b"")
    case.param("tready_pct", 90)
    case.param("test_mode", 1)


def t_latency_deep(case):
    # two tags and a 60-byte IPv4 header ahead of the payload, to the stream and a ring
    case.descriptor(0, "pp32le")
    case.channel(90, "pp32le", 0, arb=ARB_SINGLE, to_ring=1, ring=7, stream=1)
    case.ring(7, 0x900000000, 14, 0x7000300)
    case.key(90, LINE_A, 5)
    options = [b"\x01" * 39 + b"\x00"]
    for i in range(60):
        tags = ((0x88A8, 0x8100), (0x8100, 0x8100))[i % 2]
        sizes = (4, 40) if i % 3 else (200, 300)
        case.packet(5, 100 + 400 * i, 90, LINE_A, 1 + i, sizes=sizes, tags=tags, options=options)
    case.param("latency_channel", 90)
    case.param("latency_limit", 40)


def rate_feed(case, port, channel, first, count, start, period_x100, pauses=()):
    seq = first
    for k in range(count):
        cycle = start + (k * period_x100) // 100
        for at, length in pauses:
            if cycle >= at:
                cycle += length
        case.packet(port, cycle, channel, LINE_A, seq, sizes=(13, 13))
        seq += 1
    return seq


def lookup_args(channel, line, port):
    src, dst, dport = endpoint(channel, line, port)
    return ["0x%08x" % ip_value(src), "0x%08x" % ip_value(dst), "0x%x" % (dport | port << 16),
            "0x%x" % (channel | line << 16)]


def t_lookup_rate(case):
    case.param("cover", "lost")
    case.descriptor(0, "pp32le")
    for port in range(8):
        case.channel(56 + port, "pp32le", 0, arb=ARB_SINGLE, max_gap=LOST_AT_ONCE)
        case.key(56 + port, LINE_A, port)
    # port 7 pauses around each command on its own key, so no packet races the command
    pauses = ((4000, 700), (7000, 700))
    for port in range(7):
        rate_feed(case, port, 56 + port, 1, 1100, 100 + port, 1032)
    rate_feed(case, 7, 63, 1, 1000, 107, 1032, pauses=pauses)
    case.event(4150, "lookup", 2, *lookup_args(63, LINE_A, 7))
    case.event(7850, "lookup", 1, *lookup_args(63, LINE_A, 7))
    rng = case.rng
    keys = []
    for k in range(70):
        cycle = 300 + 150 * k
        if any(at - 100 <= cycle < at + length + 100 for at, length in pauses):
            continue
        if keys and rng.random() < 0.4:
            old = keys.pop(rng.randrange(len(keys)))
            case.event(cycle, "lookup", rng.choice([2, 3]), *old[:3], "0")
        else:
            new_key = ["0x%08x" % rng.getrandbits(32), "0x%08x" % rng.getrandbits(32),
                       "0x%x" % (rng.getrandbits(16) | rng.randrange(8) << 16),
                       "0x%x" % (rng.randrange(512) | rng.randrange(3) << 16)]
            keys.append(new_key)
            case.event(cycle, "lookup", 1, *new_key)
    # the other ports' own keys, searched and inserted again while their packets flow
    for k, port in enumerate(range(7)):
        case.event(5000 + 150 * k, "lookup", 3, *lookup_args(56 + port, LINE_A, port))
        case.event(9000 + 150 * k, "lookup", 1, *lookup_args(56 + port, LINE_A, port))


def t_quiesce_rate(case):
    case.param("cover", "lost")
    case.descriptor(0, "pp32le")
    case.descriptor(1, "pp32le")
    for port in range(8):
        case.channel(56 + port, "pp32le", 1 if port == 3 else 0, arb=ARB_SINGLE, klass=port % 4,
                     max_gap=LOST_AT_ONCE)
        case.key(56 + port, LINE_A, port)
    for port in range(8):
        if port != 3:
            rate_feed(case, port, 56 + port, 1, 1000, 100 + port, 1032)
    # channel 59 pauses around the enable writes, runs disabled, then changes its descriptor
    seq = rate_feed(case, 3, 59, 1, 300, 103, 1032)
    seq = rate_feed(case, 3, 59, seq, 100, 4000, 1032)
    case.formats[59] = Format("pp32be")
    seq = rate_feed(case, 3, 59, seq + 5, 400, 7000, 1032)
    word0 = channel_words(arb=ARB_SINGLE, klass=3)[0]
    address = 0x10000 + 0x20 * 59
    case.event(3500, "write", "0x%x" % address, "0x%x" % (word0 & ~1))
    case.event(3550, "chcmd", 59, 1)
    case.event(3600, "status_bit", 59, 4, 1)
    fields = dict(FORMATS["pp32be"])
    for w, value in enumerate(descriptor_words(fields)):
        case.event(5500, "write", "0x%x" % (0x8000 + 0x20 * 1 + 4 * w), "0x%x" % value)
    # the channel comes back with a ring as a second destination
    case.ring(8, 0xC00000000, 14, 0x7000600)
    case.event(6500, "write", "0x%x" % address,
               "0x%x" % channel_words(arb=ARB_SINGLE, klass=3, to_ring=1, ring=8)[0])
    case.param("tready_pct", 97)
    case.param("tready_stall", 300)


def t_counters_live(case):
    case.param("cover", "duplicate lost")
    case.descriptor(0, "mold")
    case.descriptor(1, "pp32le")
    chans = (92, 93, 300, 511)
    for i, ch in enumerate(chans):
        fmt = "mold" if i % 2 == 0 else "pp32le"
        case.channel(ch, fmt, i % 2, klass=i, max_gap=LOST_AT_ONCE)
        case.key(ch, LINE_A, 2 * i)
        case.key(ch, LINE_B, 2 * i + 1)
        ab_feed(case, ch, (2 * i, 2 * i + 1), 400, 100 + 11 * i, 40, 120, loss=(0.05, 0.05),
                reorder=0.03, duplicate=0.05, msgs=(1, 3), session=b"CNT")
    for k in range(60):
        case.event(300 + 270 * k, "counters", chans[k % 4], chans[(k + 1) % 4])


def t_dual_backpressure(case):
    case.param("cover", "stream_stall burst_to_ring_end")
    case.descriptor(0, "mold")
    case.descriptor(1, "pm64le")
    rings = (9, 9, 10, 11)
    for i, ch in enumerate((94, 95, 96, 97)):
        fmt = "mold" if i % 2 == 0 else "pm64le"
        case.channel(ch, fmt, i % 2, klass=i, to_ring=1, ring=rings[i], stream=int(i != 3))
        case.key(ch, LINE_A, 2 * i)
        case.key(ch, LINE_B, 2 * i + 1)
    case.ring(9, 0xA00000000, 14, 0x7000400)
    case.ring(10, 0xA00100000, 13, 0x7000440)
    case.ring(11, 0xA00200000, 15, 0x7000480, irq_count=4)
    case.sizes = (4, 200)
    for i, ch in enumerate((94, 95, 96, 97)):
        ab_feed(case, ch, (2 * i, 2 * i + 1), 250, 100 + 17 * i, 150, 60 + 20 * i,
                loss=(0.05, 0.05), reorder=0.02, msgs=(1, 4), session=b"DUAL" if i % 2 == 0 else b"")
    case.param("tready_pct", 60)
    case.param("tready_stall", 800)
    case.param("bubble_pct", 5)
    case.param("aw_ready_pct", 40)
    case.param("w_ready_pct", 50)
    case.param("b_latency", "5 150")


def t_ring_hold_stream(case):
    # a full ring must not hold back the stream copy of the same records
    case.param("cover", "ring_full overflow_marker")
    case.param("consumer_12", "hold")
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.channel(110, "pp32le", 0, arb=ARB_SINGLE, to_ring=1, ring=12, stream=1)
    case.channel(111, "mold", 1, to_ring=1, ring=12, stream=1, klass=1)
    case.channel(112, "pp32le", 0, arb=ARB_SINGLE, to_ring=1, ring=13, stream=0, klass=2)
    case.ring(12, 0xD00000000, 12, 0x7000700)
    case.ring(13, 0xD00100000, 12, 0x7000740)
    case.key(110, LINE_A, 0)
    case.key(111, LINE_A, 1)
    case.key(111, LINE_B, 2)
    case.key(112, LINE_A, 3)
    case.sizes = (4, 100)
    # ring 12 traffic pauses around the drain, when the block and the model decide fits apart
    pause = ((8600, 1000),)
    ab_feed(case, 110, (0, None), 250, 100, 50, 0, loss=(0.03, 0), pauses=pause)
    ab_feed(case, 111, (1, 2), 200, 120, 60, 90, loss=(0.05, 0.05), msgs=(1, 3), session=b"HOLD",
            pauses=pause)
    ab_feed(case, 112, (3, None), 250, 140, 50, 0)
    case.event(9000, "consumer", 12, "drain")
    case.event(9200, "consumer", 12, "follow")
    case.param("tready_pct", 90)
    case.param("aw_ready_pct", 50)
    case.param("w_ready_pct", 60)
    case.param("b_latency", "5 100")


def t_class_share(case):
    case.param("cover", "overflow stream_stall")
    case.param("overflow", 1)
    case.param("tready_pct", 10)
    case.param("share_check", "0x041030a0")
    case.descriptor(0, "mold")
    case.event(0, "write", "0x1c", "0x041030a0")
    case.sizes = (60, 200)
    for port in range(8):
        ch = 100 + port
        case.channel(ch, "mold", 0, arb=ARB_SINGLE, klass=port % 4)
        case.key(ch, LINE_A, port)
        ab_feed(case, ch, (port, None), 800, 100 + 3 * port, 40, 0, msgs=(1, 4), session=b"SHR")


def t_all_channels(case):
    case.param("cover", "duplicate lost")
    case.param("watchdog", 900000)
    rng = case.rng
    fmts = ["pp32le", "mold", "pm32be", "pm64le", "pp32be", "pp64le"]
    for d, fmt in enumerate(fmts):
        case.descriptor(d, fmt)
    for r in range(12, 16):
        case.ring(r, 0xB00000000 + ((r - 12) << 20), 15, 0x7000500 + 0x40 * (r - 12))
    for ch in range(512):
        d = rng.randrange(len(fmts))
        to_ring = int(rng.random() < 0.25)
        case.channel(ch, fmts[d], d, arb=rng.choice([ARB_FIRST, ARB_A_PRIMARY, ARB_SINGLE]),
                     staleness=4000, klass=rng.randrange(4), to_ring=to_ring,
                     ring=12 + rng.randrange(4), stream=1 if not to_ring or rng.random() < 0.5 else 0,
                     join=int(rng.random() < 0.3), max_gap=LOST_AT_ONCE)
        pa = rng.randrange(8)
        pb = (pa + 1 + rng.randrange(7)) % 8
        case.key(ch, LINE_A, pa)
        case.key(ch, LINE_B, pb)
        case.key(ch, LINE_RETRANS, rng.randrange(8))
        ab_feed(case, ch, (pa, pb), 5, 200 + 41 * ch, 2500, rng.choice([100, 300, -100]),
                loss=(0.1, 0.1), duplicate=0.05, msgs=(1, 3),
                session=b"ALL" if fmts[d] in ("mold", "pm32be", "pp64le") else b"")
    case.param("tready_pct", 85)


def t_reset_commands(case):
    case.descriptor(0, "mold")
    case.descriptor(1, "pp32le")
    case.channel(98, "mold", 0)
    case.channel(99, "pp32le", 1, to_ring=1, ring=6, stream=1)
    case.channel(300, "pp32le", 1, arb=ARB_SINGLE, klass=2)
    case.ring(6, 0x700000000, 14, 0x70001C0)
    case.key(98, LINE_A, 0)
    case.key(98, LINE_B, 1)
    case.key(99, LINE_A, 2)
    case.key(300, LINE_A, 3)
    ab_feed(case, 98, (0, 1), 600, 100, 48, 300, loss=(0.05, 0.05), msgs=(1, 3), session=b"RST")
    ab_feed(case, 99, (2, None), 700, 120, 40, 0, loss=(0.03, 0))
    ab_feed(case, 300, (3, None), 700, 130, 40, 0)
    # a reset two cycles after a lookup insert starts, and another during a quiesce
    new_key = ["0x0a636301", "0xe9016301", "0x%x" % (4242 | 5 << 16), "0x%x" % (299 | 1 << 16)]
    case.event(6000, "lookup_start", 1, *new_key)
    case.event(6002, "reset", 30)
    word0 = channel_words(arb=ARB_SINGLE, klass=2)[0]
    case.event(18000, "write", "0x%x" % (0x10000 + 0x20 * 300), "0x%x" % (word0 & ~1))
    case.event(18010, "chcmd_start", 300, 1)
    case.event(18013, "reset", 20)
    case.param("tready_pct", 70)
    case.param("aw_ready_pct", 70)
    case.param("w_ready_pct", 70)
    case.param("b_latency", "5 80")


# gap path and recovery

def recovery_channel(case, channel, fmt, desc, ports, session=0, server_port=7,
                     recovery=RECOVERY_RETRANS, line_wait=2, gap_bound=500, quota=512,
                     max_gap=4096, arb=ARB_FIRST, **kw):
    case.channel(channel, fmt, desc, arb=arb, recovery=recovery, session=session,
                 reply_port=reply_port(channel), line_wait=line_wait, gap_bound=gap_bound,
                 quota=quota, max_gap=max_gap, **kw)
    for line, port in zip((LINE_A, LINE_B), ports):
        if port is not None:
            case.key(channel, line, port)
    if recovery == RECOVERY_RETRANS:
        address = (SERVER_IP % session, HANDLER_IP, reply_port(channel))
        case.reply_keys[channel] = (address, server_port)
        case.key(channel, LINE_RETRANS, server_port, address=address)


def packetize(case, channel, first, count, msgs=(1, 1)):
    packets = []
    seq = first
    for _ in range(count):
        n = case.rng.randint(*msgs) if case.formats[channel].per_message else 1
        packets.append((seq, n))
        seq += n
    return packets


def send(case, channel, port, line, packets, start, period, drop=(), session=b"", pauses=()):
    # a packet is left out when any of its sequences is in drop
    drop = set(drop)
    for index, (seq, n) in enumerate(packets):
        cycle = start + index * period
        for at, length in pauses:
            if cycle >= at:
                cycle += length
        if not drop.intersection(range(seq, seq + n)):
            case.packet(port, cycle, channel, line, seq, n, session=session)
    return packets[-1][0] + packets[-1][1]


def t_gap_line_rate(case):
    # every eighth packet comes seven slots late, so held packets pass through the buffer at
    # line rate for more than 50 us
    case.param("no_overflow", 1)
    case.descriptor(0, "pp32le")
    frames = 1960
    for port in range(8):
        ch = 56 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=5,
                     gap_bound=100, quota=2048, max_gap=4096)
        case.key(ch, LINE_A, port)
        for k in range(frames):
            block, position = divmod(k, 8)
            seq = 1 + 8 * block + (position + 1 if position < 7 else 0)
            case.packet(port, 100 + port + (k * 1032) // 100, ch, LINE_A, seq, sizes=(13, 13))
        case.check("lost", ch, 0)
        case.check("port_counter", port, 13, frames * 3 // 4, frames)


def t_gap_last_pop(case):
    # the packet behind a closing gap is swept across the pop of the segment's last element
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    for ch, fmt, desc, port in ((130, "pp32le", 0, 0), (131, "mold", 1, 1)):
        case.channel(ch, fmt, desc, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=5,
                     gap_bound=100, quota=256)
        case.key(ch, LINE_A, port)
        session = b"POP" if fmt == "mold" else b""
        seq = 1
        for episode in range(96):
            base = 200 + 400 * episode + port
            n = [case.rng.randint(1, 3) if fmt == "mold" else 1 for _ in range(5)]
            starts = [seq + sum(n[:k]) for k in range(5)]
            for k, at in ((1, 0), (2, 20), (3, 40), (0, 60)):
                case.packet(port, base + at, ch, LINE_A, starts[k], n[k], session=session)
            case.packet(port, base + 60 + episode % 48, ch, LINE_A, starts[4], n[4],
                        session=session)
            seq = starts[4] + n[4]
        case.check("lost", ch, 0)


def t_gap_backlog_fill(case):
    # b fills gaps from a port whose fifo is backed up behind bulk traffic of another channel
    case.descriptor(0, "mold")
    case.descriptor(1, "pp32le")
    recovery_channel(case, 120, "mold", 0, (0, 1), recovery=RECOVERY_LOST, line_wait=20)
    case.channel(121, "pp32le", 1, arb=ARB_SINGLE)
    case.key(121, LINE_A, 1)
    packets = packetize(case, 120, 1, 600, msgs=(1, 3))
    drop = {packets[i][0] for i in range(len(packets)) if i % 10 in (3, 5)}
    send(case, 120, 0, LINE_A, packets, 100, 60, drop=drop, session=b"FILL")
    send(case, 120, 1, LINE_B, packets, 500, 60, session=b"FILL")
    for k in range(300):
        case.packet(1, 120 + 120 * k, 121, LINE_A, 1 + k, sizes=(500, 700))
    case.param("tready_pct", 50)
    case.param("tready_stall", 400)
    case.check("lost", 120, 0)
    case.check("lost", 121, 0)


def t_gap_class_block(case):
    # a low-share channel waits on its own gap while a high-class channel recovers beside it
    case.event(0, "write", "0x1c", "0x010808f0")
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, max_count=32)
    case.server(0, rtt_us=6)
    recovery_channel(case, 140, "pp32le", 0, (0, None), arb=ARB_SINGLE, klass=3, quota=128)
    recovery_channel(case, 141, "pp32le", 0, (2, None), arb=ARB_SINGLE, klass=0, quota=512)
    low = packetize(case, 140, 1, 800)
    high = packetize(case, 141, 1, 2400)
    send(case, 140, 0, LINE_A, low, 100, 60, drop={40, 41, 300, 301, 302, 600})
    send(case, 141, 2, LINE_A, high, 110, 20, drop={s for s, _ in high if s % 150 == 75})
    case.serve(140, 0, 1, 801)
    case.serve(141, 0, 1, 2401)
    case.param("tready_pct", 60)
    case.check("lost", 140, 0)
    case.check("lost", 141, 0)
    case.check("port_counter", 2, 14, 0, 0)
    case.check("requests_valid")


def t_gap_return_direct(case):
    # after one reorder a line-rate channel must go back to direct delivery
    case.descriptor(0, "pp32le")
    for port, width in enumerate((1, 2, 4, 8)):
        ch = 150 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=5,
                     gap_bound=100, quota=512)
        case.key(ch, LINE_A, port)
        order = list(range(1, 1201))
        at = 300
        order[at:at + width + 1] = order[at + 1:at + width + 1] + [order[at]]
        for k, seq in enumerate(order):
            case.packet(port, 100 + port + (k * 1032) // 100, ch, LINE_A, seq, sizes=(13, 13))
        case.check("lost", ch, 0)
        case.check("held_frozen", port, 100 + (at + width) * 1032 // 100 + 1000)


def t_gap_quota_reply(case):
    # the channel is at its quota with its first gap open, and the reply must be delivered
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=6)
    recovery_channel(case, 160, "pp32le", 0, (0, None), arb=ARB_SINGLE, quota=8)
    packets = packetize(case, 160, 1, 300)
    send(case, 160, 0, LINE_A, packets, 100, 100, drop={20, 120, 121})
    case.serve(160, 0, 1, 301)
    case.check("lost", 160, 0)
    case.check("recovered", 160, 3)
    case.check("requests_valid")


def t_gap_pool_empty(case):
    # 70 channels keep four gaps each open, so the pool of 256 records runs out while channel
    # 300 drains a long release queue under stream backpressure
    case.descriptor(0, "pp32le")
    for i in range(70):
        ch = 200 + i
        port = i % 8
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=40,
                     gap_bound=60, quota=64)
        case.key(ch, LINE_A, port)
        packets = packetize(case, ch, 1, 12)
        send(case, ch, port, LINE_A, packets, 100 + 97 * i, 30, drop={2, 4, 6, 8})
        case.check("lost_range", ch, 4, 12)
    case.channel(300, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=2,
                 gap_bound=60, quota=2048)
    case.key(300, LINE_A, 3)
    packets = packetize(case, 300, 1, 500)
    drop = {3} | {s for s, _ in packets[40:] if case.rng.random() < 0.05}
    # sequence 3 comes after the first 40, and the packets held behind it drain slowly
    send(case, 300, 3, LINE_A, packets[:40], 9000, 24, drop=drop)
    case.packet(3, 9000 + 24 * 40, 300, LINE_A, 3)
    send(case, 300, 3, LINE_A, packets[40:], 9000 + 24 * 41, 24, drop=drop)
    missing = case.missing(300, 1, packets[-1][0] + 1)
    case.check("lost_range", 300, missing, missing + 500)
    case.param("tready_pct", 25)


def t_gap_anchor_reuse(case):
    # many channels in recovery reuse each other's freed cells and control elements
    case.descriptor(0, "pp32le")
    case.descriptor(1, "pm64le")
    case.recovery_session(0, 7, max_count=16, bucket=16, refill_us=1)
    case.server(0, rtt_us=3)
    case.sizes = (4, 24)
    for i in range(48):
        ch = 310 + i
        fmt, desc = (("pp32le", 0), ("pm64le", 1))[i % 2]
        pa, pb = i % 7, (i + 3) % 7
        recovery_channel(case, ch, fmt, desc, (pa, pb), klass=i % 4, quota=64)
        packets = packetize(case, ch, 1, 120, msgs=(1, 3))
        lost_a = {s for s, _ in packets if case.rng.random() < 0.08}
        lost_b = {s for s, _ in packets if case.rng.random() < 0.08}
        send(case, ch, pa, LINE_A, packets, 200 + 23 * i, 160, drop=lost_a)
        send(case, ch, pb, LINE_B, packets, 260 + 23 * i, 160, drop=lost_b)
        case.serve(ch, 0, 1, packets[-1][0] + packets[-1][1], msgs=(1, 3))
        case.check("lost", ch, 0)
    case.param("tready_pct", 70)
    case.check("requests_valid")


def marker_sweep(case, ch, port, episodes, width, step, line_wait):
    # a heartbeat opens a one-sequence gap, a second one marks a wide range lost behind it,
    # and a packet far above lands at a swept time around the gap's expiry
    seq = 1
    case.packet(port, 100, ch, LINE_A, seq)
    seq += 1
    start = 400
    for episode in range(episodes):
        base = start + episode * (line_wait * US + 2400)
        case.packet(port, base, ch, LINE_A, seq + 1, heartbeat=True)
        case.packet(port, base + 40, ch, LINE_A, seq + 1 + width, heartbeat=True)
        case.packet(port, base + line_wait * US - 400 + step * episode, ch, LINE_A,
                    seq + 1 + 2 * width)
        seq += 2 + 2 * width
        case.packet(port, base + line_wait * US + 1600, ch, LINE_A, seq)
        seq += 1
    return seq


def t_gap_marker_pop(case):
    case.descriptor(0, "pp32le")
    case.channel(170, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=2,
                 gap_bound=20, max_gap=4, quota=64)
    case.key(170, LINE_A, 0)
    end = marker_sweep(case, 170, 0, 100, 9, 8, 2)
    case.check("lost", 170, case.missing(170, 1, end))


def t_gap_wide_behind(case):
    # E = 100, gap [100, 110), 110 to 119 held, then packet 5000 with max_gap 1000
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.descriptor(2, "pm32be")
    case.descriptor(3, "pm64le")
    case.recovery_session(0, 7, max_count=64, session_id=True)
    case.server(0, rtt_us=8)
    for i, fmt in enumerate(("pp32le", "mold", "pm32be", "pm64le")):
        ch = 180 + i
        session = {"mold": b"WIDE", "pm32be": b"wd"}.get(fmt, b"")
        recovery_channel(case, ch, fmt, i, (i, None), arb=ARB_SINGLE, max_gap=1000)
        packets = [(s, 1) for s in range(1, 120)] + [(s, 1) for s in range(5000, 5020)]
        send(case, ch, i, LINE_A, packets, 100 + 10 * i, 80, drop=set(range(100, 110)),
             session=session)
        case.serve(ch, 0, 1, 200, session=session)
        case.serve(ch, 0, 4990, 5020, session=session)
        case.check("lost", ch, 4880)
        case.check("marker", ch, 120, 4880, 0)
        case.check("counter", ch, 6, 10, 10)
    case.check("requests_valid")


def t_gap_hb_quota(case):
    # a heartbeat reveals a gap while the channel holds its whole quota
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=10)
    recovery_channel(case, 190, "pp32le", 0, (0, None), arb=ARB_SINGLE, quota=4)
    packets = packetize(case, 190, 1, 40)
    send(case, 190, 0, LINE_A, packets, 100, 60, drop={10})
    case.packet(0, 100 + 41 * 60, 190, LINE_A, 46, heartbeat=True)
    send(case, 190, 0, LINE_A, packetize(case, 190, 46, 100), 100 + 42 * 60, 60)
    case.serve(190, 0, 1, 146)
    case.check("lost", 190, 0)
    case.check("counter", 190, 5, 2, 100)
    case.check("requests_valid")


def t_gap_ab_consecutive(case):
    # copies one cycle apart, some sequences lost on both lines and recovered
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=4)
    recovery_channel(case, 191, "pp32le", 0, (4, 5))
    case.close_copies = True
    case.param("order_free", 1)
    both = 0
    for i in range(400):
        seq = 1 + i
        base = 100 + 30 * i
        ca, cb = (base, base + 1) if case.rng.random() < 0.5 else (base + 1, base)
        r = case.rng.random()
        lose_a, lose_b = r < 0.06, 0.05 <= r < 0.11
        if not lose_a:
            case.packet(4, ca, 191, LINE_A, seq)
        if not lose_b:
            case.packet(5, cb, 191, LINE_B, seq)
        both += lose_a and lose_b
    case.serve(191, 0, 1, 401)
    case.check("lost", 191, 0)
    case.check("counter", 191, 6, both, both)
    case.check("requests_valid")


def t_gap_wrap32(case):
    # a gap spanning the 32-bit wrap, filled by b on one channel and marked on the other
    case.descriptor(0, "pp32be")
    wrap = 1 << 32
    for ch, port, lost_b in ((192, 0, False), (193, 2, True)):
        case.channel(ch, "pp32be", 0, recovery=RECOVERY_LOST, line_wait=3, gap_bound=50,
                     first_seq=wrap - 64, quota=256)
        case.key(ch, LINE_A, port)
        case.key(ch, LINE_B, port + 1)
        packets = packetize(case, ch, wrap - 64, 200)
        hole = set(range(wrap - 2, wrap + 4))
        send(case, ch, port, LINE_A, packets, 100, 50, drop=hole)
        send(case, ch, port + 1, LINE_B, packets, 400, 50, drop=hole if lost_b else ())
        case.check("lost", ch, 6 if lost_b else 0)
    case.check("marker", 193, wrap - 2, 6, 0)


def t_gap_session(case):
    # the session changes while a gap of the old session is open
    case.descriptor(0, "mold")
    case.channel(194, "mold", 0, recovery=RECOVERY_LOST, line_wait=30, gap_bound=60, quota=256)
    case.key(194, LINE_A, 0)
    case.key(194, LINE_B, 1)
    old = packetize(case, 194, 1, 40, msgs=(1, 3))
    new = packetize(case, 194, 1, 80, msgs=(1, 3))
    hole = {old[20][0]}
    send(case, 194, 0, LINE_A, old, 100, 60, drop=hole, session=b"ONE")
    send(case, 194, 1, LINE_B, old, 400, 60, drop=hole, session=b"ONE")
    send(case, 194, 0, LINE_A, new, 100 + 41 * 60, 60, session=b"TWO")
    send(case, 194, 1, LINE_B, new, 400 + 41 * 60, 60, session=b"TWO")
    case.check("lost", 194, old[20][1])
    case.check("marker", 194, old[20][0], old[20][1], FLAG_SESSION_END)


def t_gap_quiesce(case):
    # quiesce with gaps open, then resume with the sequence state
    case.descriptor(0, "pp32le")
    case.channel(195, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=10,
                 gap_bound=40, quota=256)
    case.key(195, LINE_A, 0)
    packets = packetize(case, 195, 1, 300)
    send(case, 195, 0, LINE_A, packets[:60], 100, 40, drop={20, 21, 45})
    send(case, 195, 0, LINE_A, packets[80:], 7000, 40)
    word0 = channel_words(arb=ARB_SINGLE, recovery=RECOVERY_LOST)[0]
    address = 0x10000 + 0x20 * 195
    case.event(2800, "write", "0x%x" % address, "0x%x" % (word0 & ~1))
    case.event(2850, "chcmd", 195, 1)
    case.event(2900, "status_bit", 195, 4, 1)
    case.event(6000, "write", "0x%x" % address, "0x%x" % word0)
    case.check("lost", 195, case.missing(195, 1, 301))


def t_gap_recovery_modes(case):
    # one loss pattern under each recovery mode
    case.descriptor(0, "pp32le")
    case.descriptor(1, "snap64le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=4)
    hole = {20, 21, 22, 50} | set(range(80, 90))
    modes = ((196, RECOVERY_LOST), (197, RECOVERY_RETRANS), (198, RECOVERY_SNAPSHOT))
    for port, (ch, mode) in enumerate(modes):
        recovery_channel(case, ch, "pp32le", 0, (port, None), arb=ARB_SINGLE, recovery=mode,
                         snapshot=1, gap_bound=300)
        send(case, ch, port, LINE_A, packetize(case, ch, 1, 200), 100, 100, drop=hole)
    case.serve(197, 0, 1, 201)
    # snapshots only after the latest line-wait expiry of an open gap, and one with no gap
    case.key(198, LINE_SNAPSHOT, 3)
    for cycle in (7000, 14000, 17000):
        case.snapshot(3, cycle, 198, (cycle - 300 - 100) // 100)
    case.check("lost", 196, len(hole))
    case.check("lost", 197, 0)
    case.check("counter", 197, 6, len(hole), len(hole))
    case.check("marker_flag", 198, FLAG_COVERED, 1)
    case.check("snapshot", 198, 1)
    case.check("requests_valid")


def t_gap_lossy(case):
    # random loss of requests and replies, retried up to the limit
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.recovery_session(0, 7, retry_limit=4, backoff_us=2, session_id=True)
    case.server(0, rtt_us=4, req_loss_pct=30, reply_loss_pct=30)
    for i in range(4):
        ch = 200 + i
        fmt = ("pp32le", "mold")[i % 2]
        session = b"LOSSY" if fmt == "mold" else b""
        recovery_channel(case, ch, fmt, i % 2, (i, None), arb=ARB_SINGLE, gap_bound=400)
        packets = packetize(case, ch, 1, 300, msgs=(1, 3))
        hole = {s for s, _ in packets if case.rng.random() < 0.015}
        end = send(case, ch, i, LINE_A, packets, 100 + 7 * i, 160, drop=hole, session=session)
        case.serve(ch, 0, 1, end, session=session, msgs=(1, 3))
        case.check("lost_range", ch, 0, case.missing(ch, 1, end, session))
    case.check("requests_valid")


def t_gap_lossy_fixed(case):
    # three gaps far apart: the first request is lost, then all replies of one request, then
    # one reply frame
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, retry_limit=3, backoff_us=6)
    case.server(0, rtt_us=4, req_drop=(1,), reply_drop=(3,), reply_drop_seq=(402,))
    recovery_channel(case, 204, "pp32le", 0, (0, None), arb=ARB_SINGLE, gap_bound=200)
    packets = packetize(case, 204, 1, 600)
    send(case, 204, 0, LINE_A, packets, 100, 80, drop={100, 101, 250, 251, 400, 401, 402, 403})
    case.serve(204, 0, 1, 601)
    case.check("lost", 204, 0)
    case.check("retries", 204, 100, 2)
    case.check("retries", 204, 250, 2)
    case.check("requests", 0, 6, 6)
    case.check("requests_valid")


def t_gap_held_overlap(case):
    # reply frames straddle the gap and reach into held packets
    case.descriptor(0, "mold")
    case.recovery_session(0, 7, session_id=True)
    case.server(0, rtt_us=4)
    recovery_channel(case, 205, "mold", 0, (0, None), arb=ARB_SINGLE)
    packets = [(1 + 3 * k, 3) for k in range(100)]
    send(case, 205, 0, LINE_A, packets, 100, 80, drop={10, 40, 41, 42, 43}, session=b"OVER")
    case.serve(205, 0, 1, 301, session=b"OVER", cuts=[9, 12, 15, 39, 41, 44, 47])
    case.check("lost", 205, 0)
    case.check("counter", 205, 6, 9, 9)
    case.check("requests_valid")


def t_gap_reply_late(case):
    # b fills the gap after the request left, and the reply arrives as a duplicate
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=12)
    recovery_channel(case, 206, "pp32le", 0, (0, 1), line_wait=1)
    packets = packetize(case, 206, 1, 300)
    holes = {50, 51, 150, 230}
    send(case, 206, 0, LINE_A, packets, 100, 60, drop=holes)
    send(case, 206, 1, LINE_B, packets, 100 + 1150, 60)
    case.serve(206, 0, 1, 301)
    case.check("lost", 206, 0)
    case.check("counter", 206, 6, 0, 0)
    case.check("requests", 0, 3, 10)
    case.check("requests_valid")


def t_gap_backoff(case):
    # a silent server, so every gap is retried to the limit with doubling waits
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, retry_limit=3, backoff_us=4)
    case.server(0, silent=1)
    recovery_channel(case, 207, "pp32le", 0, (0, None), arb=ARB_SINGLE, gap_bound=400)
    packets = packetize(case, 207, 1, 100)
    send(case, 207, 0, LINE_A, packets, 100, 80, drop={30, 31, 32})
    case.check("retries", 207, 30, 4)
    case.check("backoff", 207, 30, 4)
    case.check("lost", 207, 3)
    case.check("requests_valid")


def t_gap_bound_first(case):
    # the bound falls before the next retry, so the gap ends at its bound
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, retry_limit=3, backoff_us=20)
    case.server(0, silent=1)
    recovery_channel(case, 208, "pp32le", 0, (0, None), arb=ARB_SINGLE, gap_bound=30)
    packets = packetize(case, 208, 1, 200)
    send(case, 208, 0, LINE_A, packets, 100, 80, drop={30})
    case.check("retries", 208, 30, 2)
    case.check("lost", 208, 1)
    case.check("marker_flag", 208, FLAG_GAP_BOUND, 1)
    case.check("requests_valid")


def t_gap_token_bucket(case):
    # sixteen channels of one session open gaps together
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, bucket=4, refill_us=2)
    case.server(0, rtt_us=4)
    for i in range(16):
        ch = 210 + i
        recovery_channel(case, ch, "pp32le", 0, (i % 7, None), arb=ARB_SINGLE, gap_bound=600)
        packets = packetize(case, ch, 1, 120)
        send(case, ch, i % 7, LINE_A, packets, 100 + 11 * i, 100, drop={20, 60, 100})
        case.serve(ch, 0, 1, 121)
        case.check("lost", ch, 0)
    case.check("request_rate", 0, 4, 2000)
    case.check("requests", 0, 48, 60)
    case.check("requests_valid")


def t_gap_split(case):
    # one gap of 100 sequences asked for in requests of at most 16
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, max_count=16)
    case.server(0, rtt_us=4)
    recovery_channel(case, 226, "pp32le", 0, (0, None), arb=ARB_SINGLE)
    packets = packetize(case, 226, 1, 400)
    send(case, 226, 0, LINE_A, packets, 100, 40, drop=set(range(100, 200)))
    case.serve(226, 0, 1, 401)
    case.check("lost", 226, 0)
    case.check("counter", 226, 6, 100, 100)
    case.check("request_count_max", 0, 16)
    case.check("requests", 0, 7, 7)
    case.check("requests_valid")


def t_gap_split_wait(case):
    # A retransmission gap [101, 140) splits at 120 while its round waits for the request
    # port, 3 us after the gap opened on channel 380 and 11 us after on channel 381. Neither
    # session has a retry left, so both parts must be asked for in that round.
    case.descriptor(0, "pp32le")
    for ch, port, session, backoff, split_us in ((380, 0, 0, 10, 3), (381, 1, 1, 30, 11)):
        case.recovery_session(session, 7, max_count=3, retry_limit=0, backoff_us=backoff)
        case.server(session, silent=1)
        recovery_channel(case, ch, "pp32le", 0, (port, None), session=session, arb=ARB_SINGLE,
                         line_wait=2, gap_bound=300, first_seq=100)
        start = 200 + 20000 * port
        case.event(start - 100, "req_hold", 1)
        case.packet(port, start, ch, LINE_A, 100)
        case.packet(port, start + 100, ch, LINE_A, 140)
        case.packet(port, start + 100 + split_us * US, ch, LINE_A, 120)
        case.event(start + 100 + split_us * US + 200, "req_hold", 0)
        case.check("requests_cover", ch)
        case.check("lost", ch, 38)
    case.param("exact", "380 381")
    case.check("requests_valid")


def t_gap_grow_wait(case):
    # Four one-sequence gaps, then a fifth missing range that merges into the fourth gap
    # [107, 108) and discards the held 108. On channel 382 the merge comes while the requests
    # wait for the request port and no retry is left, so 108 to 111 must be asked for in that
    # round. On channel 383 it comes after the first round and one retry is left, which must
    # ask for them.
    case.descriptor(0, "pp32le")
    for ch, port, session, retry_limit, grow_us in ((382, 0, 0, 0, 5), (383, 1, 1, 1, 14)):
        case.recovery_session(session, 7, max_count=2, retry_limit=retry_limit, backoff_us=20)
        case.server(session, silent=1)
        recovery_channel(case, ch, "pp32le", 0, (port, None), session=session, arb=ARB_SINGLE,
                         line_wait=3, gap_bound=400, first_seq=100)
        start = 200 + 40000 * port
        if not retry_limit:
            case.event(start - 100, "req_hold", 1)
            case.event(start + 400 + grow_us * US + 1000, "req_hold", 0)
        for k, seq in enumerate((100, 102, 104, 106, 108)):
            case.packet(port, start + 100 * k, ch, LINE_A, seq)
        case.packet(port, start + 400 + grow_us * US, ch, LINE_A, 112)
        case.check("requests_cover", ch)
        case.check("lost", ch, 8)
    case.param("exact", "382 383")
    case.check("requests_valid")


def t_gap_shared_session(case):
    # two channels on one server with the same gap ranges, told apart by their reply ports
    case.descriptor(0, "mold")
    case.recovery_session(0, 7, session_id=True)
    case.server(0, rtt_us=4)
    for ch, port in ((227, 0), (228, 1)):
        recovery_channel(case, ch, "mold", 0, (port, None), arb=ARB_SINGLE)
        packets = [(1 + 2 * k, 2) for k in range(150)]
        send(case, ch, port, LINE_A, packets, 100 + 3 * port, 80, drop=set(range(51, 61)),
             session=b"SHARED")
        case.serve(ch, 0, 1, 301, session=b"SHARED", msgs=(1, 4))
        case.check("lost", ch, 0)
        case.check("counter", ch, 6, 10, 10)
    case.check("requests_valid")


def t_gap_sustained(case):
    # loss on a alone, filled by b, opens about five times as many gaps as there are records
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=4)
    for i in range(32):
        ch = 230 + i
        pa, pb = i % 7, (i + 3) % 7
        recovery_channel(case, ch, "pp32le", 0, (pa, pb), line_wait=5, gap_bound=1000000,
                         quota=128)
        packets = packetize(case, ch, 1, 2000)
        hole = {s for s, _ in packets if case.rng.random() < 0.02}
        send(case, ch, pa, LINE_A, packets, 100 + 13 * i, 160, drop=hole)
        send(case, ch, pb, LINE_B, packets, 300 + 13 * i, 160)
        case.check("lost", ch, 0)
        case.check("counter", ch, 6, 0, 0)
    # at most four gaps per channel are open, so a pool below 256 - 4 * 32 records holds a
    # record that a closed gap did not return
    case.param("pool_floor", 256 - 4 * 32)
    case.event(340000, "pool_free")


def t_gap_snapshot_bounds(case):
    # a stale snapshot is skipped, and one whose last-applied lies above H moves E past it
    case.descriptor(0, "pp32le")
    case.descriptor(1, "snap64le")
    case.channel(240, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_SNAPSHOT, snapshot=1,
                 line_wait=2, gap_bound=200, quota=256)
    case.key(240, LINE_A, 0)
    case.key(240, LINE_SNAPSHOT, 3)
    packets = packetize(case, 240, 1, 160)
    send(case, 240, 0, LINE_A, packets[:60], 100, 60, drop=set(range(41, 46)))
    # both snapshots come after the latest line-wait expiry of the gap [41, 46)
    case.snapshot(3, 100 + 60 * 60 + 3900, 240, 30)
    case.snapshot(3, 100 + 60 * 60 + 4500, 240, 80)
    send(case, 240, 0, LINE_A, packets[60:], 100 + 60 * 60 + 5800, 60)
    case.check("marker", 240, 41, 40, FLAG_COVERED)
    case.check("lost", 240, 40)
    case.check("snapshot", 240, 1)


def t_gap_snapshot_end(case):
    # E = 100 with gap [100, 110), the snapshot begins with L = 149, b fills the gap before
    # the end flag and a has passed 200
    case.descriptor(0, "pp32le")
    case.descriptor(1, "snap64le")
    case.channel(241, "pp32le", 0, recovery=RECOVERY_SNAPSHOT, snapshot=1, line_wait=1,
                 gap_bound=200, quota=512)
    case.key(241, LINE_A, 0)
    case.key(241, LINE_B, 1)
    case.key(241, LINE_SNAPSHOT, 3)
    hole = set(range(100, 110))
    send(case, 241, 0, LINE_A, packetize(case, 241, 1, 260), 100, 20, drop=hole)
    # the snapshot begins after the latest line-wait expiry, and b fills the gap before its end
    opened = 100 + 110 * 20
    for seq in range(100, 110):
        case.packet(1, opened + 5000 + 20 * (seq - 100), 241, LINE_B, seq)
    case.snapshot(3, opened + 4400, 241, 149, packets=4, spacing=800)
    case.check("no_marker_flag", 241, FLAG_COVERED)
    case.check("lost", 241, 0)


def t_gap_quiesce_recovery(case):
    # quiesce while requests are out, the replies then come back below E
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=20)
    recovery_channel(case, 242, "pp32le", 0, (0, None), arb=ARB_SINGLE, gap_bound=300)
    packets = packetize(case, 242, 1, 300)
    send(case, 242, 0, LINE_A, packets[:80], 100, 40, drop={20, 21, 22, 60})
    send(case, 242, 0, LINE_A, packets[80:], 7000, 40)
    case.serve(242, 0, 1, 301)
    word0 = channel_words(arb=ARB_SINGLE, recovery=RECOVERY_RETRANS)[0]
    address = 0x10000 + 0x20 * 242
    case.event(4000, "write", "0x%x" % address, "0x%x" % (word0 & ~1))
    case.event(4050, "chcmd", 242, 1)
    case.event(4100, "status_bit", 242, 4, 1)
    case.event(6000, "write", "0x%x" % address, "0x%x" % word0)
    case.check("lost", 242, 4)
    case.check("counter", 242, 6, 0, 0)
    case.check("requests_valid")


def t_gap_session_recovery(case):
    # the session changes while the reply of the old session is on its way
    case.descriptor(0, "mold")
    case.recovery_session(0, 7, session_id=True)
    case.server(0, rtt_us=20)
    recovery_channel(case, 243, "mold", 0, (0, None), arb=ARB_SINGLE, gap_bound=300)
    old = [(1 + 2 * k, 2) for k in range(50)]
    send(case, 243, 0, LINE_A, old, 100, 60, drop={41, 42}, session=b"ONE")
    send(case, 243, 0, LINE_A, [(1 + 2 * k, 2) for k in range(100)], 100 + 50 * 60, 60,
         session=b"TWO")
    case.serve(243, 0, 1, 101, session=b"ONE")
    case.serve(243, 0, 1, 201, session=b"TWO")
    case.check("lost", 243, 2)
    case.check("marker", 243, 41, 2, FLAG_SESSION_END)
    case.check("counter", 243, 6, 0, 0)
    case.check("requests_valid")


def t_reset_state_gaps(case):
    # reset-state with gaps open and data held behind them, then a new session
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=60)
    lost_mode = dict(arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=300, gap_bound=600)
    recovery_channel(case, 400, "pp32le", 0, (0, None), **lost_mode)
    recovery_channel(case, 401, "pp32le", 0, (1, None), join=1, **lost_mode)
    recovery_channel(case, 402, "pp32le", 0, (2, None), arb=ARB_SINGLE, line_wait=2,
                     gap_bound=300)
    recovery_channel(case, 403, "mold", 1, (3, None), halt=1, **lost_mode)
    recovery_channel(case, 404, "pp32le", 0, (4, None), max_gap=4, to_ring=1, ring=6,
                     **lost_mode)
    case.ring(6, 0x700000000, 14, 0x70001C0)

    # old session, one gap on 400 and 402, two on 401, 403 halted by a new session ID, and on
    # 404 a range wider than max_gap queued behind the gap's held data
    send(case, 400, 0, LINE_A, packetize(case, 400, 1, 30), 100, 40, drop={11})
    send(case, 401, 1, LINE_A, packetize(case, 401, 1, 40), 120, 40, drop={11, 21, 22})
    send(case, 402, 2, LINE_A, packetize(case, 402, 1, 30), 140, 40, drop={11})
    send(case, 403, 3, LINE_A, packetize(case, 403, 1, 30), 160, 40, drop={11}, session=b"ONE")
    send(case, 403, 3, LINE_A, packetize(case, 403, 1, 3), 2000, 40, session=b"TWO")
    send(case, 404, 4, LINE_A, packetize(case, 404, 1, 40), 180, 40,
         drop={11} | set(range(21, 31)))

    # 400 and 402 are disabled first, the others are reset while enabled
    words = {400: channel_words(**lost_mode)[0],
             402: channel_words(arb=ARB_SINGLE, recovery=RECOVERY_RETRANS)[0]}
    for channel, word0 in words.items():
        case.event(3900, "write", "0x%x" % (0x10000 + 0x20 * channel), "0x%x" % (word0 & ~1))
    case.event(3950, "status_bit", 403, 5, 1)
    for channel in (400, 401, 402, 403, 404):
        case.event(4000, "chcmd", channel, 2)
    for channel, word0 in words.items():
        case.event(4500, "write", "0x%x" % (0x10000 + 0x20 * channel), "0x%x" % word0)

    # counters and status once the released records have left
    for port, channel in enumerate((400, 401, 402, 403, 404)):
        case.event(5000, "counters_exact", channel, port)
        for bit in (0, 1, 2, 3, 5):
            case.event(5000, "status_bit", channel, bit, 0)

    # new sessions, 401 joining at its first packet, all ahead of the reply to 402
    send(case, 400, 0, LINE_A, packetize(case, 400, 1, 20), 12000, 40)
    send(case, 401, 1, LINE_A, packetize(case, 401, 1000, 20), 12020, 40)
    send(case, 402, 2, LINE_A, packetize(case, 402, 1, 60), 12040, 40)
    send(case, 403, 3, LINE_A, packetize(case, 403, 1, 20), 12060, 40, session=b"TWO")
    send(case, 404, 4, LINE_A, packetize(case, 404, 1, 20), 12080, 40)
    case.serve(402, 0, 11, 12)
    for port, channel in enumerate((400, 401, 402, 403, 404)):
        case.event(16000, "counters_exact", channel, port)
        case.event(16000, "status_bit", channel, 3, 1)

    for channel in (400, 402, 403):
        case.check("marker", channel, 11, 1, FLAG_SESSION_END)
        case.check("lost", channel, 1)
    case.check("marker", 401, 11, 1, FLAG_SESSION_END)
    case.check("marker", 401, 21, 2, FLAG_SESSION_END)
    case.check("lost", 401, 3)
    case.check("marker", 404, 11, 1, FLAG_SESSION_END)
    case.check("marker", 404, 21, 10, 0)
    case.check("lost", 404, 11)
    case.check("retries", 402, 11, 1)
    case.check("requests", 0, 1, 1)
    case.check("counter", 402, 6, 0, 0)
    case.check("requests_valid")


def t_gap_wrap32_recovered(case):
    # a gap across the 32-bit wrap recovered from 32-bit replies
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=4)
    wrap = 1 << 32
    recovery_channel(case, 244, "pp32le", 0, (0, None), arb=ARB_SINGLE, first_seq=wrap - 16)
    packets = packetize(case, 244, wrap - 16, 60)
    send(case, 244, 0, LINE_A, packets, 100, 80, drop=set(range(wrap - 3, wrap + 3)))
    case.serve(244, 0, wrap - 16, wrap + 44)
    case.check("lost", 244, 0)
    case.check("counter", 244, 6, 6, 6)
    case.check("requests_valid")


# counterexamples of the protocol models

def t_cx_forward(case):
    # packets s and s + 3 one cycle apart on two ports, with a maximum gap of one
    case.descriptor(0, "pp32le")
    case.channel(245, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=2, gap_bound=20,
                 max_gap=1, quota=64)
    case.key(245, LINE_A, 0)
    case.key(245, LINE_B, 1)
    case.close_copies = True
    case.param("order_free", 1)
    seq = 1
    case.packet(0, 100, 245, LINE_A, seq)
    seq += 1
    for episode in range(100):
        base = 400 + 300 * episode
        case.packet(0, base, 245, LINE_A, seq)
        case.packet(1, base + 1, 245, LINE_B, seq + 3)
        seq += 4
    case.check("lost_range", 245, 200, 300)


def t_cx_anchor_pool(case):
    # two channels release from the shared node pool while the delivery-order queue is full
    case.descriptor(0, "pp32le")
    case.sizes = (4, 12)
    for ch, port in ((246, 0), (247, 1)):
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=5,
                     gap_bound=40, quota=128)
        case.key(ch, LINE_A, port)
        seq = 1
        for episode in range(150):
            base = 200 + 120 * episode + 7 * port
            order = [seq + 1, seq, seq + 2, seq + 3]
            for k, s in enumerate(order):
                case.packet(port, base + 5 * k, ch, LINE_A, s)
            seq += 4
        case.check("lost", ch, 0)
    case.param("tready_pct", 35)
    case.check("counter", 246, 4, 0, 0)


def t_cx_new_marker(case):
    # gap [E, E + 1), heartbeat marks [E + 1, E + 3) lost, the gap's marker is popped as
    # packet E + 5 arrives
    case.descriptor(0, "pp32le")
    case.channel(248, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=1,
                 gap_bound=4, max_gap=1, quota=64)
    case.key(248, LINE_A, 0)
    end = marker_sweep(case, 248, 0, 120, 2, 6, 1)
    case.check("lost", 248, case.missing(248, 1, end))


def t_cx_lost_behind_gap(case):
    # gap [E, E + 1), packet E + 3 marks [E + 1, E + 3) lost, then b fills E
    case.descriptor(0, "pp32le")
    case.channel(249, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=4, gap_bound=40,
                 max_gap=1, quota=64)
    case.key(249, LINE_A, 0)
    case.key(249, LINE_B, 1)
    seq = 1
    case.packet(0, 100, 249, LINE_A, seq)
    seq += 1
    for episode in range(60):
        base = 400 + 1500 * episode
        case.packet(0, base, 249, LINE_A, seq + 1, heartbeat=True)
        case.packet(0, base + 60, 249, LINE_A, seq + 3)
        case.packet(1, base + 200 + 10 * episode, 249, LINE_B, seq)
        case.check("marker", 249, seq + 1, 2, 0)
        seq += 4
    case.check("lost", 249, 120)


def t_cx_snapshot_recheck(case):
    # gap [1, 2) in recovery, snapshot begins with L = 3, packet 1 fills the gap, packet 5
    # marks [3, 5) lost, then the end
    case.descriptor(0, "pp64le")
    case.descriptor(1, "snap64le")
    case.channel(250, "pp64le", 0, arb=ARB_SINGLE, recovery=RECOVERY_SNAPSHOT, snapshot=1,
                 line_wait=2, gap_bound=40, max_gap=1, first_seq=0, quota=64)
    case.key(250, LINE_A, 0)
    case.key(250, LINE_SNAPSHOT, 3)
    case.packet(0, 100, 250, LINE_A, 0, session=b"CX")
    case.packet(0, 200, 250, LINE_A, 2, session=b"CX")
    case.snapshot(3, 4900, 250, 3, packets=2, spacing=600)
    case.packet(0, 5000, 250, LINE_A, 1, session=b"CX")
    case.packet(0, 5100, 250, LINE_A, 5, session=b"CX")
    send(case, 250, 0, LINE_A, packetize(case, 250, 6, 20), 6000, 60, session=b"CX")
    case.check("no_marker_flag", 250, FLAG_COVERED)
    case.check("marker", 250, 3, 2, 0)
    case.check("lost", 250, 2)


def t_cx_expiry_tag(case):
    # a restart swept across the expiry of an old-session gap, with a new-session gap that b
    # fills inside its own line wait
    case.descriptor(0, "mold")
    case.recovery_session(0, 7, session_id=True)
    case.server(0, rtt_us=4)
    line_wait = 4
    recovery_channel(case, 251, "mold", 0, (0, 1), line_wait=line_wait, gap_bound=60)
    base = 200
    for episode in range(40):
        session = b"EXP%02d" % episode
        packets = [(s, 1) for s in range(3, 21)]
        send(case, 251, 0, LINE_A, packets, base, 40, drop={10, 11}, session=session)
        case.packet(1, base + 3 * line_wait * US // 4, 251, LINE_B, 1, 2, session=session)
        case.serve(251, 0, 1, 21, session=session)
        # the next session starts around the expiry of this one's gap [10, 12)
        opened = base + 9 * 40
        base = opened + line_wait * US - 300 + 16 * episode
    case.check("no_request", 251, 1, 3)
    case.check("requests_valid")


def t_gap_snapshot_held(case):
    # gaps [40, 46) and [61, 67) with held data between them, and a snapshot whose L + 1 = 54
    # lands inside the held packet [52, 55), which is trimmed at release
    case.descriptor(0, "mold")
    case.descriptor(1, "snap64le")
    case.channel(252, "mold", 0, arb=ARB_SINGLE, recovery=RECOVERY_SNAPSHOT, snapshot=1,
                 line_wait=2, gap_bound=60, quota=256)
    case.key(252, LINE_A, 0)
    case.key(252, LINE_SNAPSHOT, 3)
    packets = [(1 + 3 * k, 3) for k in range(60)]
    send(case, 252, 0, LINE_A, packets[:50], 100, 80, drop={40, 43, 61, 64}, session=b"HELD")
    case.snapshot(3, 100 + 22 * 80 + 5000, 252, 53)
    send(case, 252, 0, LINE_A, packets[50:], 9000, 80, session=b"HELD")
    case.check("marker", 252, 40, 14, FLAG_COVERED)
    case.check("marker", 252, 61, 6, FLAG_GAP_BOUND)
    case.check("lost", 252, 20)
    case.check("snapshot", 252, 1)


def t_gap_snapshot_straddle(case):
    # gap [41, 51) and a snapshot with L = 45, so the gap straddles L + 1 and shrinks to
    # [46, 51), which b fills afterwards
    case.descriptor(0, "pp32le")
    case.descriptor(1, "snap64le")
    case.channel(253, "pp32le", 0, recovery=RECOVERY_SNAPSHOT, snapshot=1, line_wait=2,
                 gap_bound=80, quota=256)
    case.key(253, LINE_A, 0)
    case.key(253, LINE_B, 1)
    case.key(253, LINE_SNAPSHOT, 3)
    packets = packetize(case, 253, 1, 120)
    send(case, 253, 0, LINE_A, packets, 100, 60, drop=set(range(41, 51)))
    opened = 100 + 50 * 60
    case.snapshot(3, opened + 5000, 253, 45)
    for seq in range(46, 51):
        case.packet(1, opened + 7000 + 40 * (seq - 46), 253, LINE_B, seq)
    case.check("marker", 253, 41, 5, FLAG_COVERED)
    case.check("lost", 253, 5)
    case.check("snapshot", 253, 1)


def t_snapshot_held_lost(case):
    # gap [0, 1) with [1, 3) held, a snapshot begins with L = 4, a heartbeat then queues [3, N)
    # lost behind the gap, and the end flag covers [0, 5). With N = 6 on channel 254 only
    # [5, 6) is left of the range, and with N = 5 on channel 255 nothing is.
    case.descriptor(0, "mold")
    case.descriptor(1, "snap64le")
    case.recovery_session(0, 7, snapshot_request=1)
    session = b"HELDLOST"
    for channel, port, start, next_expected in ((254, 0, 200, 6), (255, 1, 900, 5)):
        case.channel(channel, "mold", 0, arb=ARB_SINGLE, recovery=RECOVERY_SNAPSHOT,
                     snapshot=1, line_wait=2, gap_bound=60, max_gap=next_expected - 4,
                     first_seq=0, quota=64, reply_port=reply_port(channel))
        case.key(channel, LINE_A, port)
        case.key(channel, LINE_SNAPSHOT, 3)
        case.packet(port, start, channel, LINE_A, 1, 2, session=session)

        # the begin flag comes after the latest line-wait expiry of [0, 1)
        case.snapshot(3, start + 5000, channel, 4, packets=2, spacing=1200)
        case.packet(port, start + 5600, channel, LINE_A, next_expected, heartbeat=True,
                    session=session)
        packets = [(next_expected + 2 * k, 2) for k in range(10)]
        send(case, channel, port, LINE_A, packets, start + 7800, 80, session=session)
        case.check("marker", channel, 0, 5, FLAG_COVERED)
        case.check("snapshot", channel, 4)

    case.check("marker", 254, 5, 1, 0)
    case.check("lost", 254, 6)
    case.check("counter", 254, 7, 6, 6)
    case.check("lost", 255, 5)
    case.check("counter", 255, 7, 5, 5)
    case.check("requests", 0, 2, 8)
    case.check("requests_valid")
    case.param("exact", "254 255")
    case.param("cover", "snapshot_covered lost_behind_gap lost_trimmed")


def snapshot_part(case, port, cycle, channel, first, count, last_applied, flags):
    fmt = Format("snap64be")
    messages = [fmt.message(channel + 1024, first + i, (4, 24)) for i in range(count)]
    payload = fmt.payload(first, messages, last_applied=last_applied, flags=flags)
    case.add_frame(port, cycle, case.fast_frame(channel, LINE_SNAPSHOT, port, payload))


def snapshot_trim_channel(case, channel, port, start, live, last_applied, tail):
    # [90, 100) and then the live packets (sequence, count, line; count 0 for a heartbeat)
    # 100 cycles apart, so that the first of them opens the gap at 100. The snapshot's five
    # messages come in two packets after the latest line-wait expiry of that gap.
    case.channel(channel, "m64be", 0, recovery=RECOVERY_SNAPSHOT, snapshot=1, line_wait=3,
                 gap_bound=100, max_gap=3, first_seq=90, quota=64,
                 reply_port=reply_port(channel))
    case.key(channel, LINE_A, port)
    case.key(channel, LINE_RETRANS, port)
    case.key(channel, LINE_SNAPSHOT, 6)
    case.packet(port, start, channel, LINE_A, 90, 10)
    for k, (seq, count, line) in enumerate(live):
        case.packet(port, start + 100 * (k + 1), channel, line, seq, count, heartbeat=not count)

    at = start + 100 + 15 * US
    snapshot_part(case, 6, at, channel, 0, 3, last_applied, SNAPSHOT_BEGIN)
    snapshot_part(case, 6, at + 100, channel, 3, 2, last_applied, SNAPSHOT_END)
    case.packet(port, at + 2000, channel, LINE_A, tail, 2)
    case.check("snapshot", channel, 5)


def snapshot_trim_setup(case, channels, cover="snapshot_covered lost_trimmed"):
    case.descriptor(0, "m64be")
    case.descriptor(1, "snap64be")
    case.recovery_session(0, 7, max_count=5, snapshot_request=1)
    case.param("exact", " ".join(str(c) for c in channels))
    case.param("cover", cover)


def t_snapshot_trim_lost(case):
    # Gap [100, 102) with [102, 104) held, [104, 110) wider than max_gap queued behind it and
    # [110, 112) held behind that. The snapshot's L = 106 puts C = 107 inside the queued range,
    # which must leave as [107, 110).
    snapshot_trim_setup(case, (300,))
    snapshot_trim_channel(case, 300, 0, 200, [(102, 2, LINE_A), (110, 2, LINE_A)], 106, 112)
    case.check("marker", 300, 100, 7, FLAG_COVERED)
    case.check("marker", 300, 107, 3, 0)
    case.check("lost", 300, 10)
    case.check("counter", 300, 7, 10, 10)
    case.check("counter", 300, 6, 5, 5)


def t_snapshot_trim_edges(case):
    # Channel 301 has C at the end of the queued range [104, 110) and channel 302 above it,
    # inside the held [110, 112), so neither range leaves. On channel 303 a heartbeat opens the
    # gap, so the queued range [102, 108) is the first element of its segment. On channel 304
    # the range waits behind a second gap. Channels 305 and 306 hold a retransmission packet
    # [101, 103) ahead of [103, 105), and C = 102 and 104 trim it, which takes the trimmed
    # messages out of RECOVERED again.
    snapshot_trim_setup(case, range(301, 307), "snapshot_covered lost_trimmed recovered_trimmed")
    runs = (
        (301, [(102, 2, LINE_A), (110, 2, LINE_A)], 109, 112),
        (302, [(102, 2, LINE_A), (110, 2, LINE_A)], 110, 112),
        (303, [(102, 0, LINE_A), (108, 2, LINE_A)], 104, 110),
        (304, [(101, 1, LINE_A), (103, 1, LINE_A), (110, 2, LINE_A)], 106, 112),
        (305, [(103, 2, LINE_A), (101, 2, LINE_RETRANS)], 101, 105),
        (306, [(103, 2, LINE_A), (101, 2, LINE_RETRANS)], 103, 105),
    )
    for port, (channel, live, last_applied, tail) in enumerate(runs):
        snapshot_trim_channel(case, channel, port, 200 + 50 * port, live, last_applied, tail)
    case.check("marker", 301, 100, 10, FLAG_COVERED)
    case.check("lost", 301, 10)
    case.check("counter", 301, 7, 10, 10)
    case.check("marker", 302, 100, 11, FLAG_COVERED)
    case.check("lost", 302, 11)
    case.check("counter", 302, 7, 11, 11)
    case.check("marker", 303, 100, 5, FLAG_COVERED)
    case.check("marker", 303, 105, 3, 0)
    case.check("lost", 303, 8)
    case.check("counter", 303, 7, 8, 8)
    case.check("marker", 304, 100, 7, FLAG_COVERED)
    case.check("marker", 304, 107, 3, 0)
    case.check("lost", 304, 10)
    case.check("counter", 304, 7, 10, 10)
    case.check("marker", 305, 100, 2, FLAG_COVERED)
    case.check("lost", 305, 2)
    case.check("recovered", 305, 1)
    case.check("counter", 305, 6, 6, 6)
    case.check("marker", 306, 100, 4, FLAG_COVERED)
    case.check("lost", 306, 4)
    case.check("counter", 306, 6, 5, 5)


def t_snapshot_trim_two(case):
    # two queued ranges, [104, 110) and [112, 118), in the segment behind gap [100, 102), with
    # C = 115 inside the second on channel 307 and C = 107 inside the first on channel 308
    snapshot_trim_setup(case, (307, 308))
    live = [(102, 2, LINE_A), (110, 2, LINE_A), (118, 2, LINE_A)]
    snapshot_trim_channel(case, 307, 0, 200, live, 114, 120)
    snapshot_trim_channel(case, 308, 1, 250, live, 106, 120)
    case.check("marker", 307, 100, 15, FLAG_COVERED)
    case.check("marker", 307, 115, 3, 0)
    case.check("lost", 307, 18)
    case.check("counter", 307, 7, 18, 18)
    case.check("marker", 308, 100, 7, FLAG_COVERED)
    case.check("marker", 308, 107, 3, 0)
    case.check("marker", 308, 112, 6, 0)
    case.check("lost", 308, 16)
    case.check("counter", 308, 7, 16, 16)


def t_reset_state_busy(case):
    # reset-state while packets of the channel are in flight on two ports, with gaps open, data
    # held, a request out or a snapshot in progress, and the next packets right behind it
    case.param("order_search", 1)
    case.param("exact", "410 411 413")
    case.descriptor(0, "pp32le")
    case.descriptor(2, "snap64le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=40)
    lost_mode = dict(recovery=RECOVERY_LOST, line_wait=300, gap_bound=600)

    # first arrival on ports 0 and 1, two gaps open at the first command and one at the second
    recovery_channel(case, 410, "pp32le", 0, (0, 1), join=1, **lost_mode)
    packets = packetize(case, 410, 1, 100)
    both = {11, 12, 25, 60, 61}
    send(case, 410, 0, LINE_A, packets, 100, 40, drop=both | {30})
    send(case, 410, 1, LINE_B, packets, 120, 40, drop=both | {45})
    case.event(1700, "chcmd", 410, 2)
    case.event(3000, "chcmd", 410, 2)

    # the request for [11, 12) is out, and its reply comes back into the new session
    recovery_channel(case, 411, "pp32le", 0, (2, None), arb=ARB_SINGLE, join=1, line_wait=2,
                     gap_bound=300)
    send(case, 411, 2, LINE_A, packetize(case, 411, 1, 200), 140, 40, drop={11})
    case.serve(411, 0, 11, 12)
    case.event(5000, "chcmd", 411, 2)

    # a snapshot in progress, whose last two packets come after the command
    case.channel(413, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_SNAPSHOT, snapshot=2,
                 join=1, line_wait=2, gap_bound=200, quota=256)
    case.key(413, LINE_A, 5)
    case.key(413, LINE_SNAPSHOT, 6)
    send(case, 413, 5, LINE_A, packetize(case, 413, 1, 150), 100, 60, drop=set(range(41, 46)))
    opened = 100 + 45 * 60
    case.snapshot(6, opened + 5000, 413, 80, packets=4, spacing=300)
    case.event(opened + 5000 + 450, "chcmd", 413, 2)

    for first, count in ((11, 2), (25, 1), (60, 2)):
        case.check("marker", 410, first, count, FLAG_SESSION_END)
    case.check("marker", 413, 41, 5, FLAG_SESSION_END)
    case.check("snapshot", 413, 1)
    case.check("retries", 411, 11, 1)
    case.check("requests", 0, 1, 1)
    case.check("counter", 411, 6, 0, 0)
    case.check("requests_valid")


def t_reset_state_first_seq(case):
    # reset-state under traffic with a lost range wider than max_gap queued behind the held data,
    # so that the next packet starts a session at first_seq and marks the range below it lost,
    # on 412 while the released data is still leaving and on 414 after a pause
    case.param("order_search", 1)
    case.param("exact", "412 414")
    case.descriptor(1, "mold")
    lost_mode = dict(recovery=RECOVERY_LOST, line_wait=300, gap_bound=600, max_gap=4)
    packets = [(1 + 2 * k, 2) for k in range(60)]
    both = {17} | set(range(29, 35))
    for channel, ports, pauses in ((412, (3, 4), ()), (414, (5, 6), ((2000, 3000),))):
        recovery_channel(case, channel, "mold", 1, ports, **lost_mode)
        send(case, channel, ports[0], LINE_A, packets, 110, 50, drop=both, session=b"ONE",
             pauses=pauses)
        send(case, channel, ports[1], LINE_B, packets, 135, 50, drop=both, session=b"ONE",
             pauses=pauses)
        case.check("marker", channel, 17, 2, FLAG_SESSION_END)
        case.check("marker", channel, 29, 6, 0)
    case.event(2000, "chcmd", 412, 2)
    case.event(2005, "chcmd", 414, 2)


def t_session_first_seq(case):
    # a session change on two mold A/B channels with a gap open, data held and a range wider
    # than max_gap queued behind it, so that the packet of the new session restarts at
    # first_seq right behind the released data, and marks the range below it lost
    case.param("exact", "415 416")
    case.descriptor(1, "mold")
    options = dict(recovery=RECOVERY_LOST, line_wait=300, gap_bound=600, max_gap=4)
    recovery_channel(case, 415, "mold", 1, (0, 1), **options)
    recovery_channel(case, 416, "mold", 1, (2, 3), join=1, **options)
    packets = [(1 + 2 * k, 2) for k in range(60)]
    both = {17} | set(range(29, 35))
    for channel, ports in ((415, (0, 1)), (416, (2, 3))):
        for port, line, offset in ((ports[0], LINE_A, 0), (ports[1], LINE_B, 25)):
            send(case, channel, port, line, packets[:38], 110 + offset, 50, drop=both,
                 session=b"ONE")
            send(case, channel, port, line, packets[38:], 110 + 38 * 50 + offset, 50,
                 session=b"TWO")
        case.check("marker", channel, 17, 2, FLAG_SESSION_END)
        case.check("marker", channel, 29, 6, 0)


def t_gap_expiry_sweep(case):
    # 24 channels, each with three gaps and deadlines of its own: the line wait in mark-lost
    # mode, a bound ahead of the line wait, the end of a retry schedule or a bound ahead of it,
    # and the bound of a snapshot channel that gets no snapshot
    case.descriptor(0, "pp32le")
    case.descriptor(1, "snap64le")
    give_up = {}
    for index, backoff, limit in ((0, 4, 1), (1, 6, 2), (2, 10, 0)):
        case.recovery_session(index, 7, backoff_us=backoff, retry_limit=limit, bucket=16)
        case.server(index, silent=1)
        give_up[index] = backoff * ((2 << limit) - 1)
    channels = []
    for n in range(24):
        channel = 420 + n
        port = n % 6
        kind = n % 4
        options = dict(arb=ARB_SINGLE, quota=512, max_gap=64)
        if kind == 0:
            options.update(recovery=RECOVERY_LOST, line_wait=4 + 2 * n, gap_bound=24 + 2 * n)
        elif kind == 1:
            options.update(recovery=RECOVERY_LOST, gap_bound=5 + 2 * n, line_wait=30 + 2 * n)
        elif kind == 2:
            session = (n // 4) % 3
            line_wait = 2 + n % 5
            end = line_wait + give_up[session]
            bound = end - 12 if end - 12 > line_wait + 1 else end + 15
            options.update(recovery=RECOVERY_RETRANS, session=session, line_wait=line_wait,
                           gap_bound=bound)
        else:
            options.update(recovery=RECOVERY_SNAPSHOT, snapshot=1, line_wait=2,
                           gap_bound=10 + 2 * n)
        recovery_channel(case, channel, "pp32le", 0, (port, None), **options)
        drop = {8 + n % 5} | {20 + n % 7, 21 + n % 7} | set(range(45 + n % 4, 48 + n % 4))
        send(case, channel, port, LINE_A, packetize(case, channel, 1, 150), 100 + 7 * n, 160,
             drop=drop)
        case.check("lost", channel, len(drop))
        channels.append(channel)
    case.param("exact", " ".join(str(c) for c in channels))
    case.param("follow", "420 421 422 423")
    case.check("requests_valid")


# same-queue and same-record hazards at the ports

def t_gap_swap_rate(case):
    # adjacent packets swapped at line rate every two to nine packets, so that the gap command
    # of one swap meets the release pops of the one before it
    case.descriptor(0, "pp32le")
    case.sizes = (13, 13)
    for port in range(4):
        ch = 260 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=20,
                     gap_bound=100, quota=256)
        case.key(ch, LINE_A, port)
        order = list(range(1, 2001))
        k = 2 + port
        while k + 2 < len(order):
            order[k], order[k + 1] = order[k + 1], order[k]
            k += 2 + case.rng.randint(0, 7)
        for n, seq in enumerate(order):
            case.packet(port, 100 + 3 * port + (n * 1032) // 100, ch, LINE_A, seq)
        case.check("lost", ch, 0)
        case.check("counter", ch, 4, 0, 0)


def t_gap_fill_pair(case):
    # gaps [k + 1] and [k + 3], b fills the first and the retransmission line the second,
    # swept from 12 cycles before to 36 cycles after the first fill
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    for ch, fmt, desc, first_port in ((264, "pp32le", 0, 0), (265, "mold", 1, 3)):
        case.channel(ch, fmt, desc, recovery=RECOVERY_LOST, line_wait=20, gap_bound=100,
                     quota=128)
        for line, port in ((LINE_A, first_port), (LINE_B, first_port + 1),
                           (LINE_RETRANS, first_port + 2)):
            case.key(ch, line, port)
        session = b"PAIR" if fmt == "mold" else b""
        seq = 1
        for episode in range(49):
            base = 200 + 400 * episode + first_port
            n = [case.rng.randint(1, 3) if fmt == "mold" else 1 for _ in range(6)]
            starts = [seq + sum(n[:i]) for i in range(6)]
            for i, at in ((0, 0), (2, 20), (4, 40), (5, 60)):
                case.packet(first_port, base + at, ch, LINE_A, starts[i], n[i], session=session)
            case.packet(first_port + 1, base + 140, ch, LINE_B, starts[1], n[1], session=session)
            case.packet(first_port + 2, base + 128 + episode, ch, LINE_RETRANS, starts[3], n[3],
                        session=session)
            seq = starts[5] + n[5]
        case.check("lost", ch, 0)
    case.close_copies = True


def t_gap_ab_adjacent(case):
    # b one packet behind a, so that a opens a gap and b fills it in the next decision of the
    # channel: on one port four cycles apart, and on two ports one cycle apart
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=2)
    case.close_copies = True
    case.param("order_free", 1)
    count = 600
    for ch, port_a, port_b, lag in ((266, 0, 0, 4), (267, 2, 3, 1)):
        recovery_channel(case, ch, "pp32le", 0, (port_a, None), line_wait=2, quota=512)
        case.key(ch, LINE_B, port_b)
        # the last sequences are sent on at least one line, because nothing would reveal them
        lost_a = {s for s in range(1, count - 2) if case.rng.random() < 0.08}
        lost_b = {s for s in range(1, count - 2) if case.rng.random() < 0.08}
        for i in range(count + 1):
            base = 100 + 24 * i + 5 * port_a
            if i + 1 <= count and i + 1 not in lost_a:
                case.packet(port_a, base, ch, LINE_A, i + 1)
            if i >= 1 and i not in lost_b:
                case.packet(port_b, base + lag, ch, LINE_B, i)
        both = len(lost_a & lost_b)
        case.serve(ch, 0, 1, count + 1)
        case.check("lost", ch, 0)
        case.check("counter", ch, 6, both, both)
    case.check("requests_valid")


def t_gap_reply_wait(case):
    # a retransmission-line packet fills a one-sequence gap at a delay swept in 40-cycle steps
    # from 1 us before to 8 us after the line wait, in retransmission and mark-lost mode
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, silent=1)
    line_wait = 3
    case.param("timer_margin_ns", 9000)
    case.param("order_search", 1)
    case.param("exact", "268 269 270 271")
    sweeps = ((-400, 1400), (1400, 3200))
    for index, (mode, (low, high)) in enumerate(
            [(m, s) for m in (RECOVERY_RETRANS, RECOVERY_LOST) for s in sweeps]):
        ch, port = 268 + index, index
        recovery_channel(case, ch, "pp32le", 0, (port, None), arb=ARB_SINGLE, recovery=mode,
                         line_wait=line_wait, gap_bound=400, quota=64)
        case.key(ch, LINE_RETRANS, port)
        seq = 1
        base = 200 + 5 * port
        for delay in range(low, high, 40):
            case.packet(port, base, ch, LINE_A, seq)
            case.packet(port, base + 20, ch, LINE_A, seq + 2)
            case.packet(port, base + 24 + line_wait * US + delay, ch, LINE_RETRANS, seq + 1)
            case.packet(port, base + line_wait * US + 3800, ch, LINE_A, seq + 3)
            seq += 4
            base += line_wait * US + 4000
        if mode == RECOVERY_RETRANS:
            case.check("lost", ch, 0)
    case.check("requests_valid")


def t_gap_after_reset(case):
    # gaps opened by the first packets after programming, and again after a reset whose frames
    # wait and leave back to back once the block is programmed, with few table writes so that
    # they follow the end of initialization closely
    case.descriptor(0, "pp32le")
    for port in range(3):
        ch = 270 + port
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=5, gap_bound=40,
                     quota=64)
        case.key(ch, LINE_A, port)
        if port == 0:
            case.key(ch, LINE_B, port)
        for start in (0, 6001):
            for k, seq in enumerate(range(3, 12)):
                case.packet(port, start + 4 * k, ch, LINE_A, seq)
            if port == 0:
                for k, seq in enumerate((1, 2)):
                    case.packet(port, start + 40 + 4 * k, ch, LINE_B, seq)
        if port:
            case.check("marker_time", ch, 1, 5)
            case.check("lost", ch, 2)
        else:
            case.check("lost", ch, 0)
    case.event(6000, "reset", 16, "hold")


def t_gap_pairwise(case):
    # every port at line rate carries a of one channel and b of the one before it, a swapped
    # in pairs and b placed between the two packets of each pair, so that b fills every gap
    case.descriptor(0, "pp32le")
    case.sizes = (13, 13)
    case.close_copies = True
    case.param("order_free", 1)
    pairs = 1500
    offset_x100, slot_x100 = 774, 1032
    for ch_index in range(8):
        ch = 280 + ch_index
        port_a, port_b = ch_index, (ch_index + 1) % 8
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=20, gap_bound=100,
                     quota=64)
        case.key(ch, LINE_A, port_a)
        case.key(ch, LINE_B, port_b)
        # port 0 starts 6 slots early for the b copies of channel 287 to keep its offset
        shift = 6 if port_b == 0 else 0
        for m in range(2 * pairs):
            seq = m + 2 if m % 2 == 0 else m
            slot = 2 * m
            case.packet(port_a, 100 + (port_a * offset_x100 + slot * slot_x100) // 100, ch,
                        LINE_A, seq)
            slot = 2 * m + 1 + shift
            case.packet(port_b, 100 + (port_b * offset_x100 + slot * slot_x100) // 100, ch,
                        LINE_B, m + 1)
        case.check("lost", ch, 0)
        case.check("counter", ch, 7, 0, 0)


def t_gap_pool_deadline(case, line_wait=20):
    # 64 channels open four gaps each within a microsecond, all 256 records, on one line wait;
    # half end as markers and half are filled by replies, and a packet that would split a gap
    # while no record is free is dropped
    case.descriptor(0, "pp32le")
    case.param("order_search", 1)
    case.param("exact", " ".join(str(300 + i) for i in range(64)))
    for session in range(8):
        case.recovery_session(session, 7, bucket=16, refill_us=1)
        case.server(session, rtt_us=4)
    split_channel = 300
    opened = 2000
    for i in range(64):
        ch, port = 300 + i, i % 8
        mode = RECOVERY_LOST if i % 2 == 0 else RECOVERY_RETRANS
        recovery_channel(case, ch, "pp32le", 0, (port, None), arb=ARB_SINGLE, recovery=mode,
                         session=(i // 2) % 8, line_wait=line_wait, gap_bound=line_wait + 10,
                         quota=64)
        case.packet(port, 100 + 8 * i, ch, LINE_A, 1)
        seqs = (3, 5, 7, 12) if ch == split_channel else (3, 5, 7, 9)
        for k, seq in enumerate(seqs):
            case.packet(port, opened + 32 * k + 4 * (i // 8), ch, LINE_A, seq)
        if mode == RECOVERY_RETRANS:
            case.serve(ch, (i // 2) % 8, 1, 10)
            case.check("lost", ch, 0)
        else:
            case.check("lost", ch, 7 if ch == split_channel else 4)
            for first in (2, 4, 6) if ch == split_channel else (2, 4, 6, 8):
                case.check("marker_time", ch, first, line_wait)
    # 128 markers wait for pipeline slots, one every eight cycles, behind each other
    case.param("timer_slot_ns", 1000 + 128 * 8 * 1000 // CLOCK_MHZ)
    case.packet(0, opened + 1000, split_channel, LINE_A, 10)
    case.event(opened + 1500, "expect_mask", "0x28", "0x0", "0x1ff")
    case.param("cover", "split_no_record")
    case.check("requests_valid")


def t_gap_pool_cascade(case):
    # the same on a 300 us line wait, so that all 256 records pass through level 1 of the wheel
    t_gap_pool_deadline(case, line_wait=300)


def t_gap_class_change(case):
    # channel 350 has gaps filled by b while it changes from class 0 to 3 and back, each time
    # disabled and quiesced, beside two busy channels of other classes
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.param("tready_pct", 60)
    case.param("tready_stall", 300)
    case.channel(350, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=10, gap_bound=60,
                 quota=128)
    case.key(350, LINE_A, 0)
    case.key(350, LINE_B, 1)
    pauses = ((5600, 1800), (13600, 1800))
    packets = packetize(case, 350, 1, 600)

    # no loss on a just before a pause, so that no gap is open at the quiesce, and b 20 cycles
    # off the slots of a
    def quiet(index):
        cycle = 100 + 40 * index
        cycle += 1800 if cycle >= 5600 else 0
        return not (5200 <= cycle < 5600 or 13200 <= cycle < 13600)
    drop = {s for i, (s, _) in enumerate(packets) if quiet(i) and case.rng.random() < 0.08}

    # except packet 291, whose gap is open at the second quiesce because its b copy comes
    # after the pause
    drop.add(packets[291][0])
    send(case, 350, 0, LINE_A, packets, 100, 40, drop=drop, pauses=pauses)
    send(case, 350, 1, LINE_B, packets, 320, 40, pauses=pauses)
    case.check("lost", 350, 1)
    case.check("marker", 350, packets[291][0], 1, FLAG_QUIESCE)
    case.param("exact", "350 351 352")
    for ch, fmt, desc, port, klass in ((351, "pp32le", 0, 2, 3), (352, "mold", 1, 3, 1)):
        case.channel(ch, fmt, desc, arb=ARB_SINGLE, klass=klass, recovery=RECOVERY_LOST,
                     line_wait=10, gap_bound=60, quota=128)
        case.key(ch, LINE_A, port)
        session = b"CLS" if fmt == "mold" else b""
        packets = packetize(case, ch, 1, 900, msgs=(1, 4))
        order = list(range(len(packets)))
        for i in range(5, len(order) - 1, 37):
            order[i], order[i + 1] = order[i + 1], order[i]
        for n, i in enumerate(order):
            case.packet(port, 120 + 24 * n, ch, LINE_A, packets[i][0], packets[i][1],
                        session=session)
        case.check("lost", ch, 0)
    address = 0x10000 + 0x20 * 350
    for at, klass in ((6000, 3), (14000, 0)):
        word0 = channel_words(recovery=RECOVERY_LOST, klass=klass)[0]
        old = channel_words(recovery=RECOVERY_LOST, klass=3 - klass)[0]
        case.event(at, "write", "0x%x" % address, "0x%x" % (old & ~1))
        case.event(at + 50, "chcmd", 350, 1)
        case.event(at + 100, "status_bit", 350, 4, 1)
        case.event(at + 600, "write", "0x%x" % address, "0x%x" % word0)


def t_gap_direct_leave(case):
    # one swap, then in-order packets whose first one is swept by one cycle per episode across
    # the leave of the released element
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    for port in range(6):
        ch = 354 + port
        fmt, desc = ("pp32le", 0) if port < 4 else ("mold", 1)
        case.channel(ch, fmt, desc, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=20,
                     gap_bound=100, quota=128)
        case.key(ch, LINE_A, port)
        session = b"LEAVE" if fmt == "mold" else b""
        seq = 1
        for episode in range(150):
            base = 200 + 300 * episode + 3 * port
            n = [case.rng.randint(1, 3) if fmt == "mold" else 1 for _ in range(8)]
            starts = [seq + sum(n[:i]) for i in range(8)]
            delay = 4 + (episode + 9 * port) % 37
            at = base + 24 + delay
            timing = [(0, base), (2, base + 12), (1, base + 24)]
            timing += [(i, at + 11 * (i - 3)) for i in range(3, 8)]
            for i, cycle in timing:
                case.packet(port, cycle, ch, LINE_A, starts[i], n[i], session=session)
            seq = starts[7] + n[7]
        case.check("lost", ch, 0)


def t_gap_split_packet(case):
    # packets inside a gap split it, filled in the end, or left to expire so that both parts
    # end at the parent's line wait, and a packet that would make a fifth gap is dropped
    case.descriptor(0, "pp32le")
    case.descriptor(1, "pm64le")
    for ch, fmt, desc, port in ((364, "pp32le", 0, 0), (365, "pm64le", 1, 1)):
        case.channel(ch, fmt, desc, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=6,
                     gap_bound=60, quota=128)
        case.key(ch, LINE_A, port)
        seq = 1
        for episode in range(30):
            base = 200 + 1000 * episode + 5 * port
            order = list(range(9)) + [19, 14, 11, 9, 10, 12, 13, 15, 16, 17, 18, 20]
            for k, offset in enumerate(order):
                case.packet(port, base + 20 * k, ch, LINE_A, seq + offset)
            seq += 21
        case.check("lost", ch, 0)
    case.channel(366, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=6,
                 gap_bound=60, quota=128)
    case.key(366, LINE_A, 2)
    seq = 1
    for episode in range(6):
        base = 200 + 6000 * episode
        for k, offset in enumerate(list(range(9)) + [19, 14, 11]):
            case.packet(2, base + 40 * k, 366, LINE_A, seq + offset)
        case.check("marker_time", 366, seq + 9, 6)
        case.check("marker_time", 366, seq + 12, 6, seq + 9)
        case.check("marker_time", 366, seq + 15, 6, seq + 9)
        case.packet(2, base + 5000, 366, LINE_A, seq + 20)
        seq += 21
    case.check("lost", 366, 6 * 8)
    # gaps [2], [4], [6] and [8, 20) and then 14, which needs a fifth, then b fills them
    case.channel(367, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=20, gap_bound=60,
                 quota=128)
    case.key(367, LINE_A, 3)
    case.key(367, LINE_B, 3)
    for k, s in enumerate((1, 3, 5, 7, 20, 14)):
        case.packet(3, 300 + 30 * k, 367, LINE_A, s)
    for k, s in enumerate([2, 4, 6] + list(range(8, 20)) + list(range(21, 30))):
        case.packet(3, 800 + 30 * k, 367, LINE_B, s)
    case.check("lost", 367, 0)
    # the same order on a and b in pairs one cycle apart, so that a split and the fill or
    # shrink of the same record come in adjacent decisions in either order
    case.channel(368, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=6, gap_bound=60,
                 quota=128)
    case.key(368, LINE_A, 4)
    case.key(368, LINE_B, 5)
    case.close_copies = True
    seq = 1
    for episode in range(30):
        base = 200 + 1000 * episode
        order = list(range(9)) + [19, 14, 11, 9, 10, 12, 13, 15, 16, 17, 18, 20]
        for k, offset in enumerate(order):
            port, line = (4, LINE_A) if k % 2 == 0 else (5, LINE_B)
            case.packet(port, base + 20 * (k // 2) + k % 2, 368, line, seq + offset)
        seq += 21
    case.check("lost", 368, 0)
    case.param("cover", "gap_split split_no_record")


def t_gap_fifth_range(case):
    # four one-sequence gaps are open and a further missing range comes behind them, from a
    # packet, from a packet with b sending every copy, and from a heartbeat
    case.descriptor(0, "pp32le")
    for ch, port in ((370, 0), (371, 1), (372, 3)):
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=10, gap_bound=60,
                     quota=128, max_gap=4096)
        case.key(ch, LINE_A, port)
    case.key(371, LINE_B, 2)
    seq = {370: 1, 371: 1, 372: 1}
    for episode in range(3):
        base = 200 + 40 * US * episode
        for ch, port in ((370, 0), (371, 1)):
            first = seq[ch]
            for k, offset in enumerate((0, 2, 4, 6, 8, 10, 11)):
                case.packet(port, base + 30 * k, ch, LINE_A, first + offset)
            seq[ch] += 12
        # b sends the held data and the fifth range before it fills the four gaps
        for k, offset in enumerate((2, 4, 6, 8, 9, 1, 3, 5, 7, 0, 10, 11)):
            case.packet(2, base + 2 * US + 30 * k, 371, LINE_B, seq[371] - 12 + offset)
        first = seq[372]
        for k, offset in enumerate((0, 2, 4, 6, 8)):
            case.packet(3, base + 30 * k, 372, LINE_A, first + offset)
        case.packet(3, base + 150, 372, LINE_A, first + 11, heartbeat=True)
        case.packet(3, base + 180, 372, LINE_A, first + 11)
        case.packet(3, base + 210, 372, LINE_A, first + 12)
        seq[372] += 13
    case.param("exact", "370 371 372")
    case.param("cover", "gap_merge")


def t_gap_split_expiry(case):
    # a packet splits a gap at a time swept in 50-cycle steps from 1 us before to 8 us after
    # the gap's line wait, so that some splits meet the expiry of the lower part in flight and
    # the upper part is then due at once
    case.descriptor(0, "pp32le")
    case.param("timer_margin_ns", 9000)
    case.param("order_search", 1)
    case.param("exact", "369 370")
    line_wait = 4
    for port, (low, high) in enumerate(((-400, 1350), (1350, 3100))):
        ch = 369 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST,
                     line_wait=line_wait, gap_bound=60, quota=64)
        case.key(ch, LINE_A, port)
        seq = 1
        base = 200 + 7 * port
        for delay in range(low, high, 50):
            for k in range(9):
                case.packet(port, base + 8 * k, ch, LINE_A, seq + k)
            case.packet(port, base + 80, ch, LINE_A, seq + 19)
            case.packet(port, base + 84 + line_wait * US + delay, ch, LINE_A, seq + 14)
            case.check("marker_time", ch, seq + 9, line_wait)
            case.check("marker_time", ch, seq + 15, line_wait, seq + 9)
            case.packet(port, base + line_wait * US + 4200, ch, LINE_A, seq + 20)
            seq += 21
            base += line_wait * US + 4400


def split_raise_channel(case, channel, port, session, retry_limit, start):
    # Gap [101, 140) opened by a heartbeat and requested whole in its first round. Packet 120
    # comes after the latest line-wait expiry and splits it, and fills the quota of one cell,
    # so packet 140 is refused for room and raises the end of [121, 140) to 141.
    case.recovery_session(session, 7, max_count=64, retry_limit=retry_limit, backoff_us=30,
                          refill_us=0)
    case.server(session, silent=1)
    recovery_channel(case, channel, "m64be", 0, (port, port), session=session, line_wait=1,
                     gap_bound=45, quota=1, first_seq=100)
    case.packet(port, start, channel, LINE_A, 100)
    opened = start + 60
    case.packet(port, opened, channel, LINE_A, 140, heartbeat=True)
    case.packet(port, opened + 11 * US, channel, LINE_A, 120)
    raised = opened + 11 * US + 2000
    case.packet(port, raised, channel, LINE_A, 140)
    case.check("request", channel, 101, 39, opened, opened + 10 * US)

    # 140 belongs to the round under way, so its request must leave before the first retry
    # or the retry limit can fire, which is no earlier than 1 us before line wait plus
    # backoff
    case.check("request", channel, 140, 1, raised, opened + 30 * US)
    case.check("lost", channel, 39)
    case.check("counter", channel, 7, 39, 39)


def t_gap_split_raise(case):
    # upper parts in never-used gap records, with two retries left on channel 320 and none on
    # channel 321
    case.descriptor(0, "m64be")
    split_raise_channel(case, 320, 0, 0, 2, 200)
    split_raise_channel(case, 321, 1, 1, 0, 230)
    case.param("exact", "320 321")
    case.check("requests_valid")


def t_gap_split_raise_reuse(case):
    # As gap_split_raise, after 64 channels have opened, requested and closed four gaps each
    # near 1,000,000, so every gap record of the pool has served one of them.
    case.descriptor(0, "m64be")
    case.recovery_session(2, 7, max_count=64, retry_limit=1, backoff_us=30, refill_us=0)
    case.server(2, silent=1)
    for i in range(64):
        channel, port = 400 + i, i % 8

        # no retransmission key, to keep the lookup inserts ahead of the traffic few
        case.channel(channel, "m64be", 0, recovery=RECOVERY_RETRANS, session=2,
                     reply_port=reply_port(channel), line_wait=1, gap_bound=300, quota=16,
                     max_gap=4096, first_seq=1000000)
        case.key(channel, LINE_A, port)
        case.key(channel, LINE_B, port)
        for k in range(5):
            case.packet(port, 100 + 50 * (i // 8) + 10 * k, channel, LINE_A, 1000000 + 2 * k)
        for k in range(4):
            case.packet(port, 6000 + 50 * (i // 8) + 10 * k, channel, LINE_B, 1000001 + 2 * k)
        case.check("lost", channel, 0)

    # every record free again, and none free at some time before
    case.event(7000, "expect_mask", "0x28", "0x100", "0x1ff01ff")
    split_raise_channel(case, 322, 0, 0, 2, 7500)
    split_raise_channel(case, 323, 1, 1, 0, 7530)
    case.param("exact", "322 323")
    case.check("requests_valid")


def t_gap_record_reuse(case):
    # 63 channels hold 252 gap records, so two line-rate channels with frequent swaps take
    # and free the last four records again and again
    case.descriptor(0, "pp32le")
    case.sizes = (13, 13)
    for i in range(63):
        ch, port = 440 + i, i % 8
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=100, gap_bound=150,
                     quota=16)
        case.key(ch, LINE_A, port)
        case.key(ch, LINE_B, port)
        for k, seq in enumerate((1, 3, 5, 7, 9)):
            case.packet(port, 100 + 40 * (i // 8) + 8 * k, ch, LINE_A, seq)
        for k, seq in enumerate((2, 4, 6, 8)):
            case.packet(port, 30000 + 40 * (i // 8) + 8 * k, ch, LINE_B, seq)
        case.check("lost", ch, 0)
    for port in (1, 5):
        ch = 503 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=20,
                     gap_bound=100, quota=256)
        case.key(ch, LINE_A, port)
        order = list(range(1, 2101))
        k = 3 + port
        while k + 2 < len(order):
            order[k], order[k + 1] = order[k + 1], order[k]
            k += 3 + case.rng.randint(0, 4)
        for n, seq in enumerate(order):
            case.packet(port, 3000 + 5 * port + (n * 1032) // 100, ch, LINE_A, seq)
        case.check("lost", ch, 0)
    case.event(2000, "expect_mask", "0x28", "0x4", "0x1ff")
    case.param("exact", "504 508")


def t_gap_control_empty(case):
    # 70 channels with a gap open each lose a range too wide for a gap behind it, and the
    # control elements run out after 64
    case.descriptor(0, "pp32le")
    for i in range(70):
        ch, port = 370 + i, i % 8
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=40, gap_bound=80,
                     quota=16, max_gap=100)
        case.key(ch, LINE_A, port)
        case.key(ch, LINE_B, port)
        case.packet(port, 200 + 50 * i, ch, LINE_A, 1)
        case.packet(port, 220 + 50 * i, ch, LINE_A, 3)
        case.packet(port, 5000 + 50 * i, ch, LINE_A, 5000)
        case.packet(port, 12000 + 50 * i, ch, LINE_B, 2)
        for k in range(4):
            case.packet(port, 20000 + 50 * i + 10 * k, ch, LINE_A, 5001 + k)
        case.check("lost", ch, 4996 if i < 64 else 4997)
    case.param("cover", "control_pool_empty")


def t_gap_control_reveal(case):
    # as in gap_control_empty the last six channels find no control element, and they then
    # drop a second packet and a heartbeat over the same range before live data fills it in
    # order, so that range never counts in GAPS. The first 64 drop two copies inside their
    # queued lost range as duplicates and a heartbeat for want of a control element.
    case.descriptor(0, "pp32le")
    for i in range(70):
        ch, port = 370 + i, i % 8
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=60, gap_bound=100,
                     quota=16, max_gap=8)
        case.key(ch, LINE_A, port)
        case.key(ch, LINE_B, port)
        case.packet(port, 200 + 50 * i, ch, LINE_A, 1)
        case.packet(port, 220 + 50 * i, ch, LINE_A, 3)
        case.packet(port, 5000 + 50 * i, ch, LINE_A, 20)
        case.packet(port, 9000 + 20 * i, ch, LINE_A, 21)
        if i < 64:
            case.packet(port, 10500 + 20 * i, ch, LINE_A, 5)
            case.packet(port, 11500 + 20 * i, ch, LINE_A, 6)

        # every heartbeat is decided before the first fill frees a control element
        case.packet(port, 13000 + 20 * i, ch, LINE_A, 40, heartbeat=True)
        case.packet(port, 15000 + 20 * i, ch, LINE_B, 2)

        # E is 22, or 4 where the drops kept H
        start = 20000 + 400 * (i // 8)
        tail = list(range(22, 26)) + [40] if i < 64 else list(range(4, 22)) + [35]
        for k, seq in enumerate(tail):
            case.packet(port, start + 20 * k, ch, LINE_A, seq)
        case.check("lost", ch, 30 if i < 64 else 13)
        case.check("counter", ch, 4, *((2, 2) if i < 64 else (0, 0)))
        case.check("counter", ch, 5, *((3, 3) if i < 64 else (2, 2)))
    case.param("cover", "control_pool_empty duplicate_queued_lost")


# power management

PMU_CONTROL, PMU_STATUS, PMU_IDLE = 0x80, 0x84, 0x88
GATE_ENABLE, BANK_SLEEP = 0x1, 0x2
UNIT_LKP, UNIT_HDR, UNIT_SEQ, UNIT_GAP, UNIT_BUF, UNIT_RCV, UNIT_OUT, UNIT_DMA = range(8)
ALL_PORTS, ALL_UNITS, ALL_GROUPS, ALL_BANKS = 0xFF, 0xFF << 8, 0xFF << 16, 0xFF << 24
ALL_GATED = ALL_PORTS | ALL_UNITS | ALL_GROUPS


def units(*names):
    return sum(1 << (8 + u) for u in names)


def pmu_enable(case, control, idle=None):
    if idle is not None:
        case.event(0, "write", "0x%x" % PMU_IDLE, "0x%x" % idle)
    case.event(0, "write", "0x%x" % PMU_CONTROL, "0x%x" % control)


def pmu_expect(case, cycle, mask, value):
    case.event(cycle, "pmu", "0x%08x" % mask, "0x%08x" % value)


def t_pmu_resume(case):
    # line rate on eight ports, an idle stretch that gates every port, unit and group, then
    # line rate again from the first beat
    pmu_enable(case, GATE_ENABLE, idle=64)
    case.descriptor(0, "pp32le")
    resume = 100 + 300 * 1032 // 100 + 2500
    for port in range(8):
        ch = 56 + port
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE)
        case.key(ch, LINE_A, port)
        seq = rate_feed(case, port, ch, 1, 300, 100 + port, 1032)
        rate_feed(case, port, ch, seq, 600, resume + port, 1032)
    pmu_expect(case, resume - 400, 0xFFFFFFFF, ALL_GATED)
    # At line rate with nothing held the recovery engine and the DMA unit have nothing to do.
    # The buffer is woken while dfh_seq is active, because a hold takes its first cell in the
    # decision cycle, so it is not checked here.
    idle = units(UNIT_RCV, UNIT_DMA)
    pmu_expect(case, resume + 3000, (ALL_PORTS | ALL_UNITS) & ~units(UNIT_BUF), idle)
    case.param("no_overflow", 1)
    case.param("drain_limit", 200)
    case.param("resume_at", resume)
    case.param("resume_limit", 64)


def t_pmu_heartbeats(case):
    # a closed session: heartbeats every 100 us on two ports and nothing else, one of them
    # revealing a range that is lost at once
    pmu_enable(case, GATE_ENABLE)
    case.descriptor(0, "pp32le")
    period = 100 * US
    beats = 5
    for ch, port, offset in ((70, 2, 0), (300, 5, 7 * US)):
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE, max_gap=LOST_AT_ONCE)
        case.key(ch, LINE_A, port)
        for k in range(4):
            case.packet(port, 100 + offset + 40 * k, ch, LINE_A, 1 + k)
        expected = 5
        for beat in range(beats):
            at = 1000 + offset + period * beat
            if beat == 2:
                expected += 3
            case.packet(port, at, ch, LINE_A, expected, heartbeat=True)
        for k in range(4):
            case.packet(port, 1000 + offset + period * beats + 40 * k, ch, LINE_A, expected + k)
        case.check("lost", ch, 3)
        case.check("counter", ch, 0, 8 + beats, 8 + beats)
    # 150 cycles into a heartbeat of channel 70 its port and the pipeline units are within
    # their idle time, and dfh_out runs only for the marker of the third
    pipeline = units(UNIT_LKP, UNIT_HDR, UNIT_SEQ, UNIT_GAP)
    for beat in range(beats):
        at = 1000 + period * beat
        woken = pipeline | (units(UNIT_OUT) if beat == 2 else 0)
        mask = ALL_PORTS | ALL_UNITS & ~units(UNIT_RCV) | ALL_GROUPS
        pmu_expect(case, at + 150, mask, mask & ~(1 << 2 | woken))
        case.event(at + 10 * US + 400, "counters", 70, 300)
        pmu_expect(case, at + period // 2, 0xFFFFFFFF, ALL_GATED)
    case.param("watchdog", 1000 + period * (beats + 1) + 100000)


def t_pmu_gap_sleep(case):
    # gaps open with their timers running while every port is gated: one filled by a reply,
    # one marked lost at its line wait
    pmu_enable(case, GATE_ENABLE, idle=64)
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, backoff_us=60, retry_limit=2)
    case.server(0, rtt_us=40)
    recovery_channel(case, 120, "pp32le", 0, (0, None), arb=ARB_SINGLE, line_wait=4,
                     gap_bound=600)
    recovery_channel(case, 121, "pp32le", 0, (1, None), arb=ARB_SINGLE, line_wait=30,
                     gap_bound=60, recovery=RECOVERY_LOST)
    for ch, port in ((120, 0), (121, 1)):
        packets = packetize(case, ch, 1, 60)
        send(case, ch, port, LINE_A, packets[:40], 100 + 7 * port, 60,
             drop={20} if ch == 120 else {25})
        send(case, ch, port, LINE_A, packets[40:], 22000 + 7 * port, 60)
    case.serve(120, 0, 1, 61)
    # everything gated but the recovery engine, which holds the open gaps and their timers
    for cycle in (9000, 17000):
        pmu_expect(case, cycle, 0xFFFFFFFF, ALL_GATED & ~units(UNIT_RCV))
    case.check("lost", 120, 0)
    case.check("recovered", 120, 1)
    case.check("lost", 121, 1)
    case.check("marker", 121, 25, 1, 0)
    case.check("requests", 0, 1, 1)
    case.check("requests_valid")


def t_pmu_bank_sleep(case):
    # two banks awake and six asleep, more woken for 2,580 held cells, and six asleep again
    # after release
    pmu_enable(case, GATE_ENABLE | BANK_SLEEP, idle=64)
    case.descriptor(0, "pp32le")
    case.sizes = (13, 13)
    for ch, port in ((130, 0), (131, 2)):
        case.channel(ch, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=200, gap_bound=300,
                     quota=4096, max_gap=4096)
        case.key(ch, LINE_A, port)
        case.key(ch, LINE_B, port + 1)
        packets = packetize(case, ch, 1, 1400)
        send(case, ch, port, LINE_A, packets[:1300], 1000 + port, 11, drop={10})
        case.packet(port + 1, 16000 + port, ch, LINE_B, 10)
        send(case, ch, port, LINE_A, packets[1300:], 24000 + port, 11)
        case.check("lost", ch, 0)
        case.check("port_counter", port, 13, 1290, 1290)
    # which two banks stay awake depends on where the offered cell and the spare were taken
    case.event(600, "pmu_banks", 2, 2)
    case.event(15500, "pmu_banks", 3, 4)
    case.event(23000, "pmu_banks", 2, 2)
    case.param("watchdog", 200000)


def t_pmu_wake_sweep(case):
    # idle time between frames swept by one cycle per frame across the cycle in which the
    # port and the units stop their clocks, first with gating off and then on
    case.descriptor(0, "pp32le")
    switch = 22000
    for ch, port, idles in ((92, 0, range(4, 200)), (93, 5, range(199, 3, -1))):
        case.channel(ch, "pp32le", 0, arb=ARB_SINGLE)
        case.key(ch, LINE_A, port)
        seq = 1
        for start in (200, switch + 400):
            cycle = start
            for idle in idles:
                case.packet(port, cycle, ch, LINE_A, seq, sizes=(13, 13))
                seq += 1
                cycle += 4 + idle
    case.event(switch, "write", "0x%x" % PMU_IDLE, "0x10")
    case.event(switch, "write", "0x%x" % PMU_CONTROL, "0x%x" % (GATE_ENABLE | BANK_SLEEP))
    pmu_expect(case, switch + 300, 0xFFFFFFFF, ALL_GATED | ALL_BANKS & ~(3 << 24))
    case.param("gating_from", switch)
    case.param("latency_limit", 40)


def t_pmu_test_mode(case):
    # i_test_mode keeps every gate open and every bank awake with gating enabled
    pmu_enable(case, GATE_ENABLE | BANK_SLEEP, idle=16)
    case.param("test_mode", 1)
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    pauses = ((3000, 4000), (9000, 4000))
    case.channel(80, "pp32le", 0, max_gap=LOST_AT_ONCE, klass=1)
    case.key(80, LINE_A, 0)
    case.key(80, LINE_B, 1)
    ab_feed(case, 80, (0, 1), 150, 100, 90, 200, loss=(0.05, 0.05), pauses=pauses)
    case.channel(81, "mold", 1, max_gap=LOST_AT_ONCE, klass=2)
    case.key(81, LINE_A, 2)
    case.key(81, LINE_B, 3)
    ab_feed(case, 81, (2, 3), 150, 130, 90, -90, loss=(0.05, 0.05), msgs=(1, 3), session=b"TM",
            pauses=pauses)
    case.channel(82, "pp32le", 0, recovery=RECOVERY_LOST, line_wait=5, gap_bound=40,
                 quota=256, max_gap=4096)
    case.key(82, LINE_A, 4)
    case.key(82, LINE_B, 5)
    ab_feed(case, 82, (4, 5), 150, 160, 90, 300, loss=(0.06, 0.0), pauses=pauses)
    for cycle in (50, 500, 2000, 4500, 6500, 8000, 12000, 15000, 20000, 23000):
        pmu_expect(case, cycle, 0xFFFFFFFF, 0)


def t_pmu_random(case):
    # the random mix with gating, bank sleep and a short idle time, paused twice so that
    # everything gates and wakes again
    pmu_enable(case, GATE_ENABLE | BANK_SLEEP, idle=16)
    t_random(case, pauses=((5000, 3000), (12000, 3000)))
    # checked 300 cycles before the first frame after each pause, with dfh_dma clocked while
    # a ring with an interrupt time is enabled, since only that timer runs without records
    rings = any(line.startswith("ring ") and int(line.split()[-1]) != 0 for line in case.lines)
    expected = ALL_GATED & ~(units(UNIT_DMA) if rings else 0)
    starts = sorted(cycle for frames in case.frames.values() for cycle, _, _, _ in frames)
    quiet = sorted(zip(starts, starts[1:]), key=lambda pair: pair[0] - pair[1])[:2]
    for before, after in quiet:
        assert after - before > 2000
        pmu_expect(case, after - 300, ALL_GATED, expected)


def t_pmu_idle_csr(case):
    # register reads in the first cycle after long idle stretches, and counters of traffic
    # that arrived while every port and unit was gated
    case.param("pool_poll", 200000)
    case.event(0, "write", "0x%x" % PMU_IDLE, "0x10")
    # global registers, a session word and a template word of the recovery engine
    case.recovery_session(0, 7)
    reads = (("0x0", "0x44464831", "0xffffffff"), ("0x1c", "0x08080808", "0xffffffff"),
             ("0x%x" % PMU_IDLE, "0x10", "0xffffffff"), ("0x300c", "0x40", "0xffffffff"),
             ("0x4000", "0x2", "0xffffffff"), ("0x28", "0x100", "0x1ff"),
             ("0x10", "0x1", "0x7"), ("0x58", "0x6", "0xfff"), ("0x1000", "0x0", "0x0"))
    for read in reads:
        case.event(0, "read_timed", *read)
    # after each burst GAP_STATUS also gives the fewest free records of the burst
    later_reads = reads[:5] + (("0x28", "0x00fd0100", "0x01ff01ff"),) + reads[6:8]
    case.event(0, "write", "0x%x" % PMU_CONTROL, "0x%x" % GATE_ENABLE)
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    channels = ((100, "pp32le", 0, 0, 1), (101, "mold", 1, 2, 3), (102, "pp32le", 0, 4, 4))
    for ch, fmt, desc, port_a, port_b in channels:
        case.channel(ch, fmt, desc, recovery=RECOVERY_LOST, line_wait=3, gap_bound=40,
                     quota=64, max_gap=64)
        case.key(ch, LINE_A, port_a)
        if port_b != port_a:
            case.key(ch, LINE_B, port_b)
    case.channel(103, "mold", 1, arb=ARB_SINGLE, halt=1, max_gap=LOST_AT_ONCE)
    case.key(103, LINE_A, 5)
    seq = {ch: 1 for ch, *_ in channels}
    for burst, start in enumerate((6000, 20000, 34000)):
        for ch, fmt, desc, port_a, port_b in channels:
            session = b"IDLE" if fmt == "mold" else b""
            packets = packetize(case, ch, seq[ch], 12, msgs=(1, 3))
            # one packet lost on a and sent on b, or a gap of one channel that b never fills
            hole = packets[3 + burst][0]
            send(case, ch, port_a, LINE_A, packets, start + 3 * port_a, 30, drop={hole},
                 session=session)
            if port_b != port_a:
                send(case, ch, port_b, LINE_B, packets[:6], start + 400 + 3 * port_b, 30,
                     session=session)
            seq[ch] = packets[-1][0] + packets[-1][1]
        case.add_frame(5, start + 10, case.fast_frame(110, LINE_A, 5, b"miss" * 6))
        case.add_frame(6, start + 10, case.fast_frame(100, LINE_A, 6, b"bad fcs" * 4), fcs=True)

        # port counter pulses on two ports one cycle apart, at spacings swept from 4 to 23
        # cycles, so that pulses fall in the cycle after the counter clock stopped
        cycle = start + 1500
        for k in range(40):
            miss = k % 3 != 0
            for port in (6, 7):
                payload = (b"miss %d" % k) * 4
                case.add_frame(port, cycle + port - 6,
                               case.fast_frame(111 if miss else 100, LINE_A, port, payload),
                               fcs=not miss)
            cycle += 4 + k % 20

        # channel 103 halts on a new session in the second burst, which raises the block
        # interrupt while everything is gated
        if burst == 0:
            for k in range(4):
                case.packet(5, start + 600 + 20 * k, 103, LINE_A, 1 + k, session=b"AAA")
        else:
            case.packet(5, start + 600, 103, LINE_A, 5, session=b"BBB" if burst == 1 else b"AAA")
        if burst == 1:
            case.event(start + 2000, "expect_irq", 16, 1)
            case.event(start + 2000, "expect", "0x24", "0x80000067")
            case.event(start + 2100, "write", "0x14", "0x2")
            case.event(start + 2200, "expect_irq", 16, 0)
        after = start + 8000
        pmu_expect(case, start - 100, ALL_PORTS | ALL_UNITS | ALL_GROUPS, ALL_GATED)
        for read in later_reads:
            case.event(after, "read_timed", *read)
        case.event(after, "expect", "0x%x" % (0x10000 + 0x20 * 100),
                   "0x%x" % channel_words(recovery=RECOVERY_LOST)[0])
        for ch, fmt, desc, port_a, port_b in channels:
            case.event(after, "counters_exact", ch, port_a)
        for port in (5, 6, 7):
            case.event(after, "counters_exact", 103 if port == 5 else 100, port)
        # a write as the first access after an idle stretch, read back after another
        share = "0x%08x" % (0x08080808 + burst + 1)
        case.event(after + 2000, "write", "0x1c", share)
        case.event(after + 2000, "write", "0x30ac", "0x%x" % (burst + 7))
        case.event(after + 4000, "expect", "0x1c", share)
        case.event(after + 4000, "expect", "0x30ac", "0x%x" % (burst + 7))
        case.event(after + 4100, "write", "0x1c", "0x08080808")
        # commands as the first access after an idle stretch
        if burst == 0:
            case.event(after + 3000, "lookup", 3, *lookup_args(100, LINE_A, 0))
        if burst == 1:
            case.event(after + 3000, "chcmd", 103, 2)
    pmu_expect(case, 50000, ALL_PORTS | ALL_UNITS | ALL_GROUPS, ALL_GATED)
    case.check("lost", 102, 3)
    case.param("watchdog", 200000)


def t_pmu_idle_gap(case):
    # gaps opened by the first packet after a long idle stretch, and gap timers that expire
    # while every port is idle: a line wait, a request and its reply, and a bound
    pmu_enable(case, GATE_ENABLE, idle=64)
    case.param("pool_poll", 200000)
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=6)
    case.recovery_session(1, 7, backoff_us=20, retry_limit=1)
    case.server(1, silent=1)
    recovery_channel(case, 360, "pp32le", 0, (0, None), arb=ARB_SINGLE, recovery=RECOVERY_LOST,
                     line_wait=10, gap_bound=60)
    recovery_channel(case, 361, "pp32le", 0, (1, None), arb=ARB_SINGLE, line_wait=8,
                     gap_bound=60)
    recovery_channel(case, 362, "pp32le", 0, (2, None), arb=ARB_SINGLE, session=1,
                     line_wait=8, gap_bound=30)
    recovery_channel(case, 363, "pp32le", 0, (3, None), arb=ARB_SINGLE, recovery=RECOVERY_LOST,
                     line_wait=15, gap_bound=60)
    for ch, port in ((360, 0), (361, 1), (362, 2)):
        for k in range(3):
            case.packet(port, 200 + 30 * k + 7 * port, ch, LINE_A, 1 + k)
        # the first packet after 20,000 idle cycles opens [4, 6)
        for k, s in enumerate((6, 7, 8)):
            case.packet(port, 20000 + 20 * k + 300 * port, ch, LINE_A, s)
    case.serve(361, 0, 1, 10)
    for k, s in enumerate((1, 2, 5, 6)):
        case.packet(3, 300 + 30 * k, 363, LINE_A, s)
    case.check("marker_time", 360, 4, 10)
    case.check("request_time", 361, 4, 8)
    case.check("request_time", 362, 4, 8)
    case.check("retries", 362, 4, 2)
    case.check("backoff", 362, 4, 20)
    case.check("marker_time", 362, 4, 30)
    case.check("marker_time", 363, 3, 15)
    case.check("lost", 360, 2)
    case.check("lost", 361, 0)
    case.check("lost", 362, 2)
    case.check("lost", 363, 2)
    case.check("marker", 362, 4, 2, FLAG_GAP_BOUND)
    # the recovery engine is left out while a gap is open, and the whole block is gated
    # before the first packet after the idle stretch
    pmu_expect(case, 4000, ALL_GATED & ~units(UNIT_RCV), ALL_GATED & ~units(UNIT_RCV))
    pmu_expect(case, 19800, ALL_GATED, ALL_GATED)
    pmu_expect(case, 40000, ALL_GATED, ALL_GATED)
    case.check("requests_valid")


def t_pmu_idle_tokens(case):
    # the token bucket of a session fills while the block is gated, so four gaps opened after
    # 200 us of idle are requested at once at their line wait
    pmu_enable(case, GATE_ENABLE, idle=64)
    case.param("pool_poll", 200000)
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7, bucket=4, refill_us=40)
    case.server(0, rtt_us=4)
    resume = 200 * US
    for port in range(4):
        ch = 364 + port
        recovery_channel(case, ch, "pp32le", 0, (port, None), arb=ARB_SINGLE, line_wait=5,
                         gap_bound=100)
        case.packet(port, 200 + 7 * port, ch, LINE_A, 1)
        for k, seq in enumerate((3, 4, 5)):
            case.packet(port, resume + 7 * port + 20 * k, ch, LINE_A, seq)
        case.serve(ch, 0, 1, 6)
        case.check("request_time", ch, 2, 5)
        case.check("lost", ch, 0)
    pmu_expect(case, resume - 300, ALL_GATED, ALL_GATED)
    case.check("requests", 0, 4, 4)
    case.check("requests_valid")


def t_pmu_idle_ring(case):
    # single records far apart into a time-moderated and a count-moderated ring with gating,
    # so that every write, write-back and interrupt follows an idle stretch
    pmu_enable(case, GATE_ENABLE, idle=16)
    case.param("pool_poll", 200000)
    case.param("check_irq", 1)
    case.descriptor(0, "mold")
    case.ring(2, 0x300000000, 14, 0x7000080, irq_time=2)
    case.ring(3, 0x400000000, 14, 0x70000C0, irq_count=3)
    # the third data burst of ring 4 answers SLVERR while the block is gated
    case.ring(4, 0x500000000, 14, 0x7000100)
    case.param("error_burst", "4 3")
    case.sizes = (4, 120)
    for ch, ring, port, stream in ((120, 2, 0, 1), (121, 3, 1, 0), (122, 4, 2, 1)):
        case.channel(ch, "mold", 0, arb=ARB_SINGLE, max_gap=LOST_AT_ONCE, stream=stream,
                     to_ring=1, ring=ring)
        case.key(ch, LINE_A, port)
        packets = packetize(case, ch, 1, 20, msgs=(1, 3))
        send(case, ch, port, LINE_A, packets, 300 + 1500 * port, 3000, drop={packets[7][0]},
             session=b"RING")
        case.check("lost", ch, packets[7][1])
    case.event(300 + 3000 * 4, "expect_irq", 16, 1)
    case.event(300 + 3000 * 4, "expect_mask", "0x14", "0x1", "0x1")
    # the interrupt of ring 2 has been taken, so only the ring unit may still be clocked
    others = ALL_GATED & ~units(UNIT_DMA)
    for k in (2, 9, 15):
        pmu_expect(case, 300 + 3000 * k + 2600, others, others)
        case.event(300 + 3000 * k + 2900, "ring_status", 2)
        case.event(300 + 3000 * k + 2900, "ring_status", 3)


class BurstChannel:
    def __init__(self, case, channel, fmt, desc, arb, lost_at_once, ports, first=1, session=b"",
                 join=0, staleness=2000, line_wait=200, crowded=False):
        self.channel = channel
        self.fmt = fmt
        self.per_message = bool(format_fields(fmt).get("per_message"))
        self.heartbeats = bool(format_fields(fmt).get("hb_match") or
                               format_fields(fmt).get("hb_count_zero"))
        self.arb = arb
        self.lost_at_once = lost_at_once
        self.a_ports, self.b_ports = ports[:2], ports[2:]
        self.next = first
        self.session = session
        self.sent = []
        self.outages = []
        # gaps of a channel with a short line wait may be left to expire
        self.expires = not lost_at_once and line_wait < 100
        self.quiet_cycles = 0 if crowded else (line_wait + 12) * US
        self.last_lost = None
        gap_fields = {} if lost_at_once else dict(line_wait=line_wait, gap_bound=2 * line_wait,
                                                  quota=256)
        case.channel(channel, fmt, desc, arb=arb, join=join, first_seq=first & 0xFFFFFFFF,
                     staleness=staleness, max_gap=LOST_AT_ONCE if lost_at_once else 4096,
                     **gap_fields)
        for port in self.a_ports:
            case.key(channel, LINE_A, port)
        for port in self.b_ports:
            case.key(channel, LINE_B, port)

    def size(self, rng):
        return rng.randint(1, 3) if self.per_message else 1

    def fill_lines(self):
        # lines that a gap of the channel accepts, in the order they are tried
        if self.arb == ARB_SINGLE:
            return [(LINE_A, self.a_ports[1])]
        if self.arb == ARB_A_PRIMARY:
            return [(LINE_B, self.b_ports[0]), (LINE_A, self.a_ports[1])]
        return [(LINE_B, self.b_ports[0]), (LINE_A, self.a_ports[1]), (LINE_B, self.b_ports[1])]

    def burst(self, rng, now=0):
        # items (line, port, first, count, heartbeat) that end on consecutive cycles
        a1, a2 = self.a_ports
        b1, b2 = self.b_ports
        nxt = self.next
        n = self.size(rng)
        kinds = ["copies", "dup", "fill", "fill", "again"]
        if self.per_message:
            kinds += ["overlap", "overlap"]
        # one gap at a time is left to expire, well clear of the next one's timer
        if self.lost_at_once or (self.expires and (self.last_lost is None or
                                                   now - self.last_lost > self.quiet_cycles)):
            kinds += ["lost"] * (4 if self.expires else 1)
        if self.heartbeats:
            kinds += ["heartbeat"]
        kind = rng.choice(kinds)
        items = []
        if kind == "copies":
            items = [(LINE_A, a1, nxt, n), (LINE_B, b1, nxt, n)]
            if rng.random() < 0.3:
                items.append((LINE_A, a2, nxt, n))
            rng.shuffle(items)
            self.next = nxt + n
        elif kind == "dup":
            old = rng.choice(self.sent[-6:]) if self.sent else (nxt, n)
            items = [(LINE_A, a1, nxt, n), (rng.choice([LINE_A, LINE_B]), None, old[0], old[1])]
            items[1] = (items[1][0], a2 if items[1][0] == LINE_A else b1) + items[1][2:]
            if rng.random() < 0.5:
                items.reverse()
            self.next = nxt + n
        elif kind == "again":
            # a recent packet once more on the port that sent it first
            old = rng.choice(self.sent[-4:]) if self.sent else (nxt, n)
            items = [(LINE_A, a1, old[0], old[1])]
            if not self.sent:
                self.next = nxt + n
        elif kind == "overlap":
            back = rng.randint(0, min(3, nxt - self.sent[0][0])) if self.sent else 0
            ahead = rng.randint(0, 3)
            # a line that the mode may refuse carries nothing that no other line carries
            line, port = rng.choice([(LINE_B, b1), (LINE_A, a2)])
            if self.arb != ARB_FIRST and not self.lost_at_once:
                line, port = LINE_A, a2
            items = [(LINE_A, a1, nxt, n), (line, port, nxt - back, back + n + ahead)]
            if rng.random() < 0.5:
                items.reverse()
            self.next = nxt + n + ahead
        elif kind in ("fill", "lost", "heartbeat"):
            width = rng.randint(1, 3)
            if self.arb != ARB_FIRST and not self.per_message:
                width = 1
            head = [(LINE_A, a1, nxt + width, n)]
            if kind == "heartbeat":
                head = [(LINE_A, a1, nxt + width, 0)]
            if kind == "lost":
                head.append((LINE_B, b1, nxt + width, n))
                items = head
                self.last_lost = now
            else:
                fills = self.fill_lines()
                if self.per_message or self.arb != ARB_FIRST:
                    items = head + [(line, port, nxt, width) for line, port in fills[:2]]
                else:
                    items = head + [(line, port, nxt + k, 1)
                                    for k, (line, port) in zip(range(width), fills)]
            self.next = nxt + width + (n if kind != "heartbeat" else 0)
        for line, port, first, count in items:
            if count and first >= nxt:
                self.sent.append((first, count))
        return [(line, port, first, count, count == 0) for line, port, first, count in items]


class BurstSchedule:
    # every frame of the run ends on a cycle of its own
    def __init__(self, case, start=200):
        self.case = case
        self.free = {p: 0 for p in range(8)}
        self.ends = set()
        self.cursor = start

    def place(self, channel, items, at=None):
        case = self.case
        frames = []
        for line, port, first, count, heartbeat, *session in items:
            raw = case.packet_frame(port, channel.channel, line, first, count or 1,
                                    session=session[0] if session else channel.session,
                                    heartbeat=heartbeat)
            frames.append((port, max(len(raw), MIN_FRAME), raw))
        end = self.cursor if at is None else at
        while True:
            fits = all(end + k not in self.ends and
                       end + k - (length + 15) // 16 + 1 >= self.free[port]
                       for k, (port, length, raw) in enumerate(frames))
            if fits:
                break
            end += 1
        for k, (port, length, raw) in enumerate(frames):
            last = end + k
            self.ends.add(last)
            self.free[port] = last + 1
            case.add_frame(port, last - (length + 15) // 16 + 1, raw)
        return end + len(frames) - 1


def burst_run(case, channels, bursts, spacing=(4, 14)):
    rng = case.rng
    schedule = BurstSchedule(case)
    for _ in range(bursts):
        channel = rng.choice(channels)
        items = channel.burst(rng, schedule.cursor)
        if channel.arb == ARB_A_PRIMARY and any(lo <= schedule.cursor < hi for lo, hi in channel.outages):
            items = [(LINE_B, channel.b_ports[k % 2] if line == LINE_A else port, first, count, hb)
                     for k, (line, port, first, count, hb) in enumerate(items)]
            ports = [item[1] for item in items]
            if len(set(ports)) < len(ports):
                items = items[:1] + [item for item in items[1:] if item[1] != items[0][1]][:1]
        schedule.place(channel, items)
        schedule.cursor += rng.randint(*spacing)
    return schedule


BURST_FORMATS = (("pp32le", b""), ("mold", b"BURST"), ("pm32be", b"BRST"), ("pp64le", b"BU"))


def burst_descriptors(case):
    for d, (fmt, session) in enumerate(BURST_FORMATS):
        case.descriptor(d, fmt)


def t_seq_burst(case):
    # one channel's packets on consecutive cycles across four ports, in every arbitration mode
    case.param("order_search", 1)
    case.param("cover", "duplicate trim lost gap_open gap_fill_direct line_policy failover "
               "heartbeat order_search gap_marker gap_merge discard")
    case.close_copies = True
    case.sizes = (4, 24)
    # status snapshots and counter reads take pipeline slots between the bursts
    case.param("follow", "60 61 66 67 70")
    burst_descriptors(case)
    channels = []
    index = 0
    for arb in (ARB_FIRST, ARB_A_PRIMARY, ARB_SINGLE):
        for d, (fmt, session) in enumerate(BURST_FORMATS):
            ch = 60 + index
            ports = [(index + k) % 8 for k in (0, 2, 1, 3)]
            channel = BurstChannel(case, ch, fmt, d, arb, index % 2 == 0, ports,
                                   session=session)
            if arb == ARB_A_PRIMARY and channel.lost_at_once:
                channel.outages = [(6000 + 1000 * d, 9000 + 1000 * d)]
            channels.append(channel)
            index += 1
    # gaps left open until the line wait marks them lost, between bursts of the channel
    for ch, fmt, d, arb, first_port in ((72, "pp32le", 0, ARB_FIRST, 4),
                                        (73, "pp64le", 3, ARB_SINGLE, 5),
                                        (74, "pp32le", 0, ARB_A_PRIMARY, 6),
                                        (75, "pp64le", 3, ARB_FIRST, 7)):
        channels.append(BurstChannel(case, ch, fmt, d, arb, False,
                                     [(first_port + k) % 8 for k in (0, 2, 1, 3)],
                                     session=dict(BURST_FORMATS)[fmt], line_wait=3))
    # up to four gaps open with merges and discards, mostly checked by invariants, because the
    # block's timers may fire up to 1 us ahead of the model's
    for ch, fmt, d, arb, first_port in ((76, "pp32le", 0, ARB_FIRST, 0),
                                        (77, "pp64le", 3, ARB_SINGLE, 1)):
        channels.append(BurstChannel(case, ch, fmt, d, arb, False,
                                     [(first_port + k) % 8 for k in (0, 2, 1, 3)],
                                     session=dict(BURST_FORMATS)[fmt], line_wait=3,
                                     crowded=True))
    burst_run(case, channels, 1500)


def t_seq_boundary(case):
    # consecutive packets of one channel across the 32-bit wrap, across carries into the high
    # word of a 64-bit sequence, and across session changes
    case.param("order_search", 1)
    case.param("cover", "wrap widened_above_2^32 restart lost gap_open order_search stale")
    # LOST of channel 85 carries into its high word with every jump
    case.param("follow", "85 87")
    case.close_copies = True
    case.sizes = (4, 24)
    burst_descriptors(case)
    wrap = 1 << 32
    ports = lambda i: [(i + k) % 8 for k in (0, 2, 1, 3)]
    plain = [
        BurstChannel(case, 80, "pp32le", 0, ARB_FIRST, True, ports(0), first=wrap - 96),
        BurstChannel(case, 81, "pm32be", 2, ARB_FIRST, False, ports(1), first=wrap - 160,
                     session=b"WRAP"),
        BurstChannel(case, 82, "mold", 1, ARB_A_PRIMARY, False, ports(2), first=wrap - 160,
                     session=b"CARRY", join=1),
        BurstChannel(case, 83, "pp64le", 3, ARB_SINGLE, True, ports(3), first=3 * wrap - 64,
                     session=b"HI", join=1),
        BurstChannel(case, 84, "pm32be", 2, ARB_A_PRIMARY, True, ports(4), first=wrap - 160,
                     session=b"PRIM"),
    ]
    jump = BurstChannel(case, 85, "pp32le", 0, ARB_FIRST, True, ports(5), first=1)
    restart = [
        BurstChannel(case, 86, "mold", 1, ARB_FIRST, False, ports(6), session=b"S0"),
        BurstChannel(case, 87, "pm32be", 2, ARB_FIRST, True, ports(7), first=wrap - 40,
                     session=b"S0", join=1),
        BurstChannel(case, 88, "pp64le", 3, ARB_A_PRIMARY, False, ports(0), first=wrap - 40,
                     session=b"S0", join=1),
    ]
    rng = case.rng
    schedule = BurstSchedule(case)
    sessions = {}
    for number in range(900):
        if number % 150 == 75:
            # E moves by 2^31 - 2, and the packet on the next cycle widens to the next 2^32
            e = jump.next
            a1, a2 = jump.a_ports
            b1, b2 = jump.b_ports
            far = e + 0x7FFFFFFE
            beyond = e + wrap - 3
            schedule.place(jump, [(LINE_A, a1, far, 1, False), (LINE_B, b1, beyond, 1, False),
                                  (LINE_A, a2, beyond + 1, 1, False)])
            jump.next = beyond + 2
            jump.sent = []
        elif number % 50 == 25:
            # a new session one cycle behind a packet that opened a gap or a lost range
            channel = restart[(number // 50) % 3]
            count = sessions[channel.channel] = sessions.get(channel.channel, 0) + 1
            new = b"S%d" % count
            old = channel.next
            first = 1 if channel.channel == 86 else wrap - 6 - 3 * count
            n = channel.size(rng)
            m = channel.size(rng)
            a1, a2 = channel.a_ports
            b1, b2 = channel.b_ports
            line, port = (LINE_A, a2) if channel.arb == ARB_A_PRIMARY else (LINE_B, b1)
            other = (LINE_B, b1) if channel.arb == ARB_A_PRIMARY else (LINE_A, a2)
            schedule.place(channel, [(LINE_A, a1, old + 2, n, False),
                                     (line, port, first, m, False, new),
                                     other + (first, m, False, new),
                                     (LINE_B, b2, old + 2 + n, 1, False)])
            channel.session = new
            channel.next = first + m
            channel.sent = []
        else:
            channel = rng.choice(plain + restart + [jump])
            schedule.place(channel, channel.burst(rng))
        schedule.cursor += rng.randint(6, 16)


def t_seq_counters(case):
    # counters and frontier read right after each record, with losses on both lines
    case.param("cover", "duplicate lost heartbeat_gap gap_open gap_marker line_policy failover")
    burst_descriptors(case)
    case.channel(100, "pp32le", 0, max_gap=LOST_AT_ONCE)
    case.channel(101, "mold", 1, max_gap=LOST_AT_ONCE)
    case.channel(102, "pm32be", 2, arb=ARB_A_PRIMARY, staleness=3000, max_gap=LOST_AT_ONCE)
    case.channel(103, "pp64le", 3, max_gap=4096, line_wait=4, gap_bound=40, quota=256)
    case.channel(104, "pp32le", 0, arb=ARB_SINGLE, max_gap=LOST_AT_ONCE)
    for ch, port in ((100, 0), (101, 2), (102, 4), (103, 6)):
        case.key(ch, LINE_A, port)
        case.key(ch, LINE_B, port + 1)
    case.key(104, LINE_A, 1)
    case.param("follow", "100 101 102 103 104")
    ab_feed(case, 100, (0, 1), 300, 100, 60, 200, loss=(0.08, 0.08), reorder=0.03,
            duplicate=0.05)
    ab_feed(case, 101, (2, 3), 250, 130, 72, 300, loss=(0.08, 0.08), reorder=0.03,
            duplicate=0.05, msgs=(1, 4), session=b"COUNT")
    ab_feed(case, 102, (4, 5), 250, 150, 72, 150, loss=(0.06, 0.1), duplicate=0.04,
            msgs=(1, 3), session=b"PRIM", pauses=((6000, 0),))
    ab_feed(case, 103, (6, 7), 300, 170, 60, 400, loss=(0.1, 0.1), reorder=0.02,
            session=b"LW")
    # a stretch in which A of channel 102 is silent, so B fails over
    case.frames[4] = [f for f in case.frames[4] if not 7000 <= f[0] < 11000]
    rng = case.rng
    seq = 1
    for i in range(200):
        if rng.random() < 0.2:
            seq += rng.randint(1, 4)
            case.packet(1, 140 + 90 * i, 104, LINE_A, seq, heartbeat=True)
        else:
            case.packet(1, 140 + 90 * i, 104, LINE_A, seq)
            seq += 1


def t_latency_recovery(case):
    # channel 40 runs in order on port 6 while channel 41 holds data behind gaps that both
    # lines miss and releases it when the replies arrive on port 7
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=6)
    case.channel(40, "pp32le", 0, arb=ARB_SINGLE)
    case.key(40, LINE_A, 6)
    recovery_channel(case, 41, "pp32le", 0, (0, 1), line_wait=2, gap_bound=500, quota=512)
    packets = packetize(case, 41, 1, 3000)
    both = {s for s, _ in packets if (s % 150 == 75 or s % 400 in (200, 201)) and s < 2900}
    a_only = {s for s, _ in packets if case.rng.random() < 0.02} - both
    send(case, 41, 0, LINE_A, packets, 100, 50, drop=both | a_only)
    send(case, 41, 1, LINE_B, packets, 400, 50, drop=both)
    case.serve(41, 0, 1, 3001)
    for k in range(3600):
        case.packet(6, 150 + 41 * k, 40, LINE_A, 1 + k)
    case.param("latency_channel", 40)
    case.param("latency_limit", 40)
    case.param("latency_beside", 41)
    case.param("exact", 40)
    case.check("lost", 40, 0)
    case.check("lost", 41, 0)
    case.check("recovered", 41, len(both))
    case.check("port_counter", 6, 12, 3600, 3600)
    case.check("requests_valid")


def t_gap_watermark(case):
    # channels 400 and 401 hold exactly the watermark of 10 cells behind their gaps, and each
    # packet of 402 to 404 that reveals a gap in that time is refused, far below its quota
    case.event(0, "write", "0x20", 10)
    case.event(10, "expect", "0x20", 10)
    case.descriptor(0, "pp32le")
    case.descriptor(1, "mold")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=6)
    for ch, port in ((400, 0), (401, 1)):
        recovery_channel(case, ch, "pp32le", 0, (port, None), arb=ARB_SINGLE,
                         recovery=RECOVERY_LOST, line_wait=100, gap_bound=1000, quota=64)
        send(case, ch, port, LINE_A, packetize(case, ch, 1, 10), 200 + 50 * port, 200, drop={5})
        send(case, ch, port, LINE_A, packetize(case, ch, 11, 10), 50000 + 50 * port, 100)
        case.check("lost", ch, 1)
    for ch, port, fmt, desc, quota in ((402, 2, "pp32le", 0, 64), (403, 3, "pp32le", 0, 16),
                                       (404, 4, "mold", 1, 12)):
        recovery_channel(case, ch, fmt, desc, (port, None), arb=ARB_SINGLE, line_wait=5,
                         gap_bound=2000, quota=quota)
        offset = 30 * (port - 2)
        send(case, ch, port, LINE_A, packetize(case, ch, 1, 6), 3000 + offset, 100, drop={5})
        case.packet(port, 12000 + offset, ch, LINE_A, 8)
        case.check("lost", ch, 0)
        case.check("counter", ch, 5, 3, 3)
    send(case, 402, 2, LINE_A, packetize(case, 402, 9, 31), 22000, 100)
    send(case, 403, 3, LINE_A, packetize(case, 403, 9, 21), 22030, 100)
    send(case, 404, 4, LINE_A, packetize(case, 404, 9, 51), 22060, 100)

    # with room again, 402 holds four packets behind a gap at 40
    send(case, 402, 2, LINE_A, packetize(case, 402, 40, 5), 52000, 100, drop={40})

    # a watermark of 2 is held by 403 alone, and 404 is refused behind a new gap at 60
    case.event(68000, "write", "0x20", 2)
    send(case, 403, 3, LINE_A, packetize(case, 403, 30, 3), 70000, 100, drop={30})
    case.packet(4, 71000, 404, LINE_A, 61)
    case.serve(402, 0, 1, 45)
    case.serve(403, 0, 1, 33)
    case.serve(404, 0, 1, 62)

    channels = (400, 401, 402, 403, 404)
    for ch in channels:
        case.event(5500, "state", ch)
        case.event(5500, "counters_exact", ch, ch - 400)
        for cycle in (12500, 20500, 48000, 73000):
            case.event(cycle, "state", ch)
    for ch in (402, 403, 404):
        case.event(20500, "counters_exact", ch, ch - 400)
    case.event(73000, "counters_exact", 403, 3)
    case.event(73000, "counters_exact", 404, 4)
    case.event(90000, "pool_free")
    case.check("recovered", 402, 5)
    case.check("recovered", 403, 5)
    case.check("recovered", 404, 6)
    case.check("port_counter", 2, 13, 4, 4)
    case.check("port_counter", 2, 14, 2, 2)
    case.check("port_counter", 3, 13, 2, 2)
    case.check("port_counter", 3, 14, 2, 2)
    case.check("port_counter", 4, 13, 0, 0)
    case.check("port_counter", 4, 14, 3, 3)
    case.check("requests_valid")
    case.param("exact", " ".join(str(ch) for ch in channels))
    case.param("cover", "no_room no_room_gap held")


def t_gap_watermark_behind(case):
    # channel 410 holds the whole watermark of 4 cells, and channel 411 opens a gap whose
    # next three packets, in order behind it, are refused
    case.event(0, "write", "0x20", 4)
    case.descriptor(0, "pp32le")
    case.recovery_session(0, 7)
    case.server(0, rtt_us=6)
    recovery_channel(case, 410, "pp32le", 0, (0, None), arb=ARB_SINGLE, recovery=RECOVERY_LOST,
                     line_wait=100, gap_bound=1000, quota=64)
    send(case, 410, 0, LINE_A, packetize(case, 410, 1, 9), 200, 200, drop={5})
    send(case, 410, 0, LINE_A, packetize(case, 410, 10, 10), 50000, 100)
    recovery_channel(case, 411, "pp32le", 0, (1, None), arb=ARB_SINGLE, line_wait=5,
                     gap_bound=2000, quota=64)
    send(case, 411, 1, LINE_A, packetize(case, 411, 1, 9), 3000, 100, drop={5})
    send(case, 411, 1, LINE_A, packetize(case, 411, 10, 10), 30000, 100)
    case.serve(411, 0, 1, 20)
    for ch in (410, 411):
        case.event(5500, "state", ch)
        case.event(5500, "counters_exact", ch, ch - 410)
    case.event(60000, "pool_free")
    case.check("lost", 410, 1)
    case.check("lost", 411, 0)
    case.check("counter", 411, 5, 1, 1)
    case.check("port_counter", 1, 14, 4, 4)
    case.check("requests_valid")
    case.param("exact", "410 411")


def fill_channel(case, channel, ports, lost=0, **overrides):
    fill = dict(recovery=RECOVERY_LOST, join=1, line_wait=20, gap_bound=40, quota=128)
    fill.update(overrides)
    case.channel(channel, "m64be", 0, **fill)
    for line, port in zip((LINE_A, LINE_B), ports):
        if port is not None:
            case.key(channel, line, port)
    case.check("lost", channel, lost)
    case.check("counter", channel, 7, lost, lost)


def fill_episodes(case, channel, ports, steps, width, episodes=3):
    # each step is (line, first offset, count), or (line, next expected offset, 0) for a heartbeat,
    # 100 cycles apart from a base sequence that moves on by width each episode
    seq = 90
    for episode in range(episodes):
        base = 200 + 1500 * episode + ports[0]
        for k, (line, offset, count) in enumerate(steps):
            port = ports[0] if line == LINE_A else ports[1]
            if count:
                case.packet(port, base + 100 * k, channel, line, seq + offset, count)
            else:
                case.packet(port, base + 100 * k, channel, line, seq + offset, heartbeat=True)
        seq += width

    # a status read past every gap's bound keeps the run going until any gap left open in the
    # block has become a lost range
    case.event(200 + 1500 * episodes + 45 * US, "read", "0x10")


def t_fill_above_h(case):
    # a packet fills the gap that a heartbeat opened and runs on above H, and a b packet fills
    # the later of two gaps and runs on above H
    case.descriptor(0, "m64be")
    fill_channel(case, 420, (0, None))
    fill_channel(case, 421, (2, 3))
    fill_episodes(case, 420, (0, None), ((LINE_A, 0, 10), (LINE_A, 11, 0), (LINE_A, 10, 3),
                                         (LINE_A, 13, 1)), 14)
    fill_episodes(case, 421, (2, 3), ((LINE_A, 0, 10), (LINE_A, 11, 2), (LINE_A, 14, 1),
                                      (LINE_B, 13, 4), (LINE_A, 17, 2), (LINE_B, 10, 1)), 19)
    case.param("exact", "420 421")
    case.param("cover", "fill_above_h")


def t_fill_two_gaps(case):
    # one packet over two gaps and the held data between and behind them, on a alone, and a b
    # packet over a gap, the held data behind it and the range above H, whose a copy is lost
    case.descriptor(0, "m64be")
    fill_channel(case, 422, (4, None))
    fill_channel(case, 423, (5, 6))
    fill_episodes(case, 422, (4, None), ((LINE_A, 0, 10), (LINE_A, 12, 2), (LINE_A, 16, 2),
                                         (LINE_A, 10, 8), (LINE_A, 18, 1)), 19)
    fill_episodes(case, 423, (5, 6), ((LINE_A, 0, 10), (LINE_A, 12, 2), (LINE_B, 10, 6),
                                      (LINE_A, 16, 1)), 17)
    case.param("exact", "422 423")
    case.param("cover", "fill_over_held fill_above_h")


def t_fill_edges(case):
    # a b packet over the upper part of one gap, the held data after it and the lower part of
    # the next gap, then b fills what is left of both
    case.descriptor(0, "m64be")
    fill_channel(case, 424, (0, 1))
    fill_episodes(case, 424, (0, 1), ((LINE_A, 0, 10), (LINE_A, 12, 2), (LINE_A, 16, 2),
                                      (LINE_B, 11, 4), (LINE_B, 10, 1), (LINE_B, 15, 1),
                                      (LINE_A, 18, 1)), 19)
    case.param("exact", "424")
    case.param("cover", "fill_over_held")


def session_episode(case, channel, port, start, held, session, restart, id_old, id_new):
    # packets of the old session that leave a gap and held data, then the new session's first
    # two packets far above first_seq
    cycle = start
    for seq in held:
        case.packet(port, cycle, channel, LINE_A, seq, session=id_old)
        cycle += 100
    for seq in (restart, restart + 1):
        case.packet(port, cycle, channel, LINE_A, seq, session=id_new)
        cycle += 100
    return cycle


def session_channel(case, channel, port):
    case.channel(channel, "s32be", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, first_seq=500,
                 max_gap=300, line_wait=30, gap_bound=40, quota=128)
    case.key(channel, LINE_A, port)


def session_ids(*numbers):
    return [struct.pack(">I", n) for n in numbers]


def t_session_slots(case):
    # six channels change session in the same cycle on six ports, each with a gap open and a
    # packet held, so that their decisions take two control elements in consecutive slots
    case.descriptor(0, "s32be")
    one, two, three = session_ids(1, 2, 3)
    for port in range(6):
        channel = 430 + port
        session_channel(case, channel, port)
        cycle = session_episode(case, channel, port, 200, (500, 502), one, 1500, one, two)
        session_episode(case, channel, port, cycle + 200, (1503,), two, 1500, two, three)
        case.check("marker", channel, 501, 1, FLAG_SESSION_END)
        case.check("marker", channel, 500, 1000, 0)
        case.check("marker", channel, 1502, 1, FLAG_SESSION_END)
        case.check("lost", channel, 2 + 2 * 1000)
    case.param("exact", " ".join(str(430 + port) for port in range(6)))


def t_session_four_gaps(case):
    # a session change that closes four open gaps with a packet held behind each, at a packet
    # whose range below it is wider than max_gap
    case.descriptor(0, "s32be")
    one, two, three = session_ids(1, 2, 3)
    channel = 436
    session_channel(case, channel, 0)
    cycle = session_episode(case, channel, 0, 200, (500, 502, 504, 506, 508), one, 1500, one, two)
    session_episode(case, channel, 0, cycle + 200, (1503, 1505, 1507, 1509), two, 1500, two,
                    three)
    for first in (501, 503, 505, 507, 1502, 1504, 1506, 1508):
        case.check("marker", channel, first, 1, FLAG_SESSION_END)
    case.check("marker", channel, 500, 1000, 0)
    case.check("lost", channel, 8 + 2 * 1000)
    case.param("exact", channel)


def t_line_rate_swaps(case):
    # eight ports of 60-byte frames at line rate, with the two frames of every eighth pair
    # swapped, so that each channel holds a packet per swap and must be back to direct delivery
    # before the next swap
    case.descriptor(0, "p64le")
    frames = 3000
    swaps = 0
    for port in range(8):
        channel = 448 + port
        case.channel(channel, "p64le", 0, arb=ARB_SINGLE, recovery=RECOVERY_LOST, line_wait=20,
                     gap_bound=100, quota=2048)
        case.key(channel, LINE_A, port)
        order = list(range(1, frames + 1))
        swaps = 0
        for pair in range(7, frames // 2, 8):
            order[2 * pair], order[2 * pair + 1] = order[2 * pair + 1], order[2 * pair]
            swaps += 1
        for k, seq in enumerate(order):
            case.packet(port, 100 + port + (k * 1032) // 100, channel, LINE_A, seq,
                        sizes=(10, 10))
        case.check("lost", channel, 0)
        case.check("counter", channel, 4, 0, 0)
        case.check("port_counter", port, 14, 0, 0)
        case.check("port_counter", port, 13, swaps, frames)

        # the last packet before each swap leaves as fast as a direct delivery at line rate
        case.check("latency_every", channel, 14, 16, 40)
    case.param("no_overflow", 1)
    case.param("drain_limit", 200)


def t_lost_merge_discard(case):
    # a range wider than max_gap queues behind the fourth gap, a fifth gap merges into the
    # fourth and discards it, and b then sends every missing sequence
    case.descriptor(0, "p64le")
    channel = 440
    case.channel(channel, "p64le", 0, recovery=RECOVERY_LOST, first_seq=100, max_gap=5,
                 line_wait=60, gap_bound=70, quota=128)
    case.key(channel, LINE_A, 0)
    case.key(channel, LINE_B, 1)
    live = (100, 103, 106, 109, 112, 200, 203)
    for k, seq in enumerate(live):
        case.packet(0, 200 + 40 * k, channel, LINE_A, seq)
    missing = [101, 102, 104, 105, 107, 108] + list(range(110, 203))
    for k, seq in enumerate(missing):
        case.packet(1, 200 + 40 * len(live) + 100 + 40 * k, channel, LINE_B, seq)
    case.check("lost", channel, 0)
    case.check("counter", channel, 7, 0, 0)
    case.param("exact", channel)
    case.param("cover", "gap_merge discard_lost")


# random loss, reordering and recovery on many small channels at once

MIX_FORMATS = (("mold", b"MIX"), ("pm64le", b""), ("pm32be", b"MX"), ("m64be", b""))


def mix_cut(rng, first, end, sizes):
    packets = []
    seq = first
    while seq < end:
        n = min(rng.randint(*sizes), end - seq)
        packets.append((seq, n))
        seq += n
    return packets


def mix_losses(rng, first, end, max_gap, heartbeats):
    # sequences lost on both lines, lost on a alone, and a heartbeats (cycle sequence, N)
    both, a_only, beats = set(), set(), []
    seq = first + 4
    while seq < end - 12:
        draw = rng.random()
        if draw < 0.02:
            width = rng.randint(1, 3) if rng.random() < 0.7 else rng.randint(max_gap + 1, max_gap + 3)
            both.update(range(seq, seq + width))
            seq += width + rng.randint(2, 8)
        elif draw < 0.05:
            width = rng.randint(max_gap + 1, max_gap + 4)
            a_only.update(range(seq, seq + width))
            if heartbeats and rng.random() < 0.5:
                beats.append((seq + width - 1, seq + width))
            seq += width + rng.randint(1, 6)
        elif draw < 0.06:
            # every other a packet of a stretch, so a fifth gap merges
            for k in range(5):
                a_only.update(range(seq + 3 * k, seq + 3 * k + 1))
            seq += 16
        else:
            seq += 1
    return both, a_only, beats


class MixSchedule:
    # frames of one channel on different ports end at least 24 cycles apart, so that the
    # port arbiter cannot take them in either order
    def __init__(self, case):
        self.case = case
        self.frames = []

    def add(self, port, cycle, channel, line, seq, count=1, session=b"", heartbeat=False):
        self.add_raw(port, cycle, channel,
                     self.case.packet_frame(port, channel, line, seq, count, session, heartbeat))

    def add_raw(self, port, cycle, channel, raw):
        self.frames.append((cycle, port, channel, raw))

    def place(self):
        free = {p: 0 for p in range(8)}
        ends = {}
        for cycle, port, channel, raw in sorted(self.frames, key=lambda f: f[0]):
            beats = (max(len(raw), MIN_FRAME) + 15) // 16
            start = max(cycle, free[port])
            while any(other != port and abs(start + beats - 1 - end) < 24
                      for other, end in ends.get(channel, [])[-8:]):
                start += 1
            free[port] = start + beats
            ends.setdefault(channel, []).append((port, start + beats - 1))
            self.case.add_frame(port, start, raw)


def mix_send(case, schedule, channel, port, line, packets, timing, lost, loss, reorder=0.0,
             duplicate=0.0, session=b""):
    rng = case.rng
    sent = []
    for seq, n in packets:
        if lost.intersection(range(seq, seq + n)) or rng.random() < loss:
            continue
        sent.append([timing(seq + n - 1), seq, n])
    for i in range(len(sent) - 1):
        if rng.random() < reorder:
            sent[i][0], sent[i + 1][0] = sent[i + 1][0], sent[i][0]
    for cycle, seq, n in sent:
        schedule.add(port, cycle, channel, line, seq, n, session=session)
        if rng.random() < duplicate:
            schedule.add(port, cycle + rng.randint(30, 60), channel, line, seq, n, session=session)


def mix_channel(case, schedule, channel, desc, ports, start, count, recovery, quota,
                session_index=0):
    rng = case.rng
    fmt, session = MIX_FORMATS[desc]
    max_gap = rng.randint(2, 5)
    line_wait = rng.choice((6, 8))
    gap_bound = 400 if recovery == RECOVERY_RETRANS else 200
    arb = rng.choice((ARB_FIRST, ARB_FIRST, ARB_A_PRIMARY))

    # the harness keeps no copy of a b packet refused by line policy, so an a-primary channel
    # whose gaps may differ from the model's at its quota could name a copy it does not know
    if quota < 256:
        arb = ARB_FIRST
    recovery_channel(case, channel, fmt, desc, ports, session=session_index, arb=arb,
                     recovery=recovery, line_wait=line_wait, gap_bound=gap_bound, quota=quota,
                     max_gap=max_gap, staleness=1000000)
    step = rng.randint(90, 130)
    skew = rng.randint(200, 900)
    timing = lambda seq: start + (seq - 1) * step + rng.randint(0, 20)
    end = 1 + count
    both, a_only, beats = mix_losses(rng, 1, end, max_gap, "hb_count_zero" in format_fields(fmt))
    mix_send(case, schedule, channel, ports[0], LINE_A, mix_cut(rng, 1, end, (1, 3)), timing,
             both | a_only, 0.06, reorder=0.04, duplicate=0.03, session=session)
    mix_send(case, schedule, channel, ports[1], LINE_B, mix_cut(rng, 1, end, (1, 8)),
             lambda seq: timing(seq) + skew, both, 0.06, session=session)
    for seq, next_expected in beats:
        schedule.add(ports[0], timing(seq) + 10, channel, LINE_A, next_expected, heartbeat=True,
                     session=session)
    if recovery == RECOVERY_RETRANS:
        case.serve(channel, session_index, 1, end, session=session, msgs=(1, 6))
    return end


def t_gap_random(case):
    # per-message channels with loss on both lines and b cut apart from a, so that b packets
    # and replies run over held data, queued lost ranges and later gaps
    for d, (fmt, session) in enumerate(MIX_FORMATS):
        case.descriptor(d, fmt)
    rng = case.rng
    case.recovery_session(0, 7, max_count=rng.randint(2, 6), bucket=8, refill_us=1,
                          backoff_us=8, retry_limit=2, session_id=True)
    case.server(0, rtt_us=4, req_loss_pct=5, reply_loss_pct=10)
    schedule = MixSchedule(case)
    for i in range(10):
        channel = 120 + i
        recovery = RECOVERY_RETRANS if i % 2 == 0 else RECOVERY_LOST
        quota = rng.choice((8, 256, 256, 256))
        mix_channel(case, schedule, channel, i % len(MIX_FORMATS), (i % 7, (i + 3) % 7),
                    200 + 37 * i, 200, recovery, quota)
    schedule.place()
    case.check("requests_valid")


def mix_snapshot(case, schedule, port, cycle, channel, last_applied, packets, spacing):
    # one snapshot pass as in Case.snapshot, placed beside the channel's live frames
    fmt = Format("snap64le")
    count = 2
    for k in range(packets):
        flags = (0x01 if k == 0 else 0) | (0x02 if k == packets - 1 else 0)
        first = (last_applied << 8) + k * count
        messages = [fmt.message(channel + 1024, first + i, (4, 24)) for i in range(count)]
        payload = fmt.payload(1 + k * count, messages, last_applied=last_applied, flags=flags)
        schedule.add_raw(port, cycle + k * spacing, channel,
                         case.fast_frame(channel, LINE_SNAPSHOT, port, payload))


def t_snapshot_random(case):
    # snapshot channels that also write a held ring: each episode opens a gap that both lines
    # miss and queues a range wider than max_gap behind it, and a snapshot then ends at a
    # random point from inside that gap to past H
    rng = case.rng
    for d, (fmt, session) in enumerate(MIX_FORMATS):
        case.descriptor(d, fmt)
    snapshot_desc = len(MIX_FORMATS)
    case.descriptor(snapshot_desc, "snap64le")
    case.recovery_session(0, 7, snapshot_request=1)
    schedule = MixSchedule(case)
    step = 200
    width = 80
    episodes = 3
    drain = 0
    for i in range(6):
        channel = 140 + i
        desc = i % len(MIX_FORMATS)
        fmt, session = MIX_FORMATS[desc]
        ports = (i % 7, (i + 2) % 7)
        max_gap = rng.randint(2, 4)
        line_wait = 8
        recovery_channel(case, channel, fmt, desc, ports, recovery=RECOVERY_SNAPSHOT,
                         snapshot=snapshot_desc, line_wait=line_wait, gap_bound=150, quota=256,
                         max_gap=max_gap, to_ring=1, ring=1 + i)
        case.key(channel, LINE_SNAPSHOT, 7)
        case.ring(1 + i, 0x300000000 + (i << 20), 12, 0x7000400 + 0x40 * i)
        case.param("consumer_%d" % (1 + i), "hold")
        start = 300 + 61 * i
        timing = lambda seq: start + (seq - 1) * step + rng.randint(0, 20)
        skew = rng.randint(200, 700)
        end = 1 + episodes * width
        both, a_only, beats = set(), set(), []
        for episode in range(episodes):
            base = 1 + episode * width
            hole = base + rng.randint(4, 8)
            both.update(range(hole, hole + rng.randint(1, max_gap)))
            wide = hole + rng.randint(6, 12)
            wide_end = wide + rng.randint(max_gap + 1, max_gap + 4)
            a_only.update(range(wide, wide_end))
            if rng.random() < 0.5:
                beats.append((wide_end - 1, wide_end))
            latest = hole
            if rng.random() < 0.5:
                latest = wide_end + rng.randint(3, 8)
                both.update(range(latest, latest + rng.randint(1, max_gap)))

            # past the line wait of every gap of the episode, so that each waits for it
            begin = timing(latest) + (line_wait + 12) * US
            last_applied = hole + rng.randint(0, 40)
            mix_snapshot(case, schedule, 7, begin, channel, last_applied, rng.randint(1, 3),
                         rng.randint(200, 400))
        mix_send(case, schedule, channel, ports[0], LINE_A, mix_cut(rng, 1, end, (1, 3)), timing,
                 both | a_only, 0.04, reorder=0.03, duplicate=0.03, session=session)
        mix_send(case, schedule, channel, ports[1], LINE_B, mix_cut(rng, 1, end, (1, 6)),
                 lambda seq: timing(seq) + skew, both, 0.04, session=session)
        for seq, next_expected in beats:
            schedule.add(ports[0], timing(seq) + 10, channel, LINE_A, next_expected,
                         heartbeat=True, session=session)
        drain = max(drain, timing(end) + 40 * US)

        # after the drain every ring takes the records that it owes
        tail = mix_cut(rng, end, end + 20, (1, 3))
        mix_send(case, schedule, channel, ports[0], LINE_A, tail,
                 lambda seq: drain + 20 * US + (seq - end) * step, set(), 0.0, session=session)
    schedule.place()
    for i in range(6):
        case.event(drain, "consumer", 1 + i, "drain")
        case.event(drain + 200, "consumer", 1 + i, "follow")
    case.check("requests_valid")


def t_ring_snapshot_owed(case):
    # Two snapshot channels write rings of 64 slots whose consumers are held. Channel 60 fills
    # its ring and owes [64, 71) when its snapshot messages are dropped. Channel 61 drops the
    # two-slot message 63 with one slot left, so [63, 64) takes that slot and nothing is owed
    # when its snapshot messages are dropped. No lost range is queued behind either gap.
    case.descriptor(0, "mold")
    case.descriptor(1, "snap64le")
    case.recovery_session(0, 7, snapshot_request=1)
    case.sizes = (4, 20)
    session = b"OWED"
    for channel, port, ring, last, missing, last_applied in ((60, 0, 1, 80, (71, 72), 75),
                                                             (61, 1, 2, 70, (64, 65), 67)):
        case.channel(channel, "mold", 0, arb=ARB_SINGLE, recovery=RECOVERY_SNAPSHOT, snapshot=1,
                     stream=0, to_ring=1, ring=ring, line_wait=2, gap_bound=150, quota=64,
                     reply_port=reply_port(channel))
        case.key(channel, LINE_A, port)
        case.key(channel, LINE_SNAPSHOT, 7)
        case.ring(ring, 0x400000000 + (ring << 20), 12, 0x7000800 + 0x40 * ring)
        case.param("consumer_%d" % ring, "hold")
        for seq in range(1, last + 1):
            if seq in missing:
                continue
            sizes = (40, 40) if channel == 61 and seq == 63 else None
            case.packet(port, 200 + 17 * port + (seq - 1) * US, channel, LINE_A, seq,
                        session=session, sizes=sizes)
        case.snapshot(7, 33000 + 2000 * port, channel, last_applied, packets=2, spacing=400)
        case.event(40000, "consumer", ring, "drain")
        case.event(40200, "consumer", ring, "follow")
        for seq in range(last + 1, last + 11):
            case.packet(port, 42000 + 17 * port + (seq - last - 1) * US, channel, LINE_A, seq,
                        session=session)

    # what the rings owe, worked from the drop rule
    case.check("marker", 60, 64, 17, 0x10)
    case.check("marker", 61, 63, 1, 0x10)
    case.check("marker", 61, 64, 7, 0x10)
    case.check("counter", 60, 7, 5, 5)
    case.check("counter", 61, 7, 4, 4)
    case.param("exact", "60 61")
    case.param("cover", "ring_full_snapshot snapshot_covered overflow_marker")
def t_run_marked_segment(case):
    # b runs through held segments that hold a lost range queued for exceeding max_gap: over one
    # segment up to the held data behind the second gap, over two segments up to the held data
    # behind the third gap, and over one segment behind the last gap and above H
    case.descriptor(0, "m64be")
    episodes = (
        (425, (0, 1), ((LINE_A, 0, 10), (LINE_A, 12, 2), (LINE_A, 20, 2), (LINE_A, 24, 2),
                       (LINE_B, 10, 14)), 26, 3),
        (426, (2, 3), ((LINE_A, 0, 10), (LINE_A, 12, 2), (LINE_A, 20, 2), (LINE_A, 24, 2),
                       (LINE_A, 30, 2), (LINE_A, 34, 2), (LINE_B, 10, 24)), 36, 5),
        (427, (4, 5), ((LINE_A, 0, 10), (LINE_A, 12, 2), (LINE_A, 20, 2), (LINE_B, 10, 16),
                       (LINE_A, 26, 2)), 28, 2),
    )
    for channel, ports, steps, width, gaps in episodes:
        fill_channel(case, channel, ports, max_gap=3)
        fill_episodes(case, channel, ports, steps, width)
        case.check("counter", channel, 4, 0, 0)
        case.check("counter", channel, 5, 3 * gaps, 3 * gaps)
    case.param("exact", "425 426 427")
    case.param("cover", "fill_over_held fill_above_h discard_lost")


def t_recovered_discard(case):
    # replies held behind a gap are discarded by a b packet that runs through them, and by a
    # fifth gap that merges into the fourth
    case.descriptor(0, "m64be")
    case.descriptor(1, "p64le")
    setups = ((428, 0, (0, 1, 2), 90), (429, 1, (4, 5, 6), 100))
    for channel, desc, ports, first in setups:
        fmt = "m64be" if desc == 0 else "p64le"
        case.channel(channel, fmt, desc, recovery=RECOVERY_RETRANS, line_wait=20, gap_bound=40,
                     max_gap=4, first_seq=first, quota=128)
        for line, port in zip((LINE_A, LINE_B, LINE_RETRANS), ports):
            case.key(channel, line, port)
        case.check("lost", channel, 0)
        case.check("counter", channel, 4, 0, 0)
        case.check("counter", channel, 6, 0, 0)
        case.check("counter", channel, 7, 0, 0)
        case.check("recovered", channel, 0, 0)

    # [90, 100), [104, 106) held behind [100, 104), reply [102, 104), then b [100, 106)
    seq = 90
    for episode in range(3):
        cycle = 200 + 1500 * episode
        for k, (line, offset, count) in enumerate(((LINE_A, 0, 10), (LINE_A, 14, 2),
                                                   (LINE_RETRANS, 12, 2), (LINE_B, 10, 6))):
            case.packet((0, 1, 2)[line], cycle + 100 * k, 428, line, seq + offset, count)
        seq += 16
    case.check("counter", 428, 5, 3, 3)

    # four one-sequence gaps, reply 109 held behind the fourth, 112 merges [110, 112) into it and
    # discards 108 and 109, then b fills every gap
    seq = 100
    for episode in range(3):
        cycle = 5000 + 2000 * episode
        steps = [(LINE_A, offset) for offset in (0, 2, 4, 6, 8)]
        steps += [(LINE_RETRANS, 9), (LINE_A, 12)]
        steps += [(LINE_B, offset) for offset in (1, 3, 5, 7, 8, 9, 10, 11)]
        for k, (line, offset) in enumerate(steps):
            case.packet((4, 5, 6)[line], cycle + 100 * k, 429, line, seq + offset)
        seq += 13
    case.check("counter", 429, 5, 15, 15)
    case.param("exact", "428 429")
    case.param("cover", "fill_over_held gap_merge discard_recovered")


def refused_episodes(case, channel, ports, steps, width, status, markers, period=15000,
                     episodes=3):
    # each step is (cycle, line, first offset, count), a count of zero giving a heartbeat with
    # that next expected offset, and each episode starts width sequences above the last
    seq = 90
    for episode in range(episodes):
        base = 200 + period * episode + ports[0]
        for cycle, line, offset, count in steps:
            port = ports[0] if line == LINE_A else ports[1]
            if count:
                case.packet(port, base + cycle, channel, line, seq + offset, count)
            else:
                case.packet(port, base + cycle, channel, line, seq + offset, heartbeat=True)

        # E, H and the open gaps after the refusal, read from one status snapshot
        cycle, frontier, high, gaps = status
        address = 0x20000 + 0x20 * channel
        case.event(base + cycle, "expect", "0x%05x" % address, seq + frontier)
        case.event(base + cycle, "expect", "0x%05x" % (address + 8), seq + high)
        case.event(base + cycle, "expect", "0x%05x" % (address + 12), 0)
        case.event(base + cycle, "expect_mask", "0x%05x" % (address + 28), gaps, 7)
        for offset, count in markers:
            case.check("marker", channel, seq + offset, count, 0)
        seq += width

    # the read keeps the run going past the bound of every gap left open in the block
    case.event(200 + period * episodes + 45 * US, "read", "0x10")


def refused_ports(case, ports, episodes, delivered_a, held_a, dropped_a, delivered_b):
    # one refused b packet per episode
    port_a, port_b = ports
    case.check("port_counter", port_a, 12, episodes * delivered_a, episodes * delivered_a)
    case.check("port_counter", port_a, 13, episodes * held_a, episodes * held_a)
    case.check("port_counter", port_a, 14, episodes * dropped_a, episodes * dropped_a)
    case.check("port_counter", port_b, 12, episodes * delivered_b, episodes * delivered_b)
    case.check("port_counter", port_b, 13, 0, 0)
    case.check("port_counter", port_b, 14, episodes, episodes)


def t_refused_run_above(case):
    # A sends [90, 100), [102, 104) and [106, 108), which fill the quota of two cells behind the
    # gaps [100, 102) and [104, 106). B [104, 110) would run over the second gap and its segment
    # to above H and is refused, so [108, 110) opens a third gap without counting in GAPS. B
    # [100, 102) comes 3,000 cycles later, and both upper gaps are lost at their line wait.
    case.descriptor(0, "m64be")
    case.sizes = (4, 20)
    channel, ports = 456, (0, 1)
    fill_channel(case, channel, ports, lost=12, quota=2)
    steps = ((0, LINE_A, 0, 10), (100, LINE_A, 12, 2), (200, LINE_A, 16, 2),
             (300, LINE_B, 14, 6), (3300, LINE_B, 10, 2))
    refused_episodes(case, channel, ports, steps, 20, (800, 10, 20, 3), ((14, 2), (18, 2)))
    case.check("counter", channel, 4, 0, 0)
    case.check("counter", channel, 5, 6, 6)
    refused_ports(case, ports, 3, 1, 2, 0, 1)
    case.param("exact", channel)
    case.param("cover", "no_room_run no_room_cover")


def t_refused_run_edges(case):
    # refused b runs, each on its own channel with the quota full:
    #   457  over the last gap [104, 108), which a heartbeat opened and which ends at H, so the
    #        gap grows to [104, 110)
    #   458  over the fourth gap [106, 107) and its segment, so [108, 110) merges into that gap
    #        and the held packet 107 is discarded
    #   459  from the second of three gaps through two held segments, so [106, 108) opens a
    #        fourth gap timed from the refusal
    #   460  ending exactly at H, which changes nothing
    case.descriptor(0, "m64be")
    case.sizes = (4, 20)
    channels = (
        (457, (0, 1), 1, ((0, LINE_A, 0, 10), (100, LINE_A, 12, 2), (200, LINE_A, 18, 0),
                          (300, LINE_B, 14, 6), (3300, LINE_B, 10, 2)),
         20, (800, 10, 20, 2), ((14, 6),), 2, (1, 1, 1, 1)),
        (458, (2, 3), 4, ((0, LINE_A, 0, 10), (100, LINE_A, 11, 1), (200, LINE_A, 13, 1),
                          (300, LINE_A, 15, 1), (400, LINE_A, 17, 1), (500, LINE_B, 16, 4),
                          (3500, LINE_B, 10, 1), (4500, LINE_B, 12, 1), (5500, LINE_B, 14, 1)),
         20, (1000, 10, 20, 4), ((16, 4),), 4, (1, 4, 0, 3)),
        (459, (4, 5), 3, ((0, LINE_A, 0, 10), (100, LINE_A, 11, 1), (200, LINE_A, 13, 1),
                          (300, LINE_A, 15, 1), (400, LINE_B, 12, 6), (3400, LINE_B, 10, 1)),
         18, (900, 10, 18, 4), ((12, 1), (14, 1), (16, 2)), 3, (1, 3, 0, 1)),
        (460, (6, 7), 2, ((0, LINE_A, 0, 10), (100, LINE_A, 12, 2), (200, LINE_A, 16, 2),
                          (300, LINE_B, 14, 4), (3300, LINE_B, 10, 2)),
         18, (800, 10, 18, 2), ((14, 2),), 2, (1, 2, 0, 1)),
    )
    for channel, ports, quota, steps, width, status, markers, gaps, port_counts in channels:
        lost = 3 * sum(count for _, count in markers)
        fill_channel(case, channel, ports, lost=lost, quota=quota)
        refused_episodes(case, channel, ports, steps, width, status, markers)
        case.check("counter", channel, 4, 0, 0)
        case.check("counter", channel, 5, 3 * gaps, 3 * gaps)
        refused_ports(case, ports, 3, *port_counts)
    case.param("exact", " ".join(str(channel) for channel, *_ in channels))
    case.param("cover", "no_room_run no_room_extend no_room_cover gap_merge discard")


TESTS = {
    "inorder": t_inorder, "ab_skew": t_ab_skew, "ab_consecutive": t_ab_consecutive,
    "dup_trim": t_dup_trim, "lines": t_lines, "heartbeat": t_heartbeat, "numbering": t_numbering,
    "wrap32": t_wrap32, "session": t_session, "session_review": t_session_review,
    "bad_frames": t_bad_frames, "backpressure": t_backpressure, "arb_modes": t_arb_modes,
    "ring_full": t_ring_full, "dma": t_dma, "axi_error": t_axi_error, "reset": t_reset,
    "quiesce": t_quiesce, "latency": t_latency, "line_rate": t_line_rate, "burst": t_burst,
    "ring_session_full": t_ring_session_full, "quiesce_ring_stall": t_quiesce_ring_stall,
    "table_reserved": t_table_reserved, "gap_split_wait": t_gap_split_wait,
    "gap_grow_wait": t_gap_grow_wait,
    "init_discard": t_init_discard, "csr": t_csr, "random": t_random, "many": t_many,
    "lookup_live": t_lookup_live, "overflow": t_overflow, "latency_deep": t_latency_deep,
    "lookup_rate": t_lookup_rate, "quiesce_rate": t_quiesce_rate,
    "counters_live": t_counters_live, "dual_backpressure": t_dual_backpressure,
    "class_share": t_class_share, "all_channels": t_all_channels,
    "reset_commands": t_reset_commands, "ring_hold_stream": t_ring_hold_stream,
    "gap_line_rate": t_gap_line_rate, "gap_last_pop": t_gap_last_pop,
    "gap_backlog_fill": t_gap_backlog_fill, "gap_class_block": t_gap_class_block,
    "gap_return_direct": t_gap_return_direct, "gap_quota_reply": t_gap_quota_reply,
    "gap_pool_empty": t_gap_pool_empty, "gap_anchor_reuse": t_gap_anchor_reuse,
    "gap_marker_pop": t_gap_marker_pop, "gap_wide_behind": t_gap_wide_behind,
    "gap_hb_quota": t_gap_hb_quota, "gap_ab_consecutive": t_gap_ab_consecutive,
    "gap_wrap32": t_gap_wrap32, "gap_session": t_gap_session, "gap_quiesce": t_gap_quiesce,
    "gap_recovery_modes": t_gap_recovery_modes, "gap_lossy": t_gap_lossy,
    "gap_lossy_fixed": t_gap_lossy_fixed, "gap_held_overlap": t_gap_held_overlap,
    "gap_reply_late": t_gap_reply_late, "gap_backoff": t_gap_backoff,
    "gap_bound_first": t_gap_bound_first, "gap_token_bucket": t_gap_token_bucket,
    "gap_split": t_gap_split, "gap_shared_session": t_gap_shared_session,
    "gap_sustained": t_gap_sustained, "gap_snapshot_bounds": t_gap_snapshot_bounds,
    "gap_snapshot_end": t_gap_snapshot_end, "gap_quiesce_recovery": t_gap_quiesce_recovery,
    "gap_session_recovery": t_gap_session_recovery,
    "gap_wrap32_recovered": t_gap_wrap32_recovered, "reset_state_gaps": t_reset_state_gaps,
    "cx_forward": t_cx_forward, "cx_anchor_pool": t_cx_anchor_pool,
    "cx_new_marker": t_cx_new_marker, "cx_lost_behind_gap": t_cx_lost_behind_gap,
    "cx_snapshot_recheck": t_cx_snapshot_recheck, "cx_expiry_tag": t_cx_expiry_tag,
    "gap_snapshot_held": t_gap_snapshot_held, "gap_snapshot_straddle": t_gap_snapshot_straddle,
    "pmu_resume": t_pmu_resume, "pmu_heartbeats": t_pmu_heartbeats,
    "pmu_gap_sleep": t_pmu_gap_sleep, "pmu_bank_sleep": t_pmu_bank_sleep,
    "pmu_test_mode": t_pmu_test_mode, "pmu_random": t_pmu_random,
    "pmu_wake_sweep": t_pmu_wake_sweep,
    "gap_swap_rate": t_gap_swap_rate, "gap_fill_pair": t_gap_fill_pair,
    "gap_ab_adjacent": t_gap_ab_adjacent, "gap_reply_wait": t_gap_reply_wait,
    "gap_after_reset": t_gap_after_reset, "gap_pairwise": t_gap_pairwise,
    "gap_pool_deadline": t_gap_pool_deadline, "gap_pool_cascade": t_gap_pool_cascade,
    "gap_class_change": t_gap_class_change, "gap_direct_leave": t_gap_direct_leave,
    "gap_split_packet": t_gap_split_packet, "gap_control_empty": t_gap_control_empty,
    "gap_control_reveal": t_gap_control_reveal,
    "gap_record_reuse": t_gap_record_reuse, "gap_split_expiry": t_gap_split_expiry,
    "gap_fifth_range": t_gap_fifth_range,
    "pmu_idle_csr": t_pmu_idle_csr,
    "pmu_idle_gap": t_pmu_idle_gap, "pmu_idle_tokens": t_pmu_idle_tokens,
    "pmu_idle_ring": t_pmu_idle_ring,
    "seq_burst": t_seq_burst, "seq_boundary": t_seq_boundary,
    "seq_counters": t_seq_counters,
    "latency_recovery": t_latency_recovery, "gap_watermark": t_gap_watermark,
    "gap_watermark_behind": t_gap_watermark_behind,
    "reset_state_busy": t_reset_state_busy,
    "reset_state_first_seq": t_reset_state_first_seq, "session_first_seq": t_session_first_seq,
    "gap_expiry_sweep": t_gap_expiry_sweep,
    "fill_above_h": t_fill_above_h, "fill_two_gaps": t_fill_two_gaps, "fill_edges": t_fill_edges,
    "session_slots": t_session_slots, "session_four_gaps": t_session_four_gaps,
    "line_rate_swaps": t_line_rate_swaps,
    "lost_merge_discard": t_lost_merge_discard, "snapshot_held_lost": t_snapshot_held_lost,
    "snapshot_trim_lost": t_snapshot_trim_lost, "snapshot_trim_edges": t_snapshot_trim_edges,
    "snapshot_trim_two": t_snapshot_trim_two, "ring_owed_snapshot": t_ring_owed_snapshot,
    "gap_split_raise": t_gap_split_raise, "gap_split_raise_reuse": t_gap_split_raise_reuse,
    "gap_random": t_gap_random, "snapshot_random": t_snapshot_random,
    "ring_snapshot_owed": t_ring_snapshot_owed,
    "run_marked_segment": t_run_marked_segment, "recovered_discard": t_recovered_discard,
    "refused_run_above": t_refused_run_above, "refused_run_edges": t_refused_run_edges,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    # a case that fails leaves no folder behind and the others are still written
    failed = []
    for spec in args.tests:
        name, _, seed = spec.partition(":")
        base = name.rstrip("0123456789").rstrip("_") if name not in TESTS else name
        if base not in TESTS:
            print("unknown test %s" % name, file=sys.stderr)
            failed.append(name)
            continue
        case = Case(name, int(seed or args.seed), args.out)
        try:
            TESTS[base](case)
            case.write()
        except Exception:
            print("case %s failed" % name, file=sys.stderr)
            traceback.print_exc()
            shutil.rmtree(case.dir, ignore_errors=True)
            failed.append(name)
    if failed:
        sys.exit("no case written for %s" % " ".join(failed))


if __name__ == "__main__":
    main()
