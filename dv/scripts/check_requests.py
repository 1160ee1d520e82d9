#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

FIELDS = ["frame.number", "frame.len", "frame.protocols", "ip.checksum.status",
          "udp.checksum.status", "ip.len", "ip.hdr_len", "udp.length", "_ws.malformed",
          "_ws.expert.severity"]
STATUS_GOOD = "1"
SEVERITY_ERROR = 8388608


def check(path, tshark="tshark", expect_frames=None):
    """Return the list of faults found in the request pcap at path, empty when it passes."""
    if shutil.which(tshark) is None:
        return ["%s not found on PATH" % tshark]
    path = Path(path)
    if not path.is_file():
        return ["%s does not exist" % path]
    if path.stat().st_size == 0:
        return ["%s is empty" % path]

    command = [tshark, "-r", str(path), "-n", "-o", "ip.check_checksum:TRUE",
               "-o", "udp.check_checksum:TRUE", "-T", "fields", "-E", "separator=/t",
               "-E", "occurrence=a", "-E", "aggregator=|"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        return ["tshark exit %d: %s" % (result.returncode, result.stderr.strip()[-300:])]

    faults = []
    rows = [line.split("\t") for line in result.stdout.splitlines() if line.strip()]
    if not rows:
        faults.append("%s holds no frame" % path)
    for row in rows:
        if len(row) != len(FIELDS):
            faults.append("unparsed tshark line: %r" % "\t".join(row))
            continue
        value = dict(zip(FIELDS, row))
        where = "frame %s" % value["frame.number"]
        protocols = value["frame.protocols"].split(":")
        if "ip" not in protocols or "udp" not in protocols:
            faults.append("%s decodes as %s, not IPv4 and UDP" % (where, value["frame.protocols"]))
            continue
        if value["_ws.malformed"]:
            faults.append("%s is malformed" % where)
        severities = [int(s) for s in value["_ws.expert.severity"].split("|") if s]
        if any(s >= SEVERITY_ERROR for s in severities):
            faults.append("%s carries a tshark expert error" % where)
        # a frame with a second IPv4 or UDP header is not a request frame
        if "|" in value["ip.len"] or "|" in value["udp.length"]:
            faults.append("%s has more than one IPv4 or UDP header" % where)
            continue
        if value["ip.checksum.status"] != STATUS_GOOD:
            faults.append("%s IPv4 header checksum status %s"
                          % (where, value["ip.checksum.status"]))
        # status 3 is a zero UDP checksum, which the block must fill in
        if value["udp.checksum.status"] != STATUS_GOOD:
            faults.append("%s UDP checksum status %s" % (where, value["udp.checksum.status"]))
        ip_len, header_len, udp_len = (int(value[f])
                                       for f in ("ip.len", "ip.hdr_len", "udp.length"))
        if udp_len != ip_len - header_len:
            faults.append("%s UDP length %d with IPv4 total length %d" % (where, udp_len, ip_len))
        if ip_len + 14 > int(value["frame.len"]):
            faults.append("%s IPv4 total length %d beyond the frame" % (where, ip_len))
    if expect_frames is not None and len(rows) != expect_frames:
        faults.append("%d frames, expected %d" % (len(rows), expect_frames))
    return faults


def self_test(tshark):
    from scapy.layers.inet import IP, TCP, UDP
    from scapy.layers.l2 import Dot1Q, Ether
    from scapy.packet import Raw
    from scapy.utils import RawPcapWriter

    def request(start, count, **ip_opts):
        body = b"RQ" + start.to_bytes(8, "big") + count.to_bytes(2, "big") + bytes(10)
        return (Ether(src="02:00:00:00:10:07", dst="02:00:00:00:20:00")
                / IP(src="10.100.0.1", dst="10.200.0.1", **ip_opts)
                / UDP(sport=40000 + start % 512, dport=31000) / Raw(body))

    def edit(frame, offset, data):
        raw = bytearray(bytes(frame))
        raw[offset:offset + len(data)] = data
        return bytes(raw)

    good = [bytes(request(100 + 16 * k, 16)) for k in range(6)]
    good.append(bytes(Ether(src="02:00:00:00:10:07") / Dot1Q(vlan=12)
                      / IP(src="10.100.0.1", dst="10.200.0.1") / UDP(sport=40001, dport=31000)
                      / Raw(b"RQ" + bytes(20))))
    base = good[0]
    cases = {
        "good": (good, True),
        "ip_checksum": ([base, edit(base, 24, b"\x12\x34")], False),
        "udp_checksum": ([edit(base, 40, bytes([base[40] ^ 0x01, base[41]]))], False),
        "udp_zero": ([edit(base, 40, b"\0\0")], False),
        "udp_length": ([edit(base, 38, b"\x00\x20")], False),
        "truncated": ([base[:30]], False),
        "tcp": ([bytes(Ether() / IP(src="10.100.0.1", dst="10.200.0.1") / TCP())], False),
        "not_ip": ([bytes(Ether(type=0x0806) / Raw(bytes(46)))], False),
        "empty": ([], False),
    }
    folder = Path(tempfile.mkdtemp(prefix="check_requests."))
    failures = 0
    try:
        for name, (frames, should_pass) in cases.items():
            path = folder / (name + ".pcap")
            writer = RawPcapWriter(str(path), linktype=1, sync=True)
            writer.write_header(None)
            for raw in frames:
                writer.write_packet(raw)
            writer.close()
            faults = check(path, tshark)
            if bool(faults) == should_pass:
                failures += 1
                print("self-test %s: expected %s, got %s" % (
                    name, "pass" if should_pass else "a fault", faults or "pass"))
        for name, path, env_path in (("missing_file", folder / "none.pcap", None),
                                     ("zero_bytes", folder / "zero.pcap", None),
                                     ("no_tshark", folder / "good.pcap", str(folder))):
            if name == "zero_bytes":
                path.write_bytes(b"")
            saved = os.environ.get("PATH", "")
            if env_path is not None:
                os.environ["PATH"] = env_path
            try:
                faults = check(path, tshark)
            finally:
                os.environ["PATH"] = saved
            if not faults:
                failures += 1
                print("self-test %s: expected a fault, got pass" % name)
        if check(folder / "good.pcap", tshark, expect_frames=len(good) + 1) == []:
            failures += 1
            print("self-test frame count: a wrong count passed")
    finally:
        shutil.rmtree(folder)
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pcap", nargs="?")
    parser.add_argument("--frames", type=int, help="number of frames the file must hold")
    parser.add_argument("--tshark", default="tshark")
    parser.add_argument("--self-test", action="store_true")
    args = parser.parse_args()
    if args.self_test:
        if shutil.which(args.tshark) is None:
            sys.exit("FAIL self-test: %s not found on PATH" % args.tshark)
        failures = self_test(args.tshark)
        print("%s self-test" % ("PASS" if failures == 0 else "FAIL"))
        sys.exit(1 if failures else 0)
    if not args.pcap:
        parser.error("a pcap file or --self-test is required")
    faults = check(args.pcap, args.tshark, args.frames)
    for fault in faults:
        print("error: %s" % fault)
    print("%s %s" % ("FAIL" if faults else "PASS", args.pcap))
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
