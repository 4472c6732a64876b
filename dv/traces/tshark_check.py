#!/usr/bin/env python3
# ============================================================================
# tshark_check.py : egress and scan results against tshark stream following
# ============================================================================
"""Compare the block's egress and scan results with tshark's TCP streams."""

import argparse
import ipaddress
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from expect_matches import matches, read_rules  # noqa: E402
from scapy.all import IP, TCP, UDP, Ether, IPv6, rdpcap  # noqa: E402

MAGIC = 0x454C4652
MASK32 = 0xFFFFFFFF


# ============================================================================
# tshark
# ============================================================================

def tshark(arguments):
    result = subprocess.run(["tshark"] + arguments, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("FAIL tshark %s: %s" % (" ".join(arguments[:4]), result.stderr.strip()))
    return result.stdout


def endpoint(text):
    """'[2001:db8::1]:80' or '10.0.0.1:80' as (address number, port)."""
    address, port = text.rsplit(":", 1)
    return int(ipaddress.ip_address(address.strip("[]"))), int(port)


def follow_streams(pcap):
    """Stream bytes per (sender, receiver) end pair, from tshark's follow tcp."""
    listing = tshark(["-r", pcap, "-T", "fields", "-e", "tcp.stream", "-Y", "tcp"])
    numbers = sorted({int(line) for line in listing.split() if line.strip()})
    streams = {}
    for first in range(0, len(numbers), 64):
        arguments = ["-r", pcap, "-q"]
        for number in numbers[first:first + 64]:
            arguments += ["-z", "follow,tcp,raw,%d" % number]
        output = tshark(arguments)
        nodes = {}
        for line in output.splitlines():
            if line.startswith("Follow:") or line.startswith("Filter:"):
                nodes = {}
                continue
            if line.startswith("Node 0:") or line.startswith("Node 1:"):
                nodes[int(line[5])] = endpoint(line.split(": ", 1)[1].strip())
                if len(nodes) == 2:
                    streams.setdefault((nodes[0], nodes[1]), bytearray())
                    streams.setdefault((nodes[1], nodes[0]), bytearray())
                continue
            if len(nodes) != 2 or not line.strip() or line.startswith("="):
                continue
            sender = 1 if line.startswith("\t") else 0
            streams[(nodes[sender], nodes[1 - sender])] += bytes.fromhex(line.strip())
    return streams


# ============================================================================
# Frames
# ============================================================================

def read_records(path):
    frames = []
    with open(path) as handle:
        words = [int(line, 16) for line in handle if line.strip() and not line.startswith("//")]
    position = 0
    while position < len(words):
        header = words[position]
        position += 1
        length = header & 0xFFFF
        if header >> 96 != MAGIC or length == 0:
            break
        count = (length + 15) // 16
        data = b"".join(word.to_bytes(16, "little") for word in words[position:position + count])
        frames.append(data[:length])
        position += count
    return frames


def transport(frame):
    packet = Ether(frame)
    if IP in packet:
        layer = packet[IP]
        length = layer.len - layer.ihl * 4
    elif IPv6 in packet:
        layer = packet[IPv6]
        length = layer.plen
    else:
        return None
    for kind in (TCP, UDP):
        if kind in packet:
            segment = packet[kind]
            raw = bytes(segment)
            source = (int(ipaddress.ip_address(layer.src)), segment.sport)
            destination = (int(ipaddress.ip_address(layer.dst)), segment.dport)
            if kind is UDP:
                return "udp", source, destination, None, raw[8:segment.len]
            return "tcp", source, destination, segment, raw[segment.dataofs * 4:length]
    return None


def egress_streams(frames, errors):
    """Rebuilds each direction from the egress frames in the order they left."""
    streams = {}
    starts = {}
    for frame in frames:
        parsed = transport(frame)
        if parsed is None or parsed[0] != "tcp":
            continue
        _, source, destination, segment, payload = parsed
        pair = (source, destination)
        flags = int(segment.flags)
        if flags & 0x02:
            starts[pair] = (segment.seq + 1) & MASK32
            streams.setdefault(pair, bytearray())
            continue
        if not payload:
            continue
        if pair not in starts:
            errors.append("egress data of %s before its SYN" % (pair,))
            continue
        stream = streams[pair]
        offset = (segment.seq - starts[pair]) & MASK32
        if offset > len(stream):
            errors.append("egress %s left ahead of a gap: offset %d, stream at %d" %
                          (pair, offset, len(stream)))
            continue
        stream += payload[len(stream) - offset:]
    return streams


# ============================================================================
# Check
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap", help="ingress trace")
    parser.add_argument("dump", help="testbench dump path without extension")
    parser.add_argument("rules", help="rule file")
    args = parser.parse_args()
    if shutil.which("tshark") is None:
        sys.exit("FAIL tshark-check: tshark is not installed")

    errors = []
    expected = follow_streams(args.pcap)
    sent = egress_streams(read_records(args.dump + ".hex"), errors)
    results = {}
    with open(args.dump + ".txt") as handle:
        seen_matches = []
        for line in handle:
            fields = line.split()
            if fields[0] == "match":
                seen_matches.append(tuple(int(value) for value in fields[2:]))
            else:
                results[fields[0]] = int(fields[1])

    # stream bytes sent, per direction
    compared = 0
    for pair, data in sorted(expected.items()):
        if not data and pair not in sent:
            continue
        got = bytes(sent.get(pair, b""))
        if got != bytes(data):
            at = next((index for index in range(min(len(got), len(data)))
                       if got[index] != data[index]), min(len(got), len(data)))
            errors.append("stream %s: egress carries %d bytes, tshark %d, first difference at %d" %
                          (pair, len(got), len(data), at))
        compared += 1
    for pair in sent:
        if pair not in expected:
            errors.append("egress stream %s unknown to tshark" % (pair,))

    # scanned bytes and matches
    rules = read_rules(args.rules)
    total = 0
    found = []
    for (source, destination), data in expected.items():
        direction = 1 if source > destination else 0
        total += len(data)
        found += [(direction, rule, offset) for rule, offset in matches(rules, bytes(data))]
    for packet in rdpcap(args.pcap):
        parsed = transport(bytes(packet))
        if parsed is not None and parsed[0] == "udp":
            direction = 1 if parsed[1] > parsed[2] else 0
            total += len(parsed[4])
            found += [(direction, rule, offset) for rule, offset in matches(rules, parsed[4])]
    scan_expected = total * results["dfas"]
    if results["scan_bytes"] != scan_expected:
        errors.append("SCAN_BYTES %d, tshark streams give %d" % (results["scan_bytes"], scan_expected))
    if results["matches"] != len(found):
        errors.append("MATCHES %d, Python re over tshark streams finds %d" %
                      (results["matches"], len(found)))
    pool = list(found)
    for record in seen_matches:
        if record in pool:
            pool.remove(record)
        else:
            errors.append("MATCH event (direction, rule, offset) %s not in the tshark streams" %
                          (record,))

    for error in errors[:20]:
        print("ERROR tshark-check: %s" % error)
    if errors:
        sys.exit("FAIL tshark-check: %d errors" % len(errors))
    print("PASS tshark-check: %d stream directions, %d bytes, %d matches" %
          (compared, total, len(found)))


if __name__ == "__main__":
    main()
