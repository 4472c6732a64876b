#!/usr/bin/env python3
# ============================================================================
# gen_traces.py : scapy flow traces with impairments for the MAC driver
# ============================================================================
"""Write TCP and UDP flow traces as pcap and as frame-record hex files."""

import argparse
import json
import random
import sys

from scapy.all import IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPv6, Raw, wrpcap

MAGIC = 0x454C4652
MASK32 = 0xFFFFFFFF


# ============================================================================
# Payloads
# ============================================================================

def filler(rng, length):
    """Printable bytes that never contain a planted pattern by chance."""
    return bytes(rng.choice(b"qxzjkvwyQXZJKVWY0123456789 ") for _ in range(length))


def build_stream(rng, length, patterns, count):
    """Stream bytes with count planted patterns; returns bytes and their spans."""
    data = bytearray(filler(rng, length))
    spans = []
    for _ in range(count):
        if not patterns:
            break
        pattern = rng.choice(patterns)
        if len(pattern) + 2 >= length:
            continue
        for _attempt in range(20):
            start = rng.randrange(1, length - len(pattern))
            if all(start + len(pattern) < low or start > high for low, high in spans):
                data[start:start + len(pattern)] = pattern
                spans.append((start, start + len(pattern) - 1))
                break
    return bytes(data), sorted(spans)


def cut_stream(rng, length, spans, span_segments, size_low, size_high):
    """Segment boundaries; each planted pattern spans span_segments segments when it can."""
    forced = set()
    for low, high in spans:
        width = high - low + 1
        if span_segments >= 2 and width >= 2:
            forced.add(low + 1 if span_segments == 3 else low + width // 2)
        if span_segments >= 3 and width >= 3:
            forced.add(high)
    cuts = []
    position = 0
    while position < length:
        step = rng.randint(size_low, size_high)
        nearest = [cut for cut in forced if position < cut < position + step]
        end = min(nearest) if nearest else min(position + step, length)
        cuts.append((position, end))
        position = end
    return cuts


# ============================================================================
# Frames
# ============================================================================

class Flow:
    def __init__(self, rng, number, args):
        self.number = number
        self.ipv6 = rng.random() < args.ipv6
        self.udp = rng.random() < args.udp
        self.vlans = rng.choice(args.vlans)
        self.port = rng.randrange(16) if args.ports else 0
        if self.ipv6:
            self.client = "2001:db8:%x::%x" % (rng.randrange(1, 0xFFFF), rng.randrange(1, 0xFFFF))
            self.server = "2001:db8:%x::%x" % (rng.randrange(1, 0xFFFF), rng.randrange(1, 0xFFFF))
        else:
            self.client = "10.%d.%d.%d" % (rng.randrange(256), rng.randrange(256), rng.randrange(1, 255))
            self.server = "192.168.%d.%d" % (rng.randrange(256), rng.randrange(1, 255))
        self.client_port = rng.randrange(1024, 65535)
        self.server_port = rng.choice([80, 443, 53, 8080, rng.randrange(1, 1024)])
        if args.wrap:
            self.client_isn = (MASK32 - rng.randrange(args.bytes)) & MASK32
        else:
            self.client_isn = rng.randrange(1 << 32)
        self.server_isn = rng.randrange(1 << 32)
        self.frames = []

    def ether(self, from_client):
        layer = Ether(src="02:00:00:00:00:01" if from_client else "02:00:00:00:00:02",
                      dst="02:00:00:00:00:02" if from_client else "02:00:00:00:00:01")
        if self.vlans == 2:
            layer = layer / Dot1AD(vlan=100 + self.number % 100) / Dot1Q(vlan=200)
        elif self.vlans == 1:
            layer = layer / Dot1Q(vlan=300 + self.number % 100)
        return layer

    def ip(self, from_client):
        source, destination = (self.client, self.server) if from_client else (self.server, self.client)
        if self.ipv6:
            return IPv6(src=source, dst=destination)
        return IP(src=source, dst=destination)

    def tcp(self, from_client, flags, seq, ack, payload=b""):
        ports = (self.client_port, self.server_port) if from_client else (self.server_port, self.client_port)
        frame = self.ether(from_client) / self.ip(from_client) / TCP(
            sport=ports[0], dport=ports[1], flags=flags, seq=seq & MASK32, ack=ack & MASK32,
            window=65535)
        if payload:
            frame = frame / Raw(payload)
        return frame

    def udp_datagram(self, from_client, payload):
        ports = (self.client_port, self.server_port) if from_client else (self.server_port, self.client_port)
        return self.ether(from_client) / self.ip(from_client) / UDP(sport=ports[0], dport=ports[1]) / Raw(payload)


def impair(rng, segments, args):
    """Reorders, duplicates, drops and overlaps data segments of one direction."""
    out = []
    for segment in segments:
        if rng.random() < args.loss:
            continue
        out.append(dict(segment))
        if rng.random() < args.duplicate:
            out.append(dict(segment, kind="duplicate"))
        if rng.random() < args.overlap and len(segment["data"]) > 4:
            cut = rng.randrange(1, len(segment["data"]) - 1)
            data = bytearray(segment["data"][cut:])
            if rng.random() < args.conflict:
                data[0] ^= 0x20
                kind = "overlap-conflict"
            else:
                kind = "overlap"
            out.append(dict(segment, offset=segment["offset"] + cut, data=bytes(data), kind=kind))
    for index in range(len(out)):
        if args.displace > 0 and rng.random() < args.reorder:
            target = min(len(out) - 1, index + rng.randint(1, args.displace))
            out.insert(target, out.pop(index))
    return out


def tcp_flow(rng, flow, args, patterns):
    data, spans = build_stream(rng, args.bytes, patterns, args.matches)
    cuts = cut_stream(rng, len(data), spans, args.span, args.segment_low, args.segment_high)
    segments = [dict(offset=low, data=data[low:high], kind="data") for low, high in cuts]
    client_next = flow.client_isn + 1
    server_next = flow.server_isn + 1
    frames = [
        (flow.tcp(True, "S", flow.client_isn, 0), "syn"),
        (flow.tcp(False, "SA", flow.server_isn, client_next), "syn-ack"),
        (flow.tcp(True, "A", client_next, server_next), "ack"),
    ]
    # replies acknowledge only the bytes received without a gap, as a real receiver would
    received = []
    contiguous = 0
    for segment in impair(rng, segments, args):
        frames.append((flow.tcp(True, "PA", client_next + segment["offset"], server_next,
                                segment["data"]), segment["kind"]))
        received.append((segment["offset"], segment["offset"] + len(segment["data"])))
        for low, high in sorted(received):
            if low <= contiguous < high:
                contiguous = high
        if rng.random() < args.reply:
            reply = filler(rng, rng.randint(1, 40))
            frames.append((flow.tcp(False, "PA", server_next, client_next + contiguous, reply),
                           "reply"))
            server_next += len(reply)
    end = client_next + len(data)
    frames.append((flow.tcp(True, "FA", end, server_next), "fin"))
    frames.append((flow.tcp(False, "FA", server_next, end + 1), "fin-ack"))
    frames.append((flow.tcp(True, "A", end + 1, server_next + 1), "last-ack"))
    return frames, [(low, high, "client") for low, high in spans]


def udp_flow(rng, flow, args, patterns):
    frames = []
    spans = []
    datagrams = max(1, args.bytes // max(1, args.segment_high))
    for index in range(datagrams):
        payload, planted = build_stream(rng, rng.randint(args.segment_low, args.segment_high),
                                        patterns, 1 if index % 2 == 0 else 0)
        if index % 3 == 2 and patterns:
            pattern = rng.choice(patterns)
            half = len(pattern) // 2
            payload = payload[:-half] + pattern[:half] if len(payload) > half else payload
            frames.append((flow.udp_datagram(True, payload), "udp-split-head"))
            payload = pattern[half:] + filler(rng, 8)
            frames.append((flow.udp_datagram(True, payload), "udp-split-tail"))
            continue
        frames.append((flow.udp_datagram(True, payload), "udp"))
        spans.extend((low, high, "datagram %d" % index) for low, high in planted)
    return frames, spans


def mix_frames(rng, flows):
    """Interleaves flows at random, keeping each flow's own order."""
    pending = [list(flow.frames) for flow in flows]
    order = []
    while any(pending):
        choices = [index for index, frames in enumerate(pending) if frames]
        index = rng.choice(choices)
        order.append((flows[index], pending[index].pop(0)))
    return order


def mix_sizes(rng, args):
    """Target mix: 7:4:1 frames of 64, 576 and 1500 bytes over many flows.

    Reordering and duplication act on each flow's own segment order, because a
    displacement in the interleaved order would rarely reorder a flow. The
    --reorder fraction of all data segments is displaced, each by 1 to
    --displace places later among its flow's segments (fewer when its flow has
    fewer later segments), and takes the frame slot of the segment it lands on.
    Other segments keep their order, so every displaced segment is passed by at
    least one and at most --displace later segments.
    """
    flows = [Flow(rng, number, args) for number in range(args.flows)]
    order = []
    sizes = [64] * 7 + [576] * 4 + [1500]
    sequence = {flow.number: flow.client_isn + 1 for flow in flows}
    slots = {flow.number: [] for flow in flows}
    for flow in flows:
        flow.udp = False
        order.append((flow, (flow.tcp(True, "S", flow.client_isn, 0), "syn")))
    schedule = []
    for index in range(args.frames):
        flow = flows[rng.randrange(len(flows))]
        size = sizes[index % len(sizes)]
        header = len(flow.tcp(True, "PA", 0, 0))
        payload = filler(rng, max(1, size - header))
        slots[flow.number].append((sequence[flow.number], payload))
        sequence[flow.number] += len(payload)
        schedule.append(flow)

    # displacement inside each flow
    candidates = [(number, index) for number, segments in sorted(slots.items())
                  for index in range(len(segments) - 1)]
    chosen = {}
    if args.displace > 0:
        # two displaced segments of a flow stay more than --displace places apart
        count = round(args.reorder * args.frames)
        rng.shuffle(candidates)
        for number, index in candidates:
            if len(chosen) == count:
                break
            if any((number, index + step) in chosen or (number, index - step) in chosen
                   for step in range(args.displace + 1)):
                continue
            later = len(slots[number]) - 1 - index
            chosen[(number, index)] = min(later, rng.randint(1, args.displace))
    kinds = {}
    for number, segments in slots.items():
        keys = [index + chosen[(number, index)] + 0.5 if (number, index) in chosen else index
                for index in range(len(segments))]
        order_in_flow = sorted(range(len(segments)), key=lambda index: keys[index])
        slots[number] = [segments[index] for index in order_in_flow]
        kinds[number] = ["displaced" if (number, index) in chosen else "mix" for index in order_in_flow]
    taken = {flow.number: 0 for flow in flows}
    duplicated = set(rng.sample(range(len(schedule)), round(args.duplicate * len(schedule))))
    for index, flow in enumerate(schedule):
        position = taken[flow.number]
        taken[flow.number] += 1
        seq, payload = slots[flow.number][position]
        frame = flow.tcp(True, "PA", seq, 1, payload)
        order.append((flow, (frame, kinds[flow.number][position])))
        if index in duplicated:
            order.append((flow, (frame, "duplicate")))
    return order


# ============================================================================
# Output
# ============================================================================

def frame_words(frame_bytes, port, error, flow, index, phase=0):
    header = (MAGIC << 96) | ((flow & MASK32) << 64) | ((index & MASK32) << 32)
    header |= (phase << 24) | (error << 20) | (port << 16) | len(frame_bytes)
    words = [header]
    for position in range(0, len(frame_bytes), 16):
        chunk = frame_bytes[position:position + 16]
        words.append(int.from_bytes(chunk, "little"))
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output path without extension")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--flows", type=int, default=8)
    parser.add_argument("--ipv6", type=float, default=0.5, help="fraction of IPv6 flows")
    parser.add_argument("--udp", type=float, default=0.25, help="fraction of UDP flows")
    parser.add_argument("--vlans", type=int, nargs="+", default=[0, 1, 2], help="tag counts to draw from")
    parser.add_argument("--ports", action="store_true", help="random ingress port per flow")
    parser.add_argument("--bytes", type=int, default=2000, help="stream bytes per flow")
    parser.add_argument("--segment-low", type=int, default=40)
    parser.add_argument("--segment-high", type=int, default=400)
    parser.add_argument("--patterns", nargs="*", default=[], help="strings to plant")
    parser.add_argument("--matches", type=int, default=2, help="planted patterns per flow")
    parser.add_argument("--span", type=int, default=1, choices=[1, 2, 3], help="segments a planted pattern spans")
    parser.add_argument("--reply", type=float, default=0.1, help="chance of a server data reply")
    parser.add_argument("--wrap", action="store_true", help="client sequence wraps 2^32 inside the flow")
    parser.add_argument("--loss", type=float, default=0.0)
    parser.add_argument("--reorder", type=float, default=0.0)
    parser.add_argument("--displace", type=int, default=4)
    parser.add_argument("--duplicate", type=float, default=0.0)
    parser.add_argument("--overlap", type=float, default=0.0)
    parser.add_argument("--conflict", type=float, default=0.0, help="fraction of overlaps with different bytes")
    parser.add_argument("--mix", action="store_true", help="7:4:1 size mix of data frames")
    parser.add_argument("--frames", type=int, default=1200, help="data frames in the size mix")
    parser.add_argument("--pad", type=int, default=1, help="pad frames to 60 bytes like a MAC")
    parser.add_argument("--phase-fin", action="store_true", help="FIN teardown frames in phase 1")
    parser.add_argument("--no-pcap", action="store_true")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    patterns = [pattern.encode() for pattern in args.patterns]
    planted = []
    if args.mix:
        order = mix_sizes(rng, args)
    else:
        flows = []
        for number in range(args.flows):
            flow = Flow(rng, number, args)
            if flow.udp:
                flow.frames, spans = udp_flow(rng, flow, args, patterns)
            else:
                flow.frames, spans = tcp_flow(rng, flow, args, patterns)
            planted.extend({"flow": number, "low": low, "high": high, "where": where}
                           for low, high, where in spans)
            flows.append(flow)
        order = mix_frames(rng, flows)

    packets = []
    words = []
    records = []
    for index, (flow, (frame, kind)) in enumerate(order):
        data = bytes(frame)
        if args.pad and len(data) < 60:
            # padding follows the IP datagram, so it is not payload
            data += bytes(60 - len(data))
            frame = Ether(data)
        frame.time = index * 1e-6
        packets.append(frame)
        phase = 1 if args.phase_fin and kind in ("fin", "fin-ack", "last-ack") else 0
        words.extend(frame_words(data, flow.port, 0, flow.number, index, phase))
        records.append({"index": index, "flow": flow.number, "kind": kind, "length": len(data),
                        "phase": phase})
    words.append(MAGIC << 96)

    with open(args.out + ".hex", "w") as handle:
        handle.write("// generated by dv/traces/gen_traces.py %s\n" % " ".join(sys.argv[1:]))
        for word in words:
            handle.write("%032x\n" % word)
    with open(args.out + ".json", "w") as handle:
        json.dump({"frames": records, "planted": planted}, handle, indent=1)
    if not args.no_pcap:
        wrpcap(args.out + ".pcap", packets)
    print("%s: %d frames" % (args.out, len(order)))


if __name__ == "__main__":
    main()
