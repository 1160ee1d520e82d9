#!/usr/bin/env python3
import argparse
import random
import struct
import sys
from pathlib import Path

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import RawPcapWriter

CLOCK_MHZ = 384
MIN_FRAME = 60
LINE_A, LINE_B, LINE_RETRANS, LINE_SNAPSHOT = 0, 1, 2, 3
ARB_FIRST, ARB_A_PRIMARY, ARB_SINGLE = 0, 1, 2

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
                  line_wait=0, staleness=0, gap_bound=0, max_gap=0xFFFFFFFF, first_seq=1):
    return [
        enable | arb << 1 | recovery << 3 | halt << 5 | join << 6 | klass << 8 | stream << 10
        | to_ring << 11 | ring << 12 | session << 16,
        live | reply << 8 | snapshot << 16,
        quota, line_wait, staleness, gap_bound, max_gap & 0xFFFFFFFF, first_seq & 0xFFFFFFFF,
    ]


def message_body(channel, seq, rng_range):
    rng = random.Random(channel * 1000003 + seq)
    low, high = rng_range
    return bytes(rng.randrange(256) for _ in range(rng.randint(low, high)))


class Format:
    def __init__(self, name):
        self.name = name
        self.f = FORMATS[name]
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
        if n == "pm64le":
            return struct.pack("<H", len(body) + 2) + body
        if n == "pp64le" and body and (body[0] & 0xF0) == 0xE0:
            body = bytes([body[0] ^ 0x80]) + body[1:]
        return body

    def payload(self, seq, messages, session=b"", heartbeat=False, count=None):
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
        raise ValueError(n)


def endpoint(channel, line, port):
    src = "10.%d.%d.1" % (line, port)
    dst = "233.%d.%d.%d" % (channel >> 8, channel & 0xFF, 1 + line)
    return src, dst, 20000 + channel


def ip_value(text):
    a, b, c, d = (int(x) for x in text.split("."))
    return a << 24 | b << 16 | c << 8 | d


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

    def line(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def param(self, name, value):
        self.line("param", name, value)

    def event(self, cycle, *args):
        self.line("event", cycle, *args)

    def descriptor(self, index, fmt, **overrides):
        fields = dict(FORMATS[fmt])
        fields.update(overrides)
        self.line("desc", index, *("%08x" % w for w in descriptor_words(fields)))

    def channel(self, index, fmt, desc, **kw):
        self.formats[index] = Format(fmt)
        kw.setdefault("live", desc)
        kw.setdefault("reply", desc)
        self.line("chan", index, *("%08x" % w for w in channel_words(**kw)))

    def key(self, channel, line, port):
        src, dst, dport = endpoint(channel, line, port)
        self.line("key", "%08x" % ip_value(src), "%08x" % ip_value(dst), dport, port, channel, line)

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

    def fast_frame(self, channel, line, port, payload):
        # scapy builds each endpoint's header once, and lengths and checksums are patched here
        key = (channel, line, port)
        if key not in self.templates:
            self.templates[key] = bytes(self.udp_frame(channel, line, port, b"\0"))[:42]
            check = self.udp_frame(channel, line, port, b"check")
            assert self.fast_frame(channel, line, port, b"check") == bytes(check)
        head = bytearray(self.templates[key])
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
        fmt = self.formats[channel]
        sizes = sizes or self.sizes
        if heartbeat:
            messages = []
            count = 0
        elif fmt.per_message:
            messages = [fmt.message(channel, seq + i, sizes) for i in range(count)]
        else:
            messages = [fmt.message(channel, seq, sizes)]
        payload = fmt.payload(seq, messages, session=session, heartbeat=heartbeat)
        if frame_opts:
            frame = self.udp_frame(channel, line, port, payload, **frame_opts)
        else:
            frame = self.fast_frame(channel, line, port, payload)
        self.add_frame(port, cycle, frame)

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
        (self.dir / "scenario.txt").write_text("\n".join(self.lines) + "\n")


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
    case.channel(2, "mold", 0)
    case.channel(3, "pp32le", 1)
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
    case.channel(22, "pp32le", 1)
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
    case.channel(20, "mold", 0, reply=1, snapshot=2)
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
    case.channel(21, "pp32le", 3)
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
    case.channel(15, "mold", 0, first_seq=1)
    case.channel(16, "pm32be", 1, halt=1, first_seq=1)
    case.channel(17, "mold", 0, join=1, first_seq=1)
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
    ab_feed(case, 32, (0, None), 300, 100, 40, 0)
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


def t_random(case):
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
                     first_seq=rng.choice([1, 0xFFFFFF80]) if fmt.endswith("32le") or fmt.endswith("32be") else 1)
        if to_ring:
            case.ring(8 + i, 0x800000000 + (i << 20), 15, 0x7000200 + 0x40 * i)
        pa, pb = (2 * i) % 8, (2 * i + 1) % 8
        case.key(ch, LINE_A, pa)
        case.key(ch, LINE_B, pb)
        skew = rng.choice([48, 240, 336, -48])
        first = 0xFFFFFF80 if (fmt.endswith("32le") or fmt.endswith("32be")) else 1
        ab_feed(case, ch, (pa, pb), 200, 100 + 13 * i, 96, skew, loss=(0.04, 0.04), reorder=0.03,
                duplicate=0.03, msgs=(1, 4), first=first,
                session=b"RND" if fmt in ("mold", "pm32be", "pp64le") else b"")
    case.param("tready_pct", 80)
    case.param("bubble_pct", 5)
    case.param("aw_ready_pct", 70)
    case.param("w_ready_pct", 80)
    case.param("b_latency", "1 60")


def t_lookup_live(case):
    case.descriptor(0, "pp32le")
    for i in range(5):
        case.channel(70 + i, "pp32le", 0, arb=ARB_SINGLE)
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
                     klass=rng.randrange(4))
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
        case.channel(56 + port, "pp32le", 0, arb=ARB_SINGLE)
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
        case.channel(56 + port, "pp32le", 1 if port == 3 else 0, arb=ARB_SINGLE, klass=port % 4)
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
        case.channel(ch, fmt, i % 2, klass=i)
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
                     join=int(rng.random() < 0.3))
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


TESTS = {
    "inorder": t_inorder, "ab_skew": t_ab_skew, "ab_consecutive": t_ab_consecutive,
    "dup_trim": t_dup_trim, "lines": t_lines, "heartbeat": t_heartbeat, "numbering": t_numbering,
    "wrap32": t_wrap32, "session": t_session, "session_review": t_session_review,
    "bad_frames": t_bad_frames, "backpressure": t_backpressure, "arb_modes": t_arb_modes,
    "ring_full": t_ring_full, "dma": t_dma, "axi_error": t_axi_error, "reset": t_reset,
    "quiesce": t_quiesce, "latency": t_latency, "line_rate": t_line_rate, "burst": t_burst,
    "init_discard": t_init_discard, "csr": t_csr, "random": t_random, "many": t_many,
    "lookup_live": t_lookup_live, "overflow": t_overflow, "latency_deep": t_latency_deep,
    "lookup_rate": t_lookup_rate, "quiesce_rate": t_quiesce_rate,
    "counters_live": t_counters_live, "dual_backpressure": t_dual_backpressure,
    "class_share": t_class_share, "all_channels": t_all_channels,
    "reset_commands": t_reset_commands, "ring_hold_stream": t_ring_hold_stream,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    for spec in args.tests:
        name, _, seed = spec.partition(":")
        base = name.rstrip("0123456789").rstrip("_") if name not in TESTS else name
        if base not in TESTS:
            sys.exit("unknown test %s" % name)
        case = Case(name, int(seed or args.seed), args.out)
        TESTS[base](case)
        case.write()


if __name__ == "__main__":
    main()
