#!/usr/bin/python3
"""Checks one al_sim run against its case with scapy's own ESP code and tshark."""

import argparse
import os
import struct
import subprocess
import sys
from collections import Counter

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from scapy.all import IP, ESP, RawPcapReader, defragment  # noqa: E402
from scapy.layers.ipsec import IPSecIntegrityError  # noqa: E402

from sim_common import read_sa_file, scapy_sa  # noqa: E402

STATS = [
    "OUT_RX_PKTS", "OUT_RX_BYTES", "OUT_TX_PKTS", "OUT_TX_BYTES", "OUT_TX_FRAMES",
    "OUT_DROP_BYTES", "OUT_MALFORMED", "OUT_OVERSIZE", "OUT_SA_INVALID", "OUT_SA_EXPIRED",
    "OUT_DF", "OUT_LENGTH", "OUT_OPTIONS_POST", "RESERVED_13", "RESERVED_14", "RESERVED_15",
    "IN_RX_PKTS", "IN_RX_BYTES", "IN_TX_PKTS", "IN_TX_BYTES", "RAS_DROP_BYTES", "DEC_DROP_BYTES",
    "RAS_MALFORMED", "RAS_NOT_ESP", "RAS_FRAG_OFF", "RAS_DUPLICATE", "RAS_OVERLAP",
    "RAS_TOO_MANY", "RAS_TOO_LARGE", "RAS_END", "RAS_EVICTED", "RAS_TIMEOUT", "RAS_NO_ROOM",
    "RAS_POISONED", "DEC_SHORT", "DEC_LENGTH", "DEC_NO_SA", "DEC_REPLAY", "DEC_ICV", "DEC_PAD",
    "DEC_NEXT_HEADER", "DEC_DUMMY", "DEC_INNER", "DEC_STALE", "DEC_REPLAY_COMMIT", "EXC_REPORTS",
    "EXC_LOST", "RAS_REASSEMBLED"]
REPORTED = {"OUT_DF", "OUT_SA_EXPIRED", "RAS_NOT_ESP", "DEC_NO_SA"}
# Drops after the SA fetch still use up their numbers, a DF drop only one
USES_NUMBERS = {"OUT_DF", "OUT_LENGTH"}
RAS_DROPS = set(STATS[22:34])
SNAPSHOT = 64
ESP_OVERHEAD = 34
OUTER_HEADER = 20
PREFRAG_OVERHEAD = 76
TSHARK_FIELDS = ["frame.number", "frame.cap_len", "ip.version", "ip.hdr_len", "ip.len",
                 "ip.proto", "ip.checksum.status", "ip.flags.df", "ip.flags.mf",
                 "ip.frag_offset", "ip.id", "ip.src", "ip.dst", "ip.ttl"]
CHECKSUM_GOOD = "1"


class Checker:
    def __init__(self, case, run):
        self.case = case
        self.run = run
        self.errors = []
        self.notes = []
        self.sa = read_sa_file(os.path.join(case, "sa.txt"))
        self.expect = read_expect(os.path.join(case, "expect.txt"))
        self.counters = read_counters(os.path.join(run, "counters.txt"))
        self.reports = read_reports(os.path.join(run, "exceptions.txt"))
        self.black_out = read_pcap(os.path.join(run, "black_out.pcap"))
        self.red_out = read_pcap(os.path.join(run, "red_out.pcap"))
        self.red_out_sa = [int(w[6]) for w in read_words(os.path.join(run, "frames.txt"))
                           if w[0] == "red"]
        self.expected_counters = Counter()
        self.expected_reports = []
        self.decrypted = 0
        self.flexible = []

    def error(self, text):
        self.errors.append(text)

    def drops(self, port):
        """Packet number to the counters that may count its drop."""
        return {int(w[2]): w[3].split("|") for w in self.expect if w[:2] == ["drop", port]}

    # Outbound

    def pieces(self, packet, sa):
        """Inner packets that become ESP packets, and whether the outer is fragmented."""
        ihl = (packet[0] & 15) * 4
        length = len(packet)
        outer = OUTER_HEADER + length + pad_length(length) + ESP_OVERHEAD
        if outer <= sa.mtu:
            return [packet], False
        if not sa.prefrag or ihl != 20:
            return [packet], True
        size = (sa.mtu - PREFRAG_OVERHEAD) & ~7
        flags = struct.unpack("!H", packet[6:8])[0]
        base = flags & 0x1FFF
        more = flags & 0x2000
        data = packet[20:]
        result = []
        for at in range(0, len(data), size):
            chunk = data[at:at + size]
            last = at + size >= len(data)
            header = bytearray(packet[:20])
            header[2:4] = struct.pack("!H", 20 + len(chunk))
            field = (flags & 0x4000) | (more if last else 0x2000) | ((base + at // 8) & 0x1FFF)
            header[6:8] = struct.pack("!H", field)
            header[10:12] = b"\x00\x00"
            header[10:12] = struct.pack("!H", ip_checksum(bytes(header)))
            result.append(bytes(header) + chunk)
        return result, False

    def check_outbound(self, red_path):
        red = read_pcap(red_path, strip_link=True)
        drops = self.drops("red")
        sequence = {}
        ident = {}
        expected = []  # (red number, piece, sa, fragmented)
        delivered_bytes = 0
        dropped_bytes = 0
        for number, stream in enumerate(red, 1):
            total = struct.unpack("!H", stream[2:4])[0]
            packet = stream[:total]
            index = self.sa.route(".".join(str(b) for b in packet[16:20]))
            sa = self.sa.outbound(index)
            if sa is None:
                self.error("red packet %d goes to SA %s, which the SA file lacks" % (number, index))
                return
            sequence.setdefault(index, sa.seq)
            ident.setdefault(index, 0)
            pieces, fragmented = self.pieces(packet, sa)
            if number in drops:
                reason = drops[number][0]
                self.expected_counters[reason] += 1
                dropped_bytes += len(stream)
                if reason in USES_NUMBERS:
                    used = 1 if reason == "OUT_DF" else len(pieces)
                    sequence[index] += used
                    ident[index] += used
                if reason in REPORTED:
                    self.expected_reports.append(
                        (STATS.index(reason), "out", index, total, sa.spi, 0,
                         packet[:SNAPSHOT].hex()))
                continue
            delivered_bytes += len(stream)
            for piece in pieces:
                expected.append((number, piece, sa, fragmented, sequence[index],
                                 ident[index] & 0xFFFF))
                sequence[index] += 1
                ident[index] += 1

        self.expected_counters["OUT_RX_PKTS"] += len(red)
        self.expected_counters["OUT_RX_BYTES"] += sum(len(s) for s in red)
        self.expected_counters["OUT_TX_PKTS"] += len(red) - len(drops)
        self.expected_counters["OUT_TX_BYTES"] += delivered_bytes
        self.expected_counters["OUT_DROP_BYTES"] += dropped_bytes
        self.expected_counters["OUT_TX_FRAMES"] += len(self.black_out)

        # Outer fragments back together with scapy
        frames = [IP(f) for f in self.black_out]
        for f in frames:
            if f.proto != 50:
                self.error("black frame with protocol %d" % f.proto)
        whole = list(defragment(frames))
        for w in whole:
            if w.flags.MF or w.frag:
                self.error("black fragment of Identification %d never completed" % w.id)
        whole = [w for w in whole if not w.flags.MF and not w.frag]
        if len(whole) != len(expected):
            self.error("%d ESP packets on black out after defragmentation, %d expected"
                       % (len(whole), len(expected)))
        frame_at = 0
        inner_of = {}
        for outer, (number, piece, sa, fragmented, seq, ident_value) in zip(whole, expected):
            where = "ESP packet of red packet %d, sequence 0x%x" % (number, seq)
            raw = bytes(outer)
            count = 1
            if fragmented:
                size = (sa.mtu - OUTER_HEADER) & ~7
                count = -(-(len(raw) - OUTER_HEADER) // size)
            group = frames[frame_at:frame_at + count]
            frame_at += count
            self.check_outer_frames(where, group, sa, piece, fragmented, ident_value)
            esp = outer[ESP]
            iv = bytes(esp.data[:8])
            if esp.spi != sa.spi or esp.seq != seq & 0xFFFFFFFF or iv != seq.to_bytes(8, "big"):
                self.error("%s: SPI 0x%x, sequence 0x%x, IV %s"
                           % (where, esp.spi, esp.seq, iv.hex()))
                continue
            scapy = scapy_sa(sa)
            scapy.esn = seq >> 32
            try:
                inner = bytes(scapy.decrypt(IP(raw), esn=seq >> 32))
            except IPSecIntegrityError:
                self.error("%s: scapy finds the ICV wrong" % where)
                continue
            if inner != piece:
                self.error("%s: decrypts to %d bytes differing from red input at byte %d"
                           % (where, len(inner), first_difference(inner, piece)))
                continue
            # scapy's own encryption of the same inner packet gives the same ESP bytes
            scapy.seq_num = seq & 0xFFFFFFFF
            ours = bytes(scapy.encrypt(IP(piece), seq_num=seq & 0xFFFFFFFF, iv=iv, esn=seq >> 32))
            if ours[OUTER_HEADER:] != raw[OUTER_HEADER:]:
                self.error("%s: ESP bytes differ from scapy's encryption at byte %d"
                           % (where, first_difference(ours[OUTER_HEADER:], raw[OUTER_HEADER:])))
            inner_of.setdefault(number, []).append(inner)
            self.decrypted += 1

        # Inner pieces of a pre-fragmented packet back together with scapy
        for number, inners in inner_of.items():
            if len(inners) < 2:
                continue
            original = red[number - 1][:struct.unpack("!H", red[number - 1][2:4])[0]]
            if struct.unpack("!H", original[6:8])[0] & 0x3FFF:
                continue
            joined = [bytes(p) for p in defragment([IP(i) for i in inners])]
            if joined != [original]:
                self.error("red packet %d: scapy's defragmentation of its %d pieces differs"
                           % (number, len(inners)))
        if frame_at != len(frames) and len(whole) == len(expected):
            self.error("%d black frames, %d accounted for" % (len(frames), frame_at))

    def check_outer_frames(self, where, group, sa, piece, fragmented, ident_value):
        inner_df = bool(piece[6] & 0x40)
        df = {"copy": inner_df, "set": True, "clear": False}[sa.df]
        for number, f in enumerate(group):
            problems = []
            if f.src != sa.tunnel_source or f.dst != sa.tunnel_destination:
                problems.append("addresses %s to %s" % (f.src, f.dst))
            if f.ttl != sa.ttl:
                problems.append("TTL %d" % f.ttl)
            if f.tos != piece[1]:
                problems.append("TOS 0x%02x" % f.tos)
            if f.id != ident_value:
                problems.append("Identification %d, %d expected" % (f.id, ident_value))
            if f.ihl != 5:
                problems.append("IHL %d" % f.ihl)
            if len(bytes(f)) > sa.mtu:
                problems.append("%d bytes over the MTU" % len(bytes(f)))
            if fragmented and f.flags.DF:
                problems.append("DF set on a fragment")
            size = OUTER_HEADER + ((sa.mtu - OUTER_HEADER) & ~7)
            if fragmented and number < len(group) - 1 and len(bytes(f)) != size:
                problems.append("fragment of %d bytes, %d expected" % (len(bytes(f)), size))
            if fragmented and bool(f.flags.MF) != (number < len(group) - 1):
                problems.append("MF %d" % bool(f.flags.MF))
            if not fragmented and bool(f.flags.DF) != df:
                problems.append("DF %d with policy %s" % (bool(f.flags.DF), sa.df))
            if problems:
                self.error("%s, frame %d: %s" % (where, number + 1, ", ".join(problems)))

    # Inbound

    def check_inbound(self, black_path):
        black = read_pcap(black_path, strip_link=True)
        expected = read_pcap(os.path.join(self.case, "expect_red.pcap"))
        rules = {int(w[1]): (int(w[3]), w[4]) for w in self.expect if w[0] == "red"}
        drops = self.drops("black")
        dropped_bytes = {"ras": 0, "dec": 0}
        flexible = []
        for number, reasons in drops.items():
            packet = black[number - 1]
            if len(reasons) == 1:
                self.expected_counters[reasons[0]] += 1
            else:
                flexible.append(reasons)
            dropped_bytes["ras" if reasons[0] in RAS_DROPS else "dec"] += len(packet)
            if reasons[0] in REPORTED:
                ihl = (packet[0] & 15) * 4
                spi, seq = struct.unpack("!II", packet[ihl:ihl + 8])
                total = struct.unpack("!H", packet[2:4])[0]
                if reasons[0] == "RAS_NOT_ESP":
                    spi = seq = 0
                self.expected_reports.append(
                    (STATS.index(reasons[0]), "in", 0, total, spi, seq,
                     packet[:min(SNAPSHOT, total)].hex()))
        self.flexible += flexible
        self.expected_counters["IN_RX_PKTS"] += len(black)
        self.expected_counters["IN_RX_BYTES"] += sum(len(b) for b in black)
        self.expected_counters["IN_TX_PKTS"] += len(expected)
        self.expected_counters["RAS_DROP_BYTES"] += dropped_bytes["ras"]
        self.expected_counters["DEC_DROP_BYTES"] += dropped_bytes["dec"]
        self.expected_counters["IN_TX_BYTES"] += (sum(len(b) for b in black) - dropped_bytes["ras"]
                                                  - dropped_bytes["dec"])

        # Every packet that scapy encrypted comes out once with its SA index
        want = Counter((p, rules[n][0]) for n, p in enumerate(expected, 1))
        seen = Counter(zip(self.red_out, self.red_out_sa))
        for (packet, index), count in (want - seen).items():
            self.error("inner packet of %d bytes on SA %d missing from red out (%d times)"
                       % (len(packet), index, count))
        for (packet, index), count in (seen - want).items():
            self.error("unexpected red packet of %d bytes with SA %d (%d times)"
                       % (len(packet), index, count))
        whole = [p for n, p in enumerate(expected, 1) if rules[n][1] == "whole"]
        order = [p for p in self.red_out if p in whole]
        if order != whole and not self.errors:
            self.error("whole packets left red out out of their black order")

    # Both

    def check_counters(self):
        for reasons in self.flexible:
            got = [r for r in reasons if self.counters.get(r, 0) > self.expected_counters[r]]
            if got:
                self.expected_counters[got[0]] += 1
            else:
                self.expected_counters[reasons[0]] += 1
        self.expected_counters["EXC_REPORTS"] += len(self.expected_reports)
        for w in self.expect:
            if w[0] == "counter":
                self.expected_counters[w[1]] = int(w[2])
        for name in STATS:
            want = self.expected_counters[name]
            got = self.counters.get(name)
            if got != want:
                self.error("counter %s is %s, %d expected" % (name, got, want))
        c = self.counters
        if c.get("OUT_RX_BYTES") != c.get("OUT_TX_BYTES", 0) + c.get("OUT_DROP_BYTES", 0):
            self.error("outbound bytes do not balance")
        if c.get("IN_RX_BYTES") != (c.get("IN_TX_BYTES", 0) + c.get("RAS_DROP_BYTES", 0)
                                    + c.get("DEC_DROP_BYTES", 0)):
            self.error("inbound bytes do not balance")

    def check_reports(self):
        seen = Counter(self.reports)
        want = Counter(self.expected_reports)
        for report, count in (want - seen).items():
            self.error("missing exception report %s on SA %d for a packet of length %d"
                       % (STATS[report[0]], report[2], report[3]))
        for report, count in (seen - want).items():
            self.error("unexpected exception report %s" % (report[:6],))

    def check_tshark(self):
        path = os.path.join(self.run, "black_out.pcap")
        command = ["tshark", "-n", "-r", path, "-o", "ip.check_checksum:TRUE",
                   "-o", "ip.defragment:FALSE", "-T", "fields", "-E", "separator=,"]
        for name in TSHARK_FIELDS:
            command += ["-e", name]
        try:
            result = subprocess.run(command, capture_output=True, text=True, timeout=60)
        except FileNotFoundError:
            self.error("tshark is not installed")
            return
        if result.returncode != 0:
            self.error("tshark failed: %s" % result.stderr.strip()[-200:])
            return
        lines = result.stdout.splitlines()
        if len(lines) != len(self.black_out):
            self.error("tshark printed %d lines for %d black frames"
                       % (len(lines), len(self.black_out)))
        groups = {}
        previous_key = None
        closed = set()
        for line in lines:
            f = dict(zip(TSHARK_FIELDS, line.split(",")))
            if len(line.split(",")) != len(TSHARK_FIELDS) or any(v == "" for v in f.values()):
                self.error("tshark line not parsed: %r" % line)
                continue
            problems = []
            if f["ip.version"] != "4" or f["ip.hdr_len"] != "20":
                problems.append("version %s header %s" % (f["ip.version"], f["ip.hdr_len"]))
            if f["ip.proto"] != "50":
                problems.append("protocol %s" % f["ip.proto"])
            if f["ip.checksum.status"] != CHECKSUM_GOOD:
                problems.append("checksum status %s" % f["ip.checksum.status"])
            if f["ip.len"] != f["frame.cap_len"]:
                problems.append("total length %s in %s bytes" % (f["ip.len"], f["frame.cap_len"]))
            mf = f["ip.flags.mf"] == "True"
            offset = int(f["ip.frag_offset"]) * 8
            payload = int(f["ip.len"]) - 20
            key = (f["ip.src"], f["ip.dst"], f["ip.id"])
            if mf or offset:
                if key != previous_key and key in closed:
                    problems.append("fragment of a finished datagram")
                group = groups.setdefault(key, 0)
                if offset != group:
                    problems.append("offset %d where %d follows" % (offset, group))
                if mf and payload % 8:
                    problems.append("MF fragment of %d payload bytes" % payload)
                if f["ip.flags.df"] == "True":
                    problems.append("DF and fragment fields together")
                groups[key] = offset + payload
                if not mf:
                    closed.add(key)
                    del groups[key]
            previous_key = key
            if problems:
                self.error("tshark frame %s: %s" % (f["frame.number"], ", ".join(problems)))
        for key in groups:
            self.error("tshark: datagram %s has no last fragment" % (key,))


def pad_length(length):
    return (2 - length) % 4


def ip_checksum(header):
    total = sum(struct.unpack("!%dH" % (len(header) // 2), header))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def first_difference(a, b):
    for i, (x, y) in enumerate(zip(a, b)):
        if x != y:
            return i
    return min(len(a), len(b))


def read_words(path):
    with open(path) as f:
        return [line.split("#", 1)[0].split() for line in f if line.split("#", 1)[0].strip()]


def read_expect(path):
    return read_words(path) if os.path.exists(path) else []


def read_counters(path):
    return {w[1]: int(w[2]) for w in read_words(path)}


def read_reports(path):
    reports = []
    for w in read_words(path):
        if w[0] != "cycle":
            reports.append(("malformed", " ".join(w)))
            continue
        item = dict(zip(w[::2], w[1::2]))
        reports.append((int(item["reason"]), item["dir"], int(item["sa"]), int(item["length"]),
                        int(item["spi"], 16), int(item["seq"]), item["snapshot"].strip("-")))
    return reports


def read_pcap(path, strip_link=False):
    packets = []
    reader = RawPcapReader(path)
    link = reader.linktype
    for data, _ in reader:
        if strip_link and link == 1:
            start = 14
            kind = struct.unpack("!H", data[12:14])[0]
            while kind in (0x8100, 0x88A8):
                kind = struct.unpack("!H", data[start + 2:start + 4])[0]
                start += 4
            if kind != 0x0800:
                continue
            data = data[start:]
        packets.append(bytes(data))
    reader.close()
    return packets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--run", required=True)
    args = parser.parse_args()
    checker = Checker(args.case, args.run)
    red = os.path.join(args.case, "red.pcap")
    black = os.path.join(args.case, "black.pcap")
    if os.path.exists(red):
        checker.check_outbound(red)
    if os.path.exists(black):
        checker.check_inbound(black)
    checker.check_counters()
    checker.check_reports()
    checker.check_tshark()
    for text in checker.errors[:20]:
        print("  " + text)
    if checker.errors:
        print("  %d problems" % len(checker.errors))
        return 1
    print("  %d black frames (%d ESP packets decrypted), %d red packets, %d reports"
          % (len(checker.black_out), checker.decrypted, len(checker.red_out), len(checker.reports)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
