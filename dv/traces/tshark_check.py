#!/usr/bin/env python3
# ============================================================================
# tshark_check.py : egress and scan results against tshark stream following
# ============================================================================
"""Compare the block's egress and scan results with tshark's TCP streams.

tshark's stream following gives the bytes of every TCP connection direction.
The trace's own segments only place those bytes at their sequence offsets and
name the frame that carried each byte first, and the two must agree. The
stated policies of the interface specification then decide which bytes leave
and which are scanned: a skipped gap (--gaps skip), held bytes freed by a new
connection or a reset (--gaps end), flows refused from a phase on
(--refused-phase), flows aged before a phase (--restart-phase), segments
refused because their flow holds all it can (--hold-limit), and drop and
block rules.
"""

import argparse
import ipaddress
import json
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from expect_matches import read_rules  # noqa: E402
from scapy.all import IP, TCP, UDP, Ether, IPv6, rdpcap  # noqa: E402

MAGIC = 0x454C4652
MASK32 = 0xFFFFFFFF
ACTION_DROP = 1
ACTION_BLOCK = 2
MISSING = re.compile(rb"\[(\d+) bytes missing in capture file\]\x00?")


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


def stream_numbers(pcap):
    """tshark's TCP stream index of every frame, by frame index from 0."""
    listing = tshark(["-r", pcap, "-T", "fields", "-e", "frame.number", "-e", "tcp.stream", "-Y", "tcp"])
    numbers = {}
    for line in listing.splitlines():
        fields = line.split()
        if len(fields) == 2:
            numbers[int(fields[0]) - 1] = int(fields[1])
    return numbers


def follow_streams(pcap, numbers):
    """Bytes per (stream index, sender end), from tshark's follow tcp."""
    indexes = sorted(set(numbers.values()))
    streams = {}
    for first in range(0, len(indexes), 256):
        arguments = ["-r", pcap, "-q"]
        for number in indexes[first:first + 256]:
            arguments += ["-z", "follow,tcp,raw,%d" % number]
        output = tshark(arguments)
        current = None
        nodes = {}
        for line in output.splitlines():
            if line.startswith("Follow:"):
                current = None
                nodes = {}
                continue
            if line.startswith("Filter:"):
                current = int(line.rsplit(" ", 1)[1])
                continue
            if line.startswith("Node 0:") or line.startswith("Node 1:"):
                nodes[int(line[5])] = endpoint(line.split(": ", 1)[1].strip())
                if len(nodes) == 2:
                    streams.setdefault((current, nodes[0]), bytearray())
                    streams.setdefault((current, nodes[1]), bytearray())
                continue
            if current is None or len(nodes) != 2 or not line.strip() or line.startswith("="):
                continue
            sender = 1 if line.startswith("\t") else 0
            streams[(current, nodes[sender])] += bytes.fromhex(line.strip())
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


class Frame:
    def __init__(self, index, data, phase):
        self.index = index
        self.data = data
        self.phase = phase
        self.parsed = transport(data)
        self.flow = None
        self.sender = None
        self.offset = None


# ============================================================================
# Matching
# ============================================================================

def read_actions(path):
    actions = {}
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            number, action, _expression = line.rstrip("\n").split(" ", 2)
            actions[int(number)] = action
    return actions


def rule_widths(path):
    """Longest match of each rule, None when unbounded."""
    widths = {}
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            number, _action, expression = line.rstrip("\n").split(" ", 2)
            body = expression[1:] if expression.startswith("^") else expression
            high = re._parser.parse(body).getwidth()[1]
            widths[int(number)] = None if high >= re._parser.MAXREPEAT else high
    return widths


def find_matches(rules, widths, stream):
    """(rule, end) of every match in stream, each window bounded by the rule's width."""
    found = []
    for end in range(len(stream)):
        for number, anchored, pattern in rules:
            if anchored:
                if pattern.match(stream, 0, end + 1):
                    found.append((number, end))
                continue
            width = widths[number]
            start = 0 if width is None else max(0, end + 1 - width)
            if pattern.search(stream, start, end + 1):
                found.append((number, end))
    return found


ACTION_CODES = {"report": 0, "drop": ACTION_DROP, "block": ACTION_BLOCK}


def severity(actions, number):
    return ACTION_CODES.get(actions[number], 0)


# ============================================================================
# Expected results
# ============================================================================

class Direction:
    def __init__(self):
        self.base = None
        self.owner = {}
        self.bytes = {}
        self.runs = []
        self.restart = None
        self.refused = set()


class Check:
    def __init__(self, args):
        self.args = args
        self.errors = []
        self.rules = read_rules(args.rules)
        self.actions = read_actions(args.rules)
        self.widths = rule_widths(args.rules)
        self.phases = {}
        if args.phases:
            with open(args.phases) as handle:
                for record in json.load(handle)["frames"]:
                    self.phases[record["index"]] = record.get("phase", 0)
        self.frames = [Frame(index, bytes(packet), self.phases.get(index, 0))
                       for index, packet in enumerate(rdpcap(args.pcap))]
        self.numbers = stream_numbers(args.pcap)
        self.followed = follow_streams(args.pcap, self.numbers)
        self.flows = {}
        self.directions = {}

    def error(self, text):
        self.errors.append(text)

    # ------------------------------------------------------------------------
    # Flows and directions from the ingress trace
    # ------------------------------------------------------------------------

    def assign(self):
        for frame in self.frames:
            if frame.parsed is None:
                continue
            kind, source, destination, segment, payload = frame.parsed
            if kind == "udp":
                frame.flow = ("udp", min(source, destination), max(source, destination))
            else:
                if frame.index not in self.numbers:
                    self.error("frame %d has no tshark stream" % frame.index)
                    continue
                frame.flow = ("tcp", self.numbers[frame.index])
            frame.sender = source
            self.flows.setdefault(frame.flow, []).append(frame)

        # a direction's base is its first SYN plus one, else its first data byte
        for frame in self.frames:
            if frame.flow is None or frame.flow[0] != "tcp":
                continue
            _, source, _, segment, payload = frame.parsed
            direction = self.directions.setdefault((frame.flow, source), Direction())
            if direction.base is None and int(segment.flags) & 0x02:
                direction.base = (segment.seq + 1) & MASK32
            elif direction.base is None and payload:
                direction.base = segment.seq
            if direction.base is None or not payload:
                continue
            frame.offset = (segment.seq - direction.base) & MASK32
            for position, value in enumerate(payload):
                offset = frame.offset + position
                if offset not in direction.bytes:
                    direction.bytes[offset] = value
                    direction.owner[offset] = frame.index
            if (self.args.restart_phase is not None and frame.phase >= self.args.restart_phase
                    and direction.restart is None and self.flows[frame.flow][0].phase < frame.phase):
                direction.restart = frame.offset

    def refuse_holds(self):
        """Bytes that only segments refused by the hold limit carried never leave.

        A flow holds at most --hold-limit segments ahead of the next expected
        byte of their direction, and a segment whose bytes are all held already
        is refused as well. The hold timeout is taken to come after the flow's
        last data segment.
        """
        for flow, frames in self.flows.items():
            if flow[0] != "tcp":
                continue
            reach = {}
            held = []
            kept = {}
            for frame in frames:
                _, source, _, _, payload = frame.parsed
                if frame.offset is None or not payload:
                    continue
                low, high = frame.offset, frame.offset + len(payload)
                next_byte = reach.get(source, 0)
                if high <= next_byte:
                    continue
                if low > next_byte:
                    mine = [(start, end) for sender, start, end in held if sender == source]
                    if all(any(start <= offset < end for start, end in mine) for offset in range(low, high)):
                        continue
                    if len(held) >= self.args.hold_limit:
                        continue
                    held.append((source, low, high))
                else:
                    next_byte = high
                kept.setdefault(source, []).append((low, high))
                moved = True
                while moved:
                    moved = False
                    for entry in list(held):
                        if entry[0] == source and entry[1] <= next_byte:
                            next_byte = max(next_byte, entry[2])
                            held.remove(entry)
                            moved = True
                reach[source] = next_byte
            for sender in {frame.sender for frame in frames}:
                direction = self.directions[(flow, sender)]
                ranges = kept.get(sender, [])
                direction.refused = {offset for offset in direction.bytes
                                     if not any(start <= offset < end for start, end in ranges)}

    def runs_of(self, direction, leave_out=()):
        """Maximal runs of covered offsets as (start, end)."""
        runs = []
        for offset in sorted(set(direction.bytes) - set(leave_out)):
            if runs and runs[-1][1] == offset:
                runs[-1][1] = offset + 1
            else:
                runs.append([offset, offset + 1])
        return [tuple(run) for run in runs]

    def compare_tshark(self):
        """The trace's own bytes must be tshark's bytes, run by run.

        tshark leaves out data behind a gap that the connection never fills
        before it ends without FIN, so under --gaps end it follows the first
        run only.
        """
        for (flow, sender), direction in self.directions.items():
            followed = bytes(self.followed.get((flow[1], sender), b""))
            direction.runs = self.runs_of(direction)
            # tshark writes a gap it has seen as a text marker among the bytes; the
            # generated payloads never contain one
            missing = [int(found.group(1)) for found in MISSING.finditer(followed)
                       if found.end() < len(followed)]
            followed = MISSING.sub(b"", followed)
            edges = [(0, 0)] + direction.runs
            holes = [high_start - low_end for (_, low_end), (high_start, _) in zip(edges, edges[1:])]
            if any(size not in holes for size in missing):
                self.error("stream %d from %s: tshark reports gaps of %s bytes, the trace's segments %s" %
                           (flow[1], sender, missing, holes))
            offsets = sorted(direction.bytes)
            if self.args.gaps == "end":
                offsets = [offset for low, high in self.delivered_runs(direction) for offset in range(low, high)]
            own = bytes(direction.bytes[offset] for offset in offsets)
            if own != followed:
                self.error("stream %d from %s: tshark follows %d bytes, the trace's segments give %d" %
                           (flow[1], sender, len(followed), len(own)))
            if any(holes) and self.args.gaps == "fill":
                self.error("stream %d from %s has a gap that is never filled; name a --gaps policy" %
                           (flow[1], sender))

    # ------------------------------------------------------------------------
    # Policies
    # ------------------------------------------------------------------------

    def refused(self, flow):
        phase = self.args.refused_phase
        return phase is not None and self.flows[flow][0].phase >= phase

    def delivered_runs(self, direction):
        """Runs that leave; under --gaps end only a run from the first byte."""
        runs = self.runs_of(direction, direction.refused) if direction.refused else direction.runs
        if self.args.gaps == "end":
            return [run for run in runs[:1] if run[0] == 0]
        return runs

    def scan_pieces(self, direction):
        """Pieces scanned from the start state, as (start, end, base offset)."""
        pieces = []
        for start, end in self.delivered_runs(direction):
            cuts = [start, end]
            if direction.restart is not None and start < direction.restart < end:
                cuts = [start, direction.restart, end]
            for low, high in zip(cuts, cuts[1:]):
                base = direction.restart if direction.restart is not None and low >= direction.restart else 0
                pieces.append((low, high, base))
        return pieces

    def expected(self):
        """Expected sent bytes, scan counts and matches of every flow."""
        self.sent = {}
        self.udp_sent = {}
        self.scan_low = 0
        self.scan_high = 0
        self.found = []
        for flow, frames in self.flows.items():
            refused = self.refused(flow)
            if flow[0] == "udp":
                self.expected_udp(flow, frames, refused)
            else:
                self.expected_tcp(flow, frames, refused)

    def expected_udp(self, flow, frames, refused):
        blocked = False
        for frame in frames:
            _, source, destination, _, payload = frame.parsed
            keep = not blocked
            if not refused and not blocked:
                direction = 1 if source > destination else 0
                found = find_matches(self.rules, self.widths, payload)
                self.found += [(direction, rule, offset) for rule, offset in found]
                self.scan_low += len(payload)
                self.scan_high += len(payload)
                worst = max([severity(self.actions, rule) for rule, _ in found] + [0])
                keep = worst == 0
                blocked = worst == ACTION_BLOCK
            elif blocked:
                self.scan_high += len(payload)
            if refused and self.args.refused_drop:
                keep = False
            if keep:
                self.udp_sent.setdefault((source, destination), []).append(payload)

    def expected_tcp(self, flow, frames, refused):
        senders = {frame.sender for frame in frames}
        dropped = set()
        block_at = None
        scanned = {}
        for sender in senders:
            direction = self.directions[(flow, sender)]
            scanned[sender] = []
            if refused:
                continue
            for low, high, base in self.scan_pieces(direction):
                piece = bytes(direction.bytes[offset] for offset in range(low, high))
                for rule, end in find_matches(self.rules, self.widths, piece):
                    scanned[sender].append((low + end, rule, low + end - base))
        # verdicts of drop and block rules fall on the frame that carried the byte first
        for sender, found in scanned.items():
            direction = self.directions[(flow, sender)]
            for offset, rule, _ in found:
                level = severity(self.actions, rule)
                owner = direction.owner[offset]
                if level == ACTION_DROP:
                    dropped.add(owner)
                elif level == ACTION_BLOCK and (block_at is None or owner < block_at):
                    block_at = owner
        for sender in senders:
            direction = self.directions[(flow, sender)]
            destination = next(frame.parsed[2] for frame in frames if frame.sender == sender)
            number = 1 if sender > destination else 0
            keep = {}
            if not (refused and self.args.refused_drop):
                for low, high in self.delivered_runs(direction):
                    for offset in range(low, high):
                        owner = direction.owner[offset]
                        if owner in dropped or (block_at is not None and owner >= block_at):
                            continue
                        keep[offset] = direction.bytes[offset]
            self.sent[(flow, sender)] = keep
            if refused:
                continue
            for low, high, _ in self.scan_pieces(direction):
                for offset in range(low, high):
                    if block_at is None or direction.owner[offset] <= block_at:
                        self.scan_low += 1
                    self.scan_high += 1
            for offset, rule, reported in scanned[sender]:
                if block_at is None or direction.owner[offset] <= block_at:
                    self.found.append((number, rule, reported & MASK32))

    # ------------------------------------------------------------------------
    # Egress
    # ------------------------------------------------------------------------

    def egress(self):
        """Each egress frame named by its ingress frame; TCP bytes placed by offset."""
        by_bytes = {}
        for frame in self.frames:
            by_bytes.setdefault(frame.data, []).append(frame)
        records = read_records(self.args.dump + ".hex")
        self.got = {}
        self.udp_got = {}
        order = {}
        position = {}
        for data in records:
            candidates = by_bytes.get(data)
            if not candidates:
                self.error("egress frame of %d bytes matches no ingress frame" % len(data))
                continue
            frame = candidates.pop(0)
            if frame.flow is None:
                continue
            _, source, destination, segment, payload = frame.parsed
            if frame.flow[0] == "udp":
                self.udp_got.setdefault((source, destination), []).append(payload)
                continue
            if frame.offset is None or not payload:
                continue
            key = (frame.flow, source)
            got = self.got.setdefault(key, {})
            expected = self.sent.get(key, {})
            pending = order.setdefault(key, sorted(expected))
            first = position.get(key, 0)
            while first < len(pending) and pending[first] in got:
                first += 1
            position[key] = first
            if first < len(pending) and pending[first] < frame.offset and not self.refused(frame.flow):
                self.error("stream %d from %s: frame at offset %d left ahead of byte %d" %
                           (frame.flow[1], source, frame.offset, pending[first]))
            for lane, value in enumerate(payload):
                got.setdefault(frame.offset + lane, value)
        return len(records)

    def compare(self):
        compared = 0
        for key, expected in sorted(self.sent.items(), key=lambda item: (item[0][0][1], item[0][1])):
            got = self.got.get(key, {})
            if got != expected:
                missing = sorted(set(expected) - set(got))
                extra = sorted(set(got) - set(expected))
                wrong = sorted(offset for offset in expected if offset in got and got[offset] != expected[offset])
                self.error("stream %d from %s: %d bytes expected, %d sent, %d missing (first %s), "
                           "%d extra (first %s), %d different" %
                           (key[0][1], key[1], len(expected), len(got), len(missing),
                            missing[:1], len(extra), extra[:1], len(wrong)))
            compared += 1
        for key in self.got:
            if key not in self.sent:
                self.error("egress stream %d from %s unknown to tshark" % (key[0][1], key[1]))
        for pair in set(self.udp_sent) | set(self.udp_got):
            if sorted(self.udp_sent.get(pair, [])) != sorted(self.udp_got.get(pair, [])):
                self.error("UDP %s: %d datagrams expected, %d sent" %
                           (pair, len(self.udp_sent.get(pair, [])), len(self.udp_got.get(pair, []))))
        return compared

    def results(self):
        results = {}
        seen = []
        with open(self.args.dump + ".txt") as handle:
            for line in handle:
                fields = line.split()
                if fields[0] == "match":
                    seen.append(tuple(int(value) for value in fields[2:]))
                else:
                    results[fields[0]] = int(fields[1])
        dfas = results["dfas"]
        low = self.scan_low * dfas
        high = self.scan_high * dfas
        if not low <= results["scan_bytes"] <= high:
            self.error("SCAN_BYTES %d, tshark streams give %d%s" %
                       (results["scan_bytes"], low, "" if low == high else " to %d" % high))
        if results["matches"] != len(self.found):
            self.error("MATCHES %d, Python re over tshark streams finds %d" %
                       (results["matches"], len(self.found)))
        pool = list(self.found)
        for record in seen:
            if record in pool:
                pool.remove(record)
            else:
                self.error("MATCH event (direction, rule, offset) %s not in the tshark streams" % (record,))


# ============================================================================
# Check
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap", help="ingress trace")
    parser.add_argument("dump", help="testbench dump path without extension")
    parser.add_argument("rules", help="rule file")
    parser.add_argument("--phases", help="frame list (json) with the phase of every frame")
    parser.add_argument("--gaps", choices=["fill", "skip", "end"], default="fill",
                        help="gaps never filled: none allowed, skipped by the hold timeout, or the end of what leaves")
    parser.add_argument("--refused-phase", type=int, help="flows first seen in this phase or later are refused")
    parser.add_argument("--refused-drop", action="store_true", help="refused flows are dropped")
    parser.add_argument("--restart-phase", type=int,
                        help="flows were aged before this phase; their next data restarts the stream")
    parser.add_argument("--hold-limit", type=int,
                        help="segments a flow holds; further future segments are refused (HOLD_REFUSED)")
    args = parser.parse_args()
    if shutil.which("tshark") is None:
        sys.exit("FAIL tshark-check: tshark is not installed")
    if (args.refused_phase is not None or args.restart_phase is not None) and not args.phases:
        sys.exit("FAIL tshark-check: phases need --phases")

    check = Check(args)
    check.assign()
    if args.hold_limit is not None:
        check.refuse_holds()
    check.compare_tshark()
    check.expected()
    frames = check.egress()
    compared = check.compare()
    check.results()
    for error in check.errors[:20]:
        print("ERROR tshark-check: %s" % error)
    if check.errors:
        sys.exit("FAIL tshark-check: %d errors" % len(check.errors))
    print("PASS tshark-check: %d stream directions, %d egress frames, %d bytes scanned per DFA, %d matches" %
          (compared, frames, check.scan_low, len(check.found)))


if __name__ == "__main__":
    main()
