#!/usr/bin/env python3
"""Build the parser field traffic with scapy.

Writes parser.frames in the format of gen_traffic.py. The file is generated
by this script; do not edit it by hand. The tags, vid, pcp and ptp columns
give what scapy built, and the testbench takes the expected header fields
from the reference model's reading of the frame bytes.
"""

import argparse
import random
import sys
import zlib
from pathlib import Path

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

PTP_ETHERTYPE = 0x88F7
MIN_FRAME = 64
FCS_BYTES = 4
PORTS = (1, 6)


def ptp_message(message_type, sequence):
    # Build a 44-byte PTPv2 message of the given type
    body = bytearray(44)
    body[0] = message_type & 0x0F
    body[1] = 0x02
    body[2:4] = (44).to_bytes(2, "big")
    body[30:32] = (sequence & 0xFFFF).to_bytes(2, "big")
    return bytes(body)


def with_fcs(raw, length):
    # Pad to the length and append the FCS; a length of 0 keeps the packet size
    body_length = max(length, MIN_FRAME, len(raw) + FCS_BYTES) - FCS_BYTES
    padded = raw.ljust(body_length, b"\x00")
    return padded + (zlib.crc32(padded) & 0xFFFFFFFF).to_bytes(4, "little")


def tagged(rng, tpids):
    # Stack VLAN tags with the given TPIDs, outer first
    head = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:01:%02x" % rng.randrange(256))
    outer_vid = rng.randrange(1, 4095)
    outer_pcp = rng.randrange(8)
    if not tpids:
        return head, 0, 0
    head.type = tpids[0]
    for index, tpid in enumerate(tpids):
        vid = outer_vid if index == 0 else rng.randrange(1, 4095)
        pcp = outer_pcp if index == 0 else rng.randrange(8)
        tag = Dot1AD(vlan=vid, prio=pcp) if tpid == 0x88A8 else Dot1Q(vlan=vid, prio=pcp)
        if index + 1 < len(tpids):
            tag.type = tpids[index + 1]
        head = head / tag
    return head, outer_vid, outer_pcp


def l3(rng, version, protocol, sport, dport, payload=b"", fragment=False, options=False):
    # Build IP and a transport header
    if version == 4:
        ip = IP(src="10.0.0.1", dst="10.1.0.%d" % rng.randrange(1, 255))
        if fragment:
            ip.flags = "MF"
        if options:
            ip.options = [b"\x01\x01\x01\x00"]
    else:
        ip = IPv6(src="fd00::1", dst="fd01::%x" % rng.randrange(1, 65535))
    if protocol == "udp":
        return ip / UDP(sport=sport, dport=dport) / Raw(payload)
    if protocol == "tcp":
        return ip / TCP(sport=sport, dport=dport, flags="A") / Raw(payload)
    return ip / Raw(payload)


def cases(rng):
    # Yield (description, packet bytes, length, ptp) for every parser case
    tag_sets = [[], [0x8100], [0x88A8, 0x8100], [0x8100, 0x8100], [0x9100, 0x8100], [0x8100, 0x8100, 0x8100]]
    for tpids in tag_sets:
        for version in (4, 6):
            for protocol in ("udp", "tcp"):
                head, _, _ = tagged(rng, tpids)
                packet = head / l3(rng, version, protocol, rng.randrange(1024, 65535), rng.randrange(1, 65535))
                yield bytes(packet), rng.choice([0, 128, 200]), 0

    # Take PTP on layer 2, event and general types, under zero to two tags
    for tpids in ([], [0x8100], [0x88A8, 0x8100]):
        for message_type in (0, 1, 2, 3, 8, 11, 12):
            head, _, _ = tagged(rng, tpids)
            if tpids:
                head.lastlayer().type = PTP_ETHERTYPE
            else:
                head.type = PTP_ETHERTYPE
            packet = head / Raw(ptp_message(message_type, rng.randrange(65536)))
            yield bytes(packet), 0, int(message_type <= 3)

    # Take PTP over UDP: events to 319, general messages to 320, and near misses
    for tpids in ([], [0x8100], [0x9100, 0x8100]):
        for version in (4, 6):
            for message_type, dport in ((0, 319), (3, 319), (11, 319), (8, 320), (0, 320)):
                head, _, _ = tagged(rng, tpids)
                payload = ptp_message(message_type, rng.randrange(65536))
                packet = head / l3(rng, version, "udp", dport, dport, payload)
                yield bytes(packet), 0, int(dport == 319 and message_type <= 3)
    head, _, _ = tagged(rng, [])
    yield bytes(head / l3(rng, 4, "tcp", 319, 319, ptp_message(0, 1))), 0, 0
    head, _, _ = tagged(rng, [])
    yield bytes(head / l3(rng, 4, "udp", 319, 319, ptp_message(0, 2), fragment=True)), 0, 0
    head, _, _ = tagged(rng, [0x8100])
    yield bytes(head / l3(rng, 4, "udp", 319, 319, ptp_message(1, 3), options=True)), 0, 1

    # Take headers that a 64-byte frame ends inside
    head, _, _ = tagged(rng, [0x88A8, 0x8100])
    raw = bytes(head / l3(rng, 6, "udp", 319, 319, ptp_message(0, 4)))
    yield raw[:MIN_FRAME - FCS_BYTES], 0, 0
    # The first UDP payload byte still lies inside this one, so it is an event frame
    head, _, _ = tagged(rng, [0x8100, 0x8100])
    raw = bytes(head / l3(rng, 4, "udp", 319, 319, ptp_message(0, 5), options=True))
    yield raw[:MIN_FRAME - FCS_BYTES], 0, 1


def frame_fields(raw):
    # Tags, VID and PCP of the outer tag as scapy built them
    tags = 0
    tpid = int.from_bytes(raw[12:14], "big")
    if tpid in (0x8100, 0x88A8, 0x9100):
        tags = 1
        if int.from_bytes(raw[16:18], "big") in (0x8100, 0x88A8, 0x9100):
            tags = 2
    if tags == 0:
        return 0, 0, 0
    tci = int.from_bytes(raw[14:16], "big")
    return tags, tci & 0xFFF, tci >> 13


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parent))
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    for raw, length, ptp in cases(rng):
        data = with_fcs(raw, length)
        tags, vid, pcp = frame_fields(data)
        for port in PORTS:
            lines.append("%d %d %d %d %d %d %d %s" % (port, rng.randrange(8), 12 + rng.randrange(8), tags, vid, pcp,
                                                      ptp, data.hex()))
    path = Path(args.out) / "parser.frames"
    with open(path, "w") as out:
        out.write("# generated by gen_parser.py, do not edit\n")
        for line in lines:
            out.write(line + "\n")
    print("wrote %s: %d frames" % (path.name, len(lines)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
