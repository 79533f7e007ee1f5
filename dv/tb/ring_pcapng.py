#!/usr/bin/env python3
"""Capture ring dump to pcapng, and the frame-byte check through tshark.

A ring dump is text, one 32-byte unit per line as 64 hex digits in memory
byte order, from the ring's tail to its head.

    ring_pcapng.py write DUMP OUT.pcapng
    ring_pcapng.py check OUT.pcapng FRAMES [--snap N]
    ring_pcapng.py selftest FRAMES WORKDIR [--snap N]
"""

import argparse
import json
import struct
import subprocess
import sys
from pathlib import Path

UNIT_BYTES = 32
REC_CAPTURE = 0x01
REC_VIOLATION = 0x02
REC_STEP = 0x03
REC_PAD = 0x04
NUM_PORTS = 8
LINKTYPE_ETHERNET = 1


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def words_of(header):
    return [int.from_bytes(header[8 * i:8 * i + 8], "little") for i in range(len(header) // 8)]


def parse_ring(units):
    # Walk the records and keep the capture ones
    records = []
    index = 0
    while index < len(units):
        word0 = int.from_bytes(units[index][:8], "little")
        kind = field(word0, 0, 8)
        size = field(word0, 8, 4)
        if kind not in (REC_CAPTURE, REC_VIOLATION, REC_STEP, REC_PAD) or size == 0:
            raise ValueError("unit %d: bad record type 0x%02x or size %d" % (index, kind, size))
        if index + size > len(units):
            raise ValueError("unit %d: record of %d units runs past the dump" % (index, size))
        body = b"".join(units[index:index + size])
        if kind == REC_CAPTURE:
            words = words_of(body[:UNIT_BYTES])
            length = field(words[2], 32, 14)
            captured = field(words[2], 46, 9)
            if size != 1 + (captured + UNIT_BYTES - 1) // UNIT_BYTES:
                raise ValueError("unit %d: units %d does not fit captured %d" % (index, size, captured))
            records.append({
                "port": field(word0, 12, 3),
                "seq": field(word0, 32, 32),
                "sec": field(words[1], 0, 48),
                "ns": field(words[2], 0, 30),
                "frac": field(words[1], 48, 16),
                "length": length,
                "captured": captured,
                "data": body[UNIT_BYTES:UNIT_BYTES + captured],
            })
        index += size
    return records


def read_dump(path):
    units = []
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if len(text) != 2 * UNIT_BYTES:
                raise ValueError("%s:%d: expected 64 hex digits" % (path, number))
            units.append(bytes.fromhex(text))
    return units


def pad4(data):
    return data + b"\x00" * (-len(data) % 4)


def block(block_type, body):
    total = 12 + len(body)
    return struct.pack("<II", block_type, total) + body + struct.pack("<I", total)


def write_pcapng(records, path, snap=256):
    # Write one interface per port with nanosecond resolution
    out = bytearray()
    out += block(0x0A0D0D0A, struct.pack("<IHHq", 0x1A2B3C4D, 1, 0, -1))
    for port in range(NUM_PORTS):
        name = ("port%d" % port).encode()
        options = struct.pack("<HH", 2, len(name)) + pad4(name)
        options += struct.pack("<HHB", 9, 1, 9) + b"\x00" * 3
        options += struct.pack("<HH", 0, 0)
        out += block(0x00000001, struct.pack("<HHI", LINKTYPE_ETHERNET, 0, snap) + options)
    for record in records:
        stamp = record["sec"] * 1000000000 + record["ns"]
        body = struct.pack("<IIIII", record["port"], stamp >> 32, stamp & 0xFFFFFFFF, record["captured"],
                           record["length"])
        out += block(0x00000006, body + pad4(record["data"]))
    Path(path).write_bytes(bytes(out))
    print("wrote %s: %d capture records" % (path, len(records)))


def read_frames(path):
    frames = []
    with open(path) as source:
        for line in source:
            if line.startswith("#") or not line.strip():
                continue
            parts = line.split()
            frames.append((int(parts[0]), bytes.fromhex(parts[7])))
    return frames


def tshark_frames(path):
    # Read interface, lengths and bytes back with tshark
    result = subprocess.run(["tshark", "-r", str(path), "-T", "json", "-x"], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("tshark failed: %s" % result.stderr.strip())
    packets = []
    for packet in json.loads(result.stdout):
        layers = packet["_source"]["layers"]
        frame = layers["frame"]
        raw = layers.get("frame_raw")
        if raw is None:
            raise RuntimeError("tshark gave no frame_raw")
        packets.append({
            "port": int(frame["frame.interface_id"]),
            "length": int(frame["frame.len"]),
            "captured": int(frame["frame.cap_len"]),
            "data": bytes.fromhex(raw[0] if isinstance(raw, list) else raw),
        })
    return packets


def check(pcap, frames_path, snap, label="FAIL"):
    # Match each port's captures in order against its frames
    expected = {}
    for port, data in read_frames(frames_path):
        expected.setdefault(port, []).append(data)
    seen = {}
    for packet in tshark_frames(pcap):
        seen.setdefault(packet["port"], []).append(packet)
    passed = failed = 0
    for port in range(NUM_PORTS):
        want = expected.get(port, [])
        got = seen.get(port, [])
        if len(want) != len(got):
            print("%s port %d: %d frames sent, %d captured" % (label, port, len(want), len(got)))
            failed += 1
        for index, (data, packet) in enumerate(zip(want, got)):
            keep = min(len(data), snap)
            if packet["length"] != len(data) or packet["captured"] != keep or packet["data"] != data[:keep]:
                print("%s port %d frame %d: length %d/%d captured %d/%d bytes %s" % (
                    label, port, index, packet["length"], len(data), packet["captured"], keep,
                    "equal" if packet["data"] == data[:keep] else "differ"))
                failed += 1
            else:
                passed += 1
    print("tshark check of %s: %d frames" % (pcap, passed + failed))
    return passed, failed


def synthetic_dump(frames, path, snap):
    # Pack capture records as the specification lays them out
    lines = []
    for sequence, (port, data) in enumerate(frames):
        keep = min(len(data), snap)
        units = 1 + (keep + UNIT_BYTES - 1) // UNIT_BYTES
        word0 = REC_CAPTURE | (units << 8) | (port << 12) | (sequence << 32)
        word1 = (sequence + 1) | (0x1234 << 48)
        word2 = (1000 * sequence) | (len(data) << 32) | (keep << 46)
        header = b"".join(w.to_bytes(8, "little") for w in (word0, word1, word2, 0))
        payload = data[:keep].ljust((units - 1) * UNIT_BYTES, b"\x00")
        body = header + payload
        if sequence % 5 == 4:
            body += (REC_PAD | (1 << 8)).to_bytes(8, "little") + bytes(24)
        lines.extend(body[i:i + UNIT_BYTES].hex() for i in range(0, len(body), UNIT_BYTES))
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["write", "check", "selftest"])
    parser.add_argument("first")
    parser.add_argument("second")
    parser.add_argument("--snap", type=int, default=256)
    args = parser.parse_args()
    passed = failed = 0
    try:
        if args.command == "write":
            write_pcapng(parse_ring(read_dump(args.first)), args.second, args.snap)
            return 0
        if args.command == "check":
            passed, failed = check(args.first, args.second, args.snap)
        else:
            work = Path(args.second)
            work.mkdir(parents=True, exist_ok=True)
            print("selftest: synthetic ring from %s" % args.first)
            synthetic_dump(read_frames(args.first), work / "ring.hex", args.snap)
            write_pcapng(parse_ring(read_dump(work / "ring.hex")), work / "ring.pcapng", args.snap)
            passed, failed = check(work / "ring.pcapng", args.first, args.snap)

            # Flip one payload byte and make sure the check notices
            records = parse_ring(read_dump(work / "ring.hex"))
            records[len(records) // 2]["data"] = bytes([records[len(records) // 2]["data"][0] ^ 0xFF]) + \
                records[len(records) // 2]["data"][1:]
            write_pcapng(records, work / "corrupt.pcapng", args.snap)
            print("selftest: one corrupted byte must be reported")
            _, caught = check(work / "corrupt.pcapng", args.first, args.snap, "detected:")
            if caught == 1:
                passed += 1
            else:
                print("FAIL: the corrupted byte gave %d failures, expected 1" % caught)
                failed += 1
    except (ValueError, RuntimeError, OSError) as error:
        print("FAIL: %s" % error)
        failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
