#!/usr/bin/env python3
"""Receive front end test frames and expected fields."""

import random
import struct
import sys
import zlib

from scapy.layers.inet import IP, TCP, UDP, IPOption_NOP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

TPIDS = (0x8100, 0x88A8, 0x9100)
KEY_NONE, KEY_L2, KEY_IPV4, KEY_IPV6 = 0, 1, 2, 3
MODE_L2, MODE_IP = 0, 1
CRC_RESIDUE = 0xDEBB20E3
BYTE_TIME_10G = 0x00CCCD
BYTE_TIME_1G = 0x080000
PCP_CLASS = [7, 6, 5, 4, 3, 2, 1, 0]

rng = random.Random(20261220)


def fcs(frame):
    return struct.pack("<I", zlib.crc32(frame) & 0xFFFFFFFF)


def with_fcs(payload_frame, length):
    body = bytes(payload_frame)
    if len(body) < length - 4:
        body += bytes(rng.randrange(256) for _ in range(length - 4 - len(body)))
    return body + fcs(body)


def u16(data, offset):
    return (data[offset] << 8) | data[offset + 1]


# Expected fields follow the specification's byte rules; cross_check then
# compares them with scapy's own dissection of every complete frame
def expected_fields(rec, cfg):
    """Parse results from the recorded bytes."""
    length = len(rec)

    def have(offset, size):
        return offset + size <= length

    tags = 0
    tci = None
    if have(12, 2) and u16(rec, 12) in TPIDS:
        tags = 1
        tci = u16(rec, 14) if have(14, 2) else 0
        if have(16, 2) and u16(rec, 16) in TPIDS:
            tags = 2
    header = 14 + 4 * tags
    ethertype = u16(rec, header - 2) if have(header - 2, 2) else None
    head = rec[header] if have(header, 1) else None

    if tci is not None:
        pcp, vid = tci >> 13, tci & 0xFFF
    else:
        pcp, vid = cfg["default_pcp"], 0

    def field(offset, size):
        if not have(offset, size):
            return 0
        return int.from_bytes(rec[offset:offset + size], "big")

    has_ports = False
    transport = 0
    ipv4 = ethertype == 0x0800 and head is not None and head >> 4 == 4 and (head & 15) >= 5
    ipv6 = ethertype == 0x86DD and head is not None and head >> 4 == 6
    protocol = 0
    ports = 0
    ptp = False
    src = dst = 0
    if ipv4 or ipv6:
        if ipv4:
            protocol = field(header + 9, 1)
            frag = field(header + 6, 2)
            whole = (frag & 0x2000) == 0 and (frag & 0x1FFF) == 0
            transport = header + 4 * (head & 15)
            src, dst = field(header + 12, 4), field(header + 16, 4)
        else:
            protocol = field(header + 6, 1)
            whole = True
            transport = header + 40
            src, dst = field(header + 8, 16), field(header + 24, 16)
        has_ports = whole and protocol in (6, 17)
        if has_ports:
            ports = field(transport, 4)
            if protocol == 17 and have(transport, 4) and ports & 0xFFFF == 319 and have(transport + 8, 1):
                ptp = (rec[transport + 8] & 15) < 4
    if ethertype == 0x88F7 and head is not None:
        ptp = (head & 15) < 4

    if cfg["key_mode"] == MODE_L2:
        kind = KEY_L2
        dmac = field(0, 6)
        key = (dmac << 15) | (vid << 3) | pcp
    elif ipv4 or ipv6:
        kind = KEY_IPV4 if ipv4 else KEY_IPV6
        key = (src << 168) | (dst << 40) | (protocol << 32) | ports
    else:
        kind = KEY_NONE
        key = 0

    # Word of the realigned frame in which the parser has the outer tag, and
    # the one in which it has every field. Past the frame, both wait for the
    # end entry, which goes with the last word, or after it when the frame
    # starts in lane 0 and fills its last word.
    if ethertype is None:
        need = None
    elif ethertype == 0x88F7:
        need = header + 1
    elif ethertype in (0x0800, 0x86DD):
        if not (ipv4 or ipv6):
            need = header + 1
        elif has_ports:
            need = transport + (9 if protocol == 17 else 4)
        else:
            need = header + (20 if ipv4 else 40)
    else:
        need = header
    last_word = (length + 7) // 8 - 1
    end_entry = last_word + 0.5 if (length % 8 == 0 and cfg.get("lane", 1) == 0) else last_word
    class_bytes = 16 if tags else 14
    class_entry = 1 if length >= class_bytes else end_entry
    done_entry = (need + 7) // 8 - 1 if need is not None and need <= length else end_entry
    key_late = int(done_entry > class_entry)
    # Word whose last byte completes the fields, or -1 when the end does
    key_word = (need - 1) // 8 if need is not None and need <= length and (need - 1) // 8 * 8 + 7 < length else -1

    start = 12 + 4 * tags
    signature = zlib.crc32(rec[start:max(start, length - 4)]) & 0xFFFFFFFF
    crc_bad = ((~zlib.crc32(rec)) & 0xFFFFFFFF) != CRC_RESIDUE
    return dict(tags=tags, vid=vid, pcp=pcp, tclass=cfg["pcp_class"][pcp], ptp=int(ptp),
                kind=kind, key=key, signature=signature, sig_length=length - 4 * tags,
                crc=int(crc_bad), key_late=key_late, key_word=key_word, need=need)


def provisional_views(rec, exp, cfg, start_lane):
    """Provisional key items expected at 1 Gb/s with free start entries."""
    need = exp["need"]
    views = []
    last = None
    # The frame's bytes so far after each rx word that carries no /T/. The
    # token needs the second realigned word, and the final item goes with
    # the realigned word that completes the key.
    for so_far in range(8 - start_lane, len(rec) + 1, 8):
        if so_far < 16:
            continue
        if need is not None and need <= 8 * (so_far // 8):
            break
        cut = expected_fields(rec[:so_far], cfg)
        view = (so_far, cut["tags"], cut["ptp"], cut["kind"], cut["key"])
        if last is None or view[1:] != last[1:]:
            views.append(view)
            last = view
    return views


def cross_check(rec, exp, cfg):
    """Compare the byte rules with scapy's dissection of a complete frame."""
    pkt = Ether(rec[:-4])
    tags = 0
    layer = pkt.payload
    while isinstance(layer, (Dot1Q, Dot1AD)):
        tags += 1
        layer = layer.payload
    assert tags == exp["tags"], (tags, exp)
    if tags:
        assert pkt.payload.prio == exp["pcp"] and pkt.payload.vlan == exp["vid"]
    if cfg["key_mode"] == MODE_IP:
        if IP in pkt:
            ip = pkt[IP]
            assert exp["kind"] == KEY_IPV4
            assert (exp["key"] >> 168) == int.from_bytes(bytes(map(int, ip.src.split("."))), "big")
            assert (exp["key"] >> 32) & 0xFF == ip.proto
            whole = ip.frag == 0 and not (ip.flags & 1)
            if whole and (UDP in pkt or TCP in pkt):
                l4 = pkt[UDP] if UDP in pkt else pkt[TCP]
                assert exp["key"] & 0xFFFFFFFF == (l4.sport << 16) | l4.dport
            else:
                assert exp["key"] & 0xFFFFFFFF == 0
        elif IPv6 in pkt:
            assert exp["kind"] == KEY_IPV6
            assert (exp["key"] >> 32) & 0xFF == pkt[IPv6].nh
        else:
            assert exp["kind"] == KEY_NONE
    if isinstance(layer, (IP, IPv6)):
        assert exp["signature"] == zlib.crc32(struct.pack(">H", u16(rec, 12 + 4 * tags)) + bytes(layer)) & 0xFFFFFFFF


def packet(kind, tags, length):
    """One frame of the given kind, padded to length bytes with its FCS."""
    ptp_kind = kind.startswith("ptp")
    dmac = "01:1b:19:00:00:00" if ptp_kind else "02:00:5e:10:%02x:%02x" % (rng.randrange(256), rng.randrange(256))
    inner_type = {"l2": 0x0806, "ptp_l2": 0x88F7}.get(kind)
    outer = [Ether(dst=dmac, src="02:00:00:00:00:%02x" % rng.randrange(256))]
    if tags == 2:
        outer.append(Dot1AD(prio=rng.randrange(8), vlan=rng.randrange(4096)))
    if tags >= 1:
        outer.append(Dot1Q(prio=rng.randrange(8), vlan=rng.randrange(4096)))
    if inner_type is not None:
        outer[-1].type = inner_type
    layers = outer[0]
    for layer in outer[1:]:
        layers = layers / layer
    src4 = "10.%d.%d.%d" % (rng.randrange(256), rng.randrange(256), rng.randrange(256))
    dst4 = "192.168.%d.%d" % (rng.randrange(256), rng.randrange(256))
    if kind == "l2":
        layers = layers / Raw(bytes(28))
    elif kind == "udp4":
        ihl = rng.choice([5, 5, 6, 15])
        layers = layers / IP(src=src4, dst=dst4, ihl=ihl, options=[IPOption_NOP()] * (4 * (ihl - 5))) / \
            UDP(sport=rng.randrange(65536), dport=rng.randrange(1024, 65536)) / Raw(bytes(8))
    elif kind in ("udp4opt", "tcp4opt", "udp4ihl15"):
        ihl = 15 if kind == "udp4ihl15" else rng.choice([6, 9, 12, 15])
        transport = UDP(sport=rng.randrange(65536), dport=rng.choice([319, 4000])) if kind != "tcp4opt" else \
            TCP(sport=rng.randrange(65536), dport=80)
        layers = layers / IP(src=src4, dst=dst4, ihl=ihl, options=[IPOption_NOP()] * (4 * (ihl - 5))) / \
            transport / Raw(bytes([rng.choice([0, 9])]) + bytes(7))
    elif kind == "tcp6":
        layers = layers / IPv6(src="2001:db8::%x" % rng.randrange(65536), dst="fe80::%x" % rng.randrange(65536)) / \
            TCP(sport=rng.randrange(65536), dport=rng.randrange(65536))
    elif kind == "tcp4":
        layers = layers / IP(src=src4, dst=dst4) / TCP(sport=rng.randrange(65536), dport=80)
    elif kind == "frag4":
        layers = layers / IP(src=src4, dst=dst4, flags="MF", frag=0) / UDP(sport=1, dport=319) / Raw(bytes(1))
    elif kind == "late4":
        layers = layers / IP(src=src4, dst=dst4, frag=100, proto=17) / Raw(bytes(16))
    elif kind == "udp6":
        layers = layers / IPv6(src="2001:db8::%x" % rng.randrange(65536), dst="fe80::%x" % rng.randrange(65536)) / \
            UDP(sport=rng.randrange(65536), dport=rng.randrange(65536)) / Raw(bytes(8))
    elif kind == "icmp6":
        layers = layers / IPv6(src="2001:db8::1", dst="2001:db8::2", nh=58) / Raw(bytes(8))
    elif kind == "ptp_l2":
        layers = layers / Raw(bytes([0x10 | rng.choice([0, 1, 2, 3, 8, 9, 11]), 2]) + bytes(32))
    elif kind == "ptp_udp":
        layers = layers / IP(src=src4, dst="224.0.1.129") / UDP(sport=319, dport=319) / \
            Raw(bytes([rng.choice([0, 1, 2, 3, 8, 11]), 2]) + bytes(32))
    else:
        raise ValueError(kind)
    pkt = bytes(layers)
    return with_fcs(pkt, max(length, len(pkt) + 4))


def packet_cut(kind, tags, length):
    """A frame of the given kind cut to length bytes, with a good FCS."""
    body = packet(kind, tags, length)[:length - 4]
    return body + fcs(body)


KINDS = ["l2", "udp4", "tcp4", "frag4", "late4", "udp6", "icmp6", "ptp_l2", "ptp_udp"]


def lanes_for(rec, sfd=0xD5, error_at=None, ending="T"):
    """XGMII lanes from /S/ to the closing character: (ctrl, byte) pairs."""
    lanes = [(1, 0xFB)] + [(0, 0x55)] * 6 + [(0, sfd)]
    for index, value in enumerate(rec):
        lanes.append((1, 0xFE) if index == error_at else (0, value))
    if ending == "T":
        lanes.append((1, 0xFD))
    elif ending == "I":
        lanes.append((1, 0x07))
    return lanes


class Writer:
    def __init__(self):
        self.lines = []
        self.phase = -1
        self.cfg = None
        self.count = 0
        self.snap_override = None
        self.position = 0

    def phase_start(self, name, rate=10, key_mode=MODE_L2, snap=128, jabber=1600, default_pcp=2,
                    tick=0, stall=0, accept=0, latency=0x2A8000, sec=1000, ns=1000):
        self.phase += 1
        self.snap_override = None
        self.position = 0
        self.cfg = dict(rate=rate, key_mode=key_mode, snap=snap, jabber=jabber, default_pcp=default_pcp,
                        pcp_class=PCP_CLASS)
        byte_time = BYTE_TIME_10G if rate == 10 else BYTE_TIME_1G
        pcp_hex = sum(c << (3 * i) for i, c in enumerate(PCP_CLASS))
        self.lines.append("P %d %d %d %d %d %d %x %d %d %d %x %x %d %d %s" % (
            self.phase, rate, key_mode, snap, jabber, default_pcp, pcp_hex, tick, stall, accept,
            byte_time, latency, sec, ns, name))

    def frame(self, sent, lane, gap=12, sfd=0xD5, error_at=None, ending="T", check=True):
        jabber = self.cfg["jabber"]
        rec = bytearray(sent[:jabber])
        if error_at is not None and error_at < len(rec):
            rec[error_at] = 0xFE
        rec = bytes(rec)
        lanes = lanes_for(sent, sfd, error_at, ending)
        start = self.position
        if lane != 9:
            start += gap
            start += (lane - start) % 8
        exp = expected_fields(rec, dict(self.cfg, lane=start % 8))
        if check and error_at is None and len(sent) <= jabber and len(sent) >= 64:
            cross_check(rec, exp, self.cfg)
        code = int(error_at is not None or ending != "T")
        flags = dict(length=len(rec), captured=min(len(rec), self.snap_override or self.cfg["snap"]),
                     runt=int(len(rec) < 64), jabber=int(len(sent) >= jabber),
                     code=code if len(sent) < jabber or (error_at is not None and error_at < jabber) else 0,
                     no_sfd=int(sfd != 0xD5))
        if lane != 9:
            self.position += gap
            self.position += (lane - self.position) % 8
        self.position += len(lanes)
        self.lines.append("F %d %d %d %d %s" % (self.phase, lane, gap, len(lanes),
                                                " ".join("%x%02x" % pair for pair in lanes)))
        self.lines.append("R %d %s" % (len(rec), " ".join("%02x" % b for b in rec)))
        self.lines.append("X %d %d %d %d %d %d %d %d %d %d %d %d %d %074x %08x %d %d %d" % (
            flags["length"], flags["captured"], exp["crc"], flags["runt"], flags["jabber"],
            flags["code"], flags["no_sfd"], exp["tags"], exp["vid"], exp["pcp"], exp["tclass"],
            exp["ptp"], exp["kind"], exp["key"], exp["signature"], exp["sig_length"],
            exp["key_late"], exp["key_word"]))
        if self.cfg["rate"] == 1 and exp["key_late"]:
            views = provisional_views(rec, exp, self.cfg, start % 8)
            self.lines.append("V %d %s" % (len(views), " ".join(
                "%d %d %d %d %074x" % view for view in views)))
        self.count += 1

    def noise(self, lanes, cancels=0):
        """Lanes sent with no frame expected from them.

        A start cancelled before its SFD counts as a lost frame in the drops
        field of the next accepted frame, so the count goes with the lanes.
        """
        self.position += len(lanes)
        self.lines.append("G %d %s" % (len(lanes), " ".join("%x%02x" % pair for pair in lanes)))
        if cancels:
            self.lines.append("C %d" % cancels)

    def terminate_lane(self, length):
        """Lane of the /T/ of a frame of length bytes placed next with no gap."""
        return (self.position + 8 + length) % 8


def main(path):
    out = Writer()

    # Every kind, every tag count and every start lane at 10 Gb/s, both key modes
    for mode in (MODE_L2, MODE_IP):
        out.phase_start("mix10g_mode%d" % mode, key_mode=mode, snap=128 if mode == MODE_L2 else 256)
        lane = 0
        for kind in KINDS:
            for tags in range(3):
                for _ in range(2):
                    length = rng.randrange(64, 200)
                    out.frame(packet(kind, tags, length), lane % 8, gap=rng.choice([5, 9, 12, 30]))
                    lane += 1

    # 1 Gb/s word rate with a second boundary crossed by the timestamps
    out.phase_start("mix1g", rate=1, key_mode=MODE_IP, snap=64, sec=2000, ns=999_998_000)
    for index, kind in enumerate(KINDS * 2):
        out.frame(packet(kind, index % 3, rng.randrange(64, 120)), index % 8)

    # Latency larger than the slave nanoseconds, so the stamp borrows a second
    out.phase_start("borrow", latency=0x0F_FFFF, sec=3000, ns=0)
    for lane in range(8):
        out.frame(packet("udp4", 0, 64), lane, gap=12)

    # Good and bad CRC for every final byte count and start lane
    out.phase_start("crc")
    for length in range(64, 72):
        for lane in range(8):
            good = packet("l2", lane % 3, length)
            out.frame(good, lane)
            bad = bytearray(good)
            bad[-1 - (lane % 4)] ^= 1 << (length % 8)
            out.frame(bytes(bad), (lane + 3) % 8)

    # The same at 1 Gb/s
    out.phase_start("crc1g", rate=1)
    for length in range(64, 72):
        for lane in range(0, 8, 3):
            good = packet("l2", lane % 3, length)
            out.frame(good, lane)
            bad = bytearray(good)
            bad[4 + lane] ^= 0x80
            out.frame(bytes(bad), (lane + 5) % 8)

    # End descriptor latency for every start lane and final byte count
    out.phase_start("latency")
    for length in range(64, 72):
        for lane in range(8):
            out.frame(packet("l2", 0, length), lane)

    # Runts and very short frames, back to back
    out.phase_start("runt")
    for length in (0, 1, 3, 7, 8, 9, 13, 14, 15, 17, 18, 20, 40, 60, 63, 64):
        for lane in (0, 3, 7):
            body = packet("l2", 1, 64)[:length]
            out.frame(body, lane, gap=1)

    # Jabber at a limit of 100 bytes, the tail once ended by a new /S/
    out.phase_start("jabber", jabber=100)
    for length in (99, 100, 101, 150, 300):
        for lane in (0, 5):
            out.frame(packet("udp4", 1, length), lane)
    out.frame(packet("udp4", 0, 200), 3, ending="S")
    out.frame(packet("l2", 0, 64), 9, gap=0)

    # Starts cancelled in the preamble, and a start restarted by another
    out.phase_start("preamble")
    for lane in range(8):
        out.noise([(0, 0x07)] * lane + [(1, 0xFB), (0, 0x55), (0, 0x55), (1, 0xFE), (1, 0x07)],
                  cancels=1)
        out.frame(packet("l2", 0, 64), (lane + 2) % 8)
        out.noise([(1, 0x07)] * 3 + [(1, 0xFB)] + [(0, 0x55)] * (lane % 7), cancels=1)
        out.frame(packet("udp4", 0, 64), 9, gap=0)
        out.noise([(1, 0x07)] * 3 + [(1, 0xFB)] + [(0, 0x55)] * 6 + [(1, 0xFD)], cancels=1)
        out.frame(packet("l2", 1, 64), lane)

    # Stamps on and just after a second boundary
    out.phase_start("carry", latency=0, sec=4000, ns=999_000_000)
    for _ in range(3):
        out.frame(packet("l2", 0, 64), 0)

    # Code errors, missing terminate and a bad SFD
    out.phase_start("code")
    for lane in range(8):
        frame = packet("tcp4", lane % 3, 80)
        out.frame(frame, lane, error_at=20 + lane)
        out.frame(packet("l2", 0, 70), (lane + 1) % 8, ending="I")
        out.frame(packet("udp6", 1, 90), (lane + 2) % 8, ending="S")
        out.frame(packet("l2", 0, 66), 9, gap=0)
        out.frame(packet("udp4", 2, 72), (lane + 4) % 8, sfd=0xD4)

    # Snap lengths 64, 128 and 256 on long frames
    for snap in (64, 128, 256):
        out.phase_start("snap%d" % snap, snap=snap, key_mode=MODE_IP)
        for lane in range(8):
            out.frame(packet("udp4", lane % 3, rng.choice([snap - 1, snap, snap + 1, 300, 1500])), lane)

    # Drop at the SFD while the core side is stalled
    out.phase_start("stall", stall=1, snap=256)
    for index in range(40):
        out.frame(packet("l2", 0, rng.choice([64, 128, 300])), index % 8, gap=12)

    # Drop counter preset near its top by the testbench, so it saturates
    out.phase_start("saturate", stall=1, snap=256)
    for index in range(70):
        out.frame(packet("l2", 0, 64), index % 8, gap=12)

    # Idle ticks and an accept-from time
    out.phase_start("ticks", tick=20, accept=150)
    for index in range(12):
        out.frame(packet("l2", 0, 64), index % 8, gap=rng.choice([12, 200, 600]))

    # Random kinds, lengths and start lanes, with /T/ and /S/ sharing words.
    # Runs of tiny frames can outpace the reservations, so drops are allowed.
    out.phase_start("random", key_mode=MODE_IP, snap=rng.choice([64, 96, 200]), stall=2)
    for _ in range(120):
        length = rng.choice([1, 2, 5, 7, 9, 15, 30, 64, 65, 100, 250, 333])
        kind = rng.choice(KINDS)
        body = packet(kind, rng.randrange(3), max(length, 64))[:length] if length < 64 else \
            packet(kind, rng.randrange(3), length)
        if rng.random() < 0.4:
            out.frame(body, 9, gap=0)
        else:
            out.frame(body, rng.randrange(8), gap=rng.randrange(4))

    # Receive disabled: every frame ignored
    out.phase_start("disabled")
    for lane in range(4):
        out.frame(packet("udp4", 0, 100), lane)

    # Configuration written in the middle of a frame applies after it
    out.phase_start("midcfg", snap=128)
    out.frame(packet("udp4", 0, 1500), 0)
    out.snap_override = 64
    for lane in range(1, 6):
        out.frame(packet("udp4", 1, 200), lane)

    # Crossing flushed in the middle of the first frame
    out.phase_start("flush")
    out.frame(packet("tcp4", 0, 1500), 2)
    for lane in range(4):
        out.frame(packet("l2", 1, 80), lane)

    # Ticks filling a stalled start FIFO, then frames dropped behind them
    out.phase_start("tickfull", tick=5, stall=1)
    for index in range(40):
        out.frame(packet("l2", 0, 64), index % 8, gap=100)

    # Receive reset in the middle of a frame, with a frame starting in the
    # first cycle after it
    out.phase_start("reset")
    out.frame(packet("udp4", 0, 300), 0)
    out.frame(packet("udp4", 0, 100), 0)
    for lane in range(4):
        out.frame(packet("udp6", 2, 120), lane * 2)

    # Configuration written in the middle of a long frame at 1 Gb/s
    out.phase_start("midcfg1g", rate=1, snap=128)
    out.frame(packet("udp4", 0, 1500), 0)
    out.snap_override = 64
    for lane in range(1, 6):
        out.frame(packet("udp4", 1, 200), lane)

    # Configuration written during back-to-back frames whose /T/ and next /S/
    # always share a word, so no word is free of an open frame
    out.phase_start("tsword", snap=128)
    out.frame(packet("l2", 0, 1500), 0)
    out.snap_override = 64
    for _ in range(30):
        body = packet(rng.choice(KINDS), rng.randrange(3), rng.randrange(64, 160))
        while out.terminate_lane(len(body)) == 7:
            body = packet(rng.choice(KINDS), rng.randrange(3), rng.randrange(64, 160))
        out.frame(body, 9, gap=0)

    # Runs of very short frames at the longest snap, with the core popping
    # every cycle: the data FIFO has room for every one of them
    out.phase_start("tiny", key_mode=MODE_IP, snap=256, stall=2)
    for _ in range(150):
        length = rng.choice([1, 2, 5, 7, 9, 15, 23, 30])
        body = packet(rng.choice(KINDS), rng.randrange(3), 64)[:length]
        if rng.random() < 0.6:
            out.frame(body, 9, gap=0)
        else:
            out.frame(body, rng.randrange(8), gap=rng.randrange(3))

    # A /T/ alone in lane 0 at 1 Gb/s after every start lane, with lengths
    # around the snap, so the prepared descriptor carries the realignment's
    # partial word, cut or kept by the snap
    for snap in (256, 100):
        out.phase_start("prepared1g_snap%d" % snap, rate=1, snap=snap)
        for lane in range(8):
            for base in (64, 96, 248, 256, 1024):
                length = base + (8 - lane) % 8
                body = packet(KINDS[(lane + base) % len(KINDS)], (lane + base) % 3, length)
                out.frame(body, lane)
            bad = bytearray(packet("l2", lane % 3, 64 + (8 - lane) % 8))
            bad[-1 - lane % 4] ^= 0x10
            out.frame(bytes(bad), lane)

    # Late stream keys in IP key mode: IPv4 with options, IPv6 with two
    # tags, TCP and UDP, runts and frames whose key completes in their last
    # word, after every start lane, at 10 Gb/s and at 1 Gb/s with the last
    # byte in lane 7 so that the key item goes with the prepared descriptor
    late_kinds = ["udp4opt", "tcp4opt", "tcp6", "udp6", "udp4", "tcp4", "l2"]
    for rate in (10, 1):
        out.phase_start("latekey%dg" % rate, rate=rate, key_mode=MODE_IP, snap=64)
        for lane in range(8):
            for kind in late_kinds:
                tags = 2 if kind in ("tcp6", "udp6") else rng.randrange(3)
                length = rng.randrange(56, 96)
                if rate == 1:
                    length += (-(lane + length)) % 8
                out.frame(packet(kind, tags, length), lane, gap=rng.choice([5, 12, 20]))
            # Keys that complete only at the end: the frames of the alarm case
            for kind, tags, base in (("udp4ihl15", 0, 64), ("tcp6", 2, 64), ("udp6", 0, 56)):
                length = base + rng.randrange(8)
                if rate == 1:
                    length += (-(lane + length)) % 8
                out.frame(packet_cut(kind, tags, length), lane, gap=12, check=False)
            for length in (1, 9, 13, 14, 15, 16, 17, 24):
                body = packet(late_kinds[(lane + length) % len(late_kinds)], length % 3, 64)[:length]
                out.frame(body, lane, gap=12)
            # A double-tagged runt whose second tag is still carried when a
            # /T/ alone in lane 0 sends the prepared descriptor
            if rate == 1:
                length = 17 + (-(lane + 17)) % 8
                body = packet(late_kinds[lane % len(late_kinds)], 2, 64)[:length]
                out.frame(body, lane, gap=12)

    # The same in L2 key mode, where a tag count or PTP flag can still come late
    out.phase_start("latekey_l2", key_mode=MODE_L2, snap=64)
    for lane in range(8):
        for kind in ("ptp_udp", "ptp_l2", "l2", "udp4opt"):
            out.frame(packet(kind, lane % 3, rng.randrange(64, 90)), lane, gap=12)

    # Late keys at 1 Gb/s behind a stalled start FIFO, which the tokens of
    # six short frames fill so far that provisional key items find no room
    # and later frames are dropped
    out.phase_start("latekey1g_stall", rate=1, key_mode=MODE_IP, snap=64, stall=1)
    for _ in range(6):
        out.frame(packet("l2", 0, 64)[:20], 0, gap=5)
    for lane in range(8):
        for kind, tags in (("udp4opt", 1), ("tcp6", 2), ("udp4", 0)):
            out.frame(packet(kind, tags, 72 + lane), lane, gap=5)

    with open(path, "w") as handle:
        handle.write("# Generated by dv/unit/rx/gen_rx_cases.py; do not edit\n")
        handle.write("\n".join(out.lines) + "\n")
    print("gen_rx_cases: %d phases, %d frames written to %s" % (out.phase + 1, out.count, path))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases/rx/rx_cases.txt")
