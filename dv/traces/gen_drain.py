#!/usr/bin/env python3
# ============================================================================
# gen_drain.py : a flow ending behind a held range intake
# ============================================================================
"""Write the phased frame records of the generation-drain test.

The old flow opens under the first set. After a second set is loaded, a new
flow sends a burst of full segments that holds the range intake, and the old
flow ends right behind it with a pattern of the first set in its last frame.
The third set is loaded over the first one as soon as the old generation
counts no live flow, and the held range must still be scanned with the first
set.
"""

import argparse
import random
import sys

from gen_swap import Flow, payload, write_phase

BURST = 45
SEGMENT = 1460


def drain_phases(rng):
    old = Flow(rng, 0)
    burst = Flow(rng, 1)
    late = Flow(rng, 2)

    # phase 0, under the first set: the old flow opens and sends
    first = old.handshake() + [old.tcp(True, "PA", payload(rng, 300, b"apple-pie"))]

    # phase 1, after the second set: the burst, then the old flow ends behind it
    second = burst.handshake()
    for index in range(BURST):
        plant = b"bear-claw" if index % 8 == 0 else b""
        second.append(burst.tcp(True, "PA", payload(rng, SEGMENT, plant)))
    second.append(old.tcp(True, "FPA", payload(rng, 400, b"ant42hill")))
    second.append(old.tcp(False, "FA"))

    # phase 2, after the third set: a new flow and the burst flow go on
    third = late.handshake() + [late.tcp(True, "PA", payload(rng, 300, b"cat-nap")),
                                burst.tcp(True, "PA", payload(rng, 300, b"cowfeedmilk"))]
    return [first, second, third]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output path without the phase suffix")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    first = 0
    for number, frames in enumerate(drain_phases(rng)):
        write_phase("%s_p%d.hex" % (args.out, number), frames, first, " ".join(sys.argv[1:]))
        first += len(frames)


if __name__ == "__main__":
    main()
