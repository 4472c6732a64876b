#!/usr/bin/env python3
# ============================================================================
# gen_swap.py : long-running flows around rule-set loads
# ============================================================================
"""Write the phased frame records of the rule-generation tests.

Each phase goes to its own record file (OUT_pN.hex). The testbench pushes a
phase, runs its action (a rule load, a wait for the load, a drain) and goes
on. Planted patterns of the three rule sets (gen_a, gen_b and gen_c rules)
sit inside frames and across the last frame of one phase and the first frame
of the next, so that a generation change shows in the match records.
"""

import argparse
import random
import sys

from scapy.all import IP, TCP, UDP, Ether, IPv6, Raw

MAGIC = 0x454C4652
MASK32 = 0xFFFFFFFF
FILLER = b"qxzjkvwyQXZJKVWY0123456789 "


# ============================================================================
# Flows
# ============================================================================

class Flow:
    def __init__(self, rng, number, ipv6=False, udp=False):
        self.number = number
        self.ipv6 = ipv6
        self.udp = udp
        if ipv6:
            self.client = "2001:db8:5:%x::%x" % (number + 1, rng.randrange(1, 0xFFFF))
            self.server = "2001:db8:9::%x" % rng.randrange(1, 0xFFFF)
        else:
            self.client = "10.5.%d.%d" % (number, rng.randrange(1, 255))
            self.server = "192.168.9.%d" % rng.randrange(1, 255)
        self.client_port = 20000 + number
        self.server_port = 80
        self.new_connection(rng)

    def new_connection(self, rng):
        self.client_next = rng.randrange(1 << 32)
        self.server_next = rng.randrange(1 << 32)

    def frame(self, from_client, layer4):
        source, destination = (self.client, self.server) if from_client else (self.server, self.client)
        network = IPv6(src=source, dst=destination) if self.ipv6 else IP(src=source, dst=destination)
        ether = Ether(src="02:00:00:00:00:01" if from_client else "02:00:00:00:00:02",
                      dst="02:00:00:00:00:02" if from_client else "02:00:00:00:00:01")
        return ether / network / layer4

    def tcp(self, from_client, flags, payload=b""):
        ports = (self.client_port, self.server_port) if from_client else (self.server_port, self.client_port)
        seq = self.client_next if from_client else self.server_next
        ack = self.server_next if from_client else self.client_next
        segment = TCP(sport=ports[0], dport=ports[1], flags=flags, seq=seq & MASK32,
                      ack=ack & MASK32, window=65535)
        if payload:
            segment = segment / Raw(payload)
        step = len(payload) + (1 if "S" in flags or "F" in flags else 0)
        if from_client:
            self.client_next += step
        else:
            self.server_next += step
        return self.frame(from_client, segment)

    def datagram(self, payload):
        return self.frame(True, UDP(sport=self.client_port, dport=self.server_port) / Raw(payload))

    def handshake(self):
        return [self.tcp(True, "S"), self.tcp(False, "SA"), self.tcp(True, "A")]

    # The last ACK is left out: it arrives after the flow has ended, and whether
    # it meets the closing flow or creates a new one depends on timing.
    def teardown(self):
        return [self.tcp(True, "FA"), self.tcp(False, "FA")]


def payload(rng, length, plant=b"", head=b"", tail=b""):
    """Filler bytes with an optional pattern in the middle and pieces at both ends."""
    body = bytearray(rng.choice(FILLER) for _ in range(length))
    body[:len(head)] = head
    if tail:
        body[length - len(tail):] = tail
    if plant:
        start = len(head) + 8 + rng.randrange(max(1, length - len(head) - len(tail) - len(plant) - 16))
        body[start:start + len(plant)] = plant
    return bytes(body)


# ============================================================================
# Scenarios
# ============================================================================

PATTERNS = [b"apple-pie", b"ant42hill", b"bear-claw", b"bee7hive", b"cat-nap", b"cowfeedmilk"]


def old_flows(rng, count):
    return [Flow(rng, number, ipv6=number % 3 == 2) for number in range(count)]


def swap_scenario(rng, args):
    """Normal load: old flows keep their set, new flows take the new one."""
    phases = [[] for _ in range(5)]
    olds = old_flows(rng, args.flows)
    news = [Flow(rng, 32 + number, ipv6=number % 3 == 1) for number in range(args.flows)]
    udps = [Flow(rng, 48 + number, udp=True) for number in range(2)]
    lasts = [Flow(rng, 64 + number) for number in range(3)]

    # phase 0: old flows open and send, each ending on the head of a pattern
    for flow in olds:
        phases[0] += flow.handshake()
        for index in range(3):
            plant = PATTERNS[(flow.number + index) % len(PATTERNS)]
            tail = b"apple-" if index == 2 else b""
            phases[0].append(flow.tcp(True, "PA", payload(rng, rng.randint(200, 600), plant, tail=tail)))
        phases[0].append(flow.tcp(False, "PA", payload(rng, 120, b"bear-claw")))
    # the last frame of the phase is long, so that its job runs when the load starts
    phases[0].append(olds[0].tcp(True, "PA", payload(rng, 1400, b"ant42hill", head=b"pie",
                                                     tail=b"cat-")))

    # phase 1, sent while the load runs: only flows that exist already
    for flow in olds:
        head = b"nap" if flow is olds[0] else b"pie"
        phases[1].append(flow.tcp(True, "PA", payload(rng, 900, b"cowfeedmilk", head=head,
                                                      tail=b"bee7")))

    # phase 2, after the load: new flows, a new connection on old flow 2, old flows go on
    reused = olds[2]
    reused.new_connection(rng)
    phases[2] += reused.handshake()
    phases[2].append(reused.tcp(True, "PA", payload(rng, 300, b"bear-claw")))
    for flow in news:
        phases[2] += flow.handshake()
        phases[2].append(flow.tcp(True, "PA", payload(rng, 400, PATTERNS[flow.number % 6],
                                                      tail=b"bear-")))
    for flow in udps:
        for index in range(3):
            phases[2].append(flow.datagram(payload(rng, 200, PATTERNS[(flow.number + index) % 6])))
    for flow in olds:
        phases[2].append(flow.tcp(True, "PA", payload(rng, 500, b"apple-pie", head=b"hive")))
    for flow in news:
        phases[2].append(flow.tcp(True, "PA", payload(rng, 300, b"ant42hill", head=b"claw")))

    # phase 3, sent while a third load waits: the old flows end
    for flow in olds:
        if flow is not reused:
            phases[3] += flow.teardown()

    # phase 4, after the third load: newest flows, new flows go on
    for flow in lasts:
        phases[4] += flow.handshake()
        phases[4].append(flow.tcp(True, "PA", payload(rng, 500, b"cat-nap", tail=b"apple-")))
        phases[4].append(flow.tcp(True, "PA", payload(rng, 200, b"bee7hive", head=b"pie")))
    for flow in news + [reused]:
        phases[4].append(flow.tcp(True, "PA", payload(rng, 400, b"cowfeedmilk")))
    return phases


def replace_scenario(rng, args):
    """Replace mode: old flows move to the new set at their next job."""
    phases = [[] for _ in range(4)]
    olds = old_flows(rng, args.flows)
    news = [Flow(rng, 32 + number, ipv6=number % 3 == 1) for number in range(args.flows)]
    lasts = [Flow(rng, 64 + number) for number in range(3)]

    # phase 0: old flows open and send
    for flow in olds:
        phases[0] += flow.handshake()
        for index in range(2):
            plant = PATTERNS[(flow.number + index) % len(PATTERNS)]
            phases[0].append(flow.tcp(True, "PA", payload(rng, rng.randint(200, 600), plant)))

    # phase 1, after a normal load of the second set: new flows, old flows end on pattern heads
    for flow in news:
        phases[1] += flow.handshake()
        phases[1].append(flow.tcp(True, "PA", payload(rng, 400, PATTERNS[flow.number % 6],
                                                      tail=b"bee7")))
    for flow in olds[1:]:
        tail = b"apple-" if flow.number % 2 else b"cat-"
        phases[1].append(flow.tcp(True, "PA", payload(rng, 300, b"apple-pie", tail=tail)))
        phases[1].append(flow.tcp(False, "PA", payload(rng, 100, b"cat-nap", tail=b"ant4")))
    # the last frame of the phase is long, so that its job runs when the replace starts
    phases[1].append(olds[0].tcp(True, "PA", payload(rng, 1400, b"apple-pie", tail=b"cat-")))

    # phase 2, sent at once after the replace starts: a SYN reusing old flow 0 and new-flow traffic
    reused = olds[0]
    reused.new_connection(rng)
    phases[2].append(reused.tcp(True, "S"))
    for flow in news:
        phases[2].append(flow.tcp(True, "PA", payload(rng, 700, b"bear-claw", head=b"hive",
                                                      tail=b"cat-")))

    # phase 3, after the replace: moved flows, the new connection, new flows, newest flows
    phases[3].append(reused.tcp(False, "SA"))
    phases[3].append(reused.tcp(True, "A"))
    phases[3].append(reused.tcp(True, "PA", payload(rng, 400, b"bear-claw", head=b"nap",
                                                    tail=b"cow")))
    phases[3].append(reused.tcp(True, "PA", payload(rng, 400, b"cat-nap", head=b"feedmilk")))
    for flow in olds[1:]:
        head = b"pie" if flow.number % 2 else b"nap"
        phases[3].append(flow.tcp(True, "PA", payload(rng, 500, b"cowfeedmilk", head=head)))
        phases[3].append(flow.tcp(False, "PA", payload(rng, 200, b"apple-pie", head=b"2hill")))
        phases[3].append(flow.tcp(True, "PA", payload(rng, 300, b"ant42hill")))
    # a new connection on a moved flow takes the set that replaced its own
    second = olds[1]
    second.new_connection(rng)
    phases[3] += second.handshake()
    phases[3].append(second.tcp(True, "PA", payload(rng, 300, b"bear-claw", tail=b"cat-")))
    phases[3].append(second.tcp(True, "PA", payload(rng, 300, b"apple-pie", head=b"nap")))
    for flow in news:
        phases[3].append(flow.tcp(True, "PA", payload(rng, 300, b"cat-nap", head=b"nap")))
    for flow in lasts:
        phases[3] += flow.handshake()
        phases[3].append(flow.tcp(True, "PA", payload(rng, 500, b"apple-pie", tail=b"cat-")))
        phases[3].append(flow.tcp(True, "PA", payload(rng, 200, b"bear-claw", head=b"nap")))
    return phases


# ============================================================================
# Output
# ============================================================================

def write_phase(name, frames, first_index, command):
    words = []
    for offset, frame in enumerate(frames):
        data = bytes(frame)
        if len(data) < 60:
            data += bytes(60 - len(data))
        header = (MAGIC << 96) | ((offset + first_index) << 32) | len(data)
        words.append(header)
        for position in range(0, len(data), 16):
            chunk = data[position:position + 16]
            words.append(int.from_bytes(chunk, "little"))
    words.append(MAGIC << 96)
    with open(name, "w") as handle:
        handle.write("// generated by %s %s\n" % (sys.argv[0], command))
        for word in words:
            handle.write("%032x\n" % word)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output path without the phase suffix")
    parser.add_argument("--scenario", choices=("swap", "replace"), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--flows", type=int, default=6)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    phases = swap_scenario(rng, args) if args.scenario == "swap" else replace_scenario(rng, args)
    first = 0
    for number, frames in enumerate(phases):
        write_phase("%s_p%d.hex" % (args.out, number), frames, first, " ".join(sys.argv[1:]))
        first += len(frames)


if __name__ == "__main__":
    main()
