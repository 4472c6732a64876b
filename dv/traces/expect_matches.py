#!/usr/bin/env python3
# ============================================================================
# expect_matches.py : rule matches of in-order traces by Python re
# ============================================================================
"""List every (flow, direction, rule, offset) match of an in-order pcap trace."""

import argparse
import ipaddress
import re

from scapy.all import IP, TCP, UDP, IPv6, rdpcap


def read_rules(path):
    rules = []
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            number, _action, expression = line.split(" ", 2)
            anchored = expression.startswith("^")
            body = expression[1:] if anchored else expression
            rules.append((int(number), anchored, re.compile(b"(?:" + body.encode("latin-1") + b")\\Z", re.DOTALL)))
    return rules


def endpoints(packet):
    layer = packet[IP] if IP in packet else packet[IPv6]
    transport = packet[TCP] if TCP in packet else packet[UDP]
    version6 = IPv6 in packet
    source = int(ipaddress.ip_address(layer.src))
    destination = int(ipaddress.ip_address(layer.dst))
    return version6, (source, transport.sport), (destination, transport.dport), transport


def transport_payload(packet, transport):
    """Payload bytes by the length fields, so padding and dissectors do not matter."""
    raw = bytes(transport)
    if UDP in packet:
        return raw[8:transport.len]
    if IP in packet:
        length = packet[IP].len - packet[IP].ihl * 4
    else:
        length = packet[IPv6].plen
    return raw[transport.dataofs * 4:length]


def flow_key(protocol, version6, source, destination):
    direction = 1 if source > destination else 0
    low, high = (destination, source) if direction else (source, destination)
    key = "%d/%d/%032x/%04x/%032x/%04x" % (protocol, version6, low[0], low[1], high[0], high[1])
    return key, direction


def matches(rules, stream):
    found = []
    for end in range(len(stream)):
        for number, anchored, pattern in rules:
            if anchored:
                if pattern.match(stream, 0, end + 1):
                    found.append((number, end))
            elif pattern.search(stream, 0, end + 1):
                found.append((number, end))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap")
    parser.add_argument("rules")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rules = read_rules(args.rules)
    streams = {}
    lines = []
    for packet in rdpcap(args.pcap):
        if TCP not in packet and UDP not in packet:
            continue
        version6, source, destination, transport = endpoints(packet)
        protocol = 6 if TCP in packet else 17
        key, direction = flow_key(protocol, version6, source, destination)
        payload = transport_payload(packet, transport)
        if protocol == 17:
            for number, end in matches(rules, payload):
                lines.append("%s %d %d %d" % (key, direction, number, end))
            continue
        if "S" in transport.flags:
            streams[(key, direction)] = b""
        if payload:
            streams[(key, direction)] = streams.get((key, direction), b"") + payload
    for (key, direction), stream in streams.items():
        for number, end in matches(rules, stream):
            lines.append("%s %d %d %d" % (key, direction, number, end))
    with open(args.out, "w") as handle:
        for line in sorted(lines):
            handle.write(line + "\n")
    print("%s: %d matches" % (args.out, len(lines)))


if __name__ == "__main__":
    main()
