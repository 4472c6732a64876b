#!/usr/bin/env python3
# ============================================================================
# gen_reload.py : flows around repeated replace loads of one slot
# ============================================================================
"""Write the phased frame records of the repeated-replace test.

Flow 0 sends under the first replacement image and stays idle through the
eight replace loads of its slot that follow. Its last frames continue
patterns that its earlier frames began, so a state resumed from before the
loads shows as a match that the model does not make. Flow 1 sends before
and after every load, with a pattern across two frames whose first one
leaves the engines before the second comes, so its state is read back from
the flow context under each image.
"""

import argparse
import random
import sys

from gen_swap import Flow, payload, write_phase

LOADS = 8


def reload_phases(rng):
    phases = []
    idle = Flow(rng, 0)
    active = Flow(rng, 1)

    # phase 0, before the loads: both flows open
    phases.append(idle.handshake() + active.handshake() +
                  [idle.tcp(True, "PA", payload(rng, 300, b"apple-pie")),
                   active.tcp(True, "PA", payload(rng, 300, b"cat-nap"))])

    # phase 1, after the first replace of the slot: the idle flow ends on pattern heads
    phases.append([idle.tcp(True, "PA", payload(rng, 400, b"apple-pie", tail=b"cat-")),
                   idle.tcp(False, "PA", payload(rng, 200, b"cat-nap", tail=b"apple-"))])

    # before each further replace: the active flow spans a pattern across a pause
    for load in range(LOADS):
        tail = b"cat-" if load % 2 == 0 else b"apple-"
        head = b"nap" if load % 2 == 0 else b"pie"
        phases.append([active.tcp(True, "PA", payload(rng, 300 + 40 * load, tail=tail))])
        phases.append([active.tcp(True, "PA", payload(rng, 200, b"cowfeedmilk", head=head))])

    # after the last replace: the idle flow goes on
    phases.append([idle.tcp(True, "PA", payload(rng, 300, head=b"nap")),
                   idle.tcp(False, "PA", payload(rng, 300, head=b"pie")),
                   active.tcp(True, "PA", payload(rng, 300, b"apple-pie", tail=b"cat-")),
                   active.tcp(True, "PA", payload(rng, 300, head=b"nap"))])
    return phases


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="output path without the phase suffix")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    first = 0
    for number, frames in enumerate(reload_phases(rng)):
        write_phase("%s_p%d.hex" % (args.out, number), frames, first, " ".join(sys.argv[1:]))
        first += len(frames)


if __name__ == "__main__":
    main()
