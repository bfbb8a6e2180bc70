#!/usr/bin/env python3
"""Share of two marked paths of eight under the path chapter's scoring rules.

One QP rotates strictly over eight paths on two planes (even paths on plane 0),
paths 0 and 1 mark every packet, and a SACK follows every 16, 4 or 1 packets.
Each SACK names the path of its latest marked packet with the marked count, or
the path of its last packet with the flag clear. The figures printed are the
marked paths' mean count over the unmarked paths' mean count, and then the
spread of the shares when every path marks packets at random.
"""

import argparse
import random

GOOD, SKIP = 0, 1


class Qp:
    def __init__(self, paths, planes, limit, rotations, minimum, decay, start):
        self.paths = paths
        self.plane = [path % planes for path in range(paths)]
        self.limit = limit
        self.rotations = rotations
        self.minimum = minimum
        self.decay = decay
        self.state = [GOOD] * paths
        self.score = [0] * paths
        self.sacks = 0
        self.pointer = start
        self.skips = 0

    def pick(self):
        good = [path for path in range(self.paths) if self.state[path] == GOOD]
        recover = not good
        if recover:
            lowest = min(self.score[path] for path in range(self.paths))
            good = [path for path in range(self.paths) if self.score[path] == lowest]
        upper = [path for path in good if path >= self.pointer]
        chosen = upper[0] if upper else good[0]
        if not upper or chosen == 63:
            for path in range(self.paths):
                if self.state[path] == SKIP:
                    if self.score[path] <= 1:
                        self.state[path], self.score[path] = GOOD, 0
                    else:
                        self.score[path] -= 1
        if recover:
            self.state[chosen], self.score[chosen] = GOOD, 0
        self.pointer = (chosen + 1) % 64
        return chosen

    def sack(self, path, marked, count):
        if self.state[path] == GOOD:
            if marked:
                self.score[path] = min(15, self.score[path] + min(4, max(1, count)))
                good = [other for other in range(self.paths) if self.state[other] == GOOD]
                total = sum(self.score[other] for other in good)
                same = sum(1 for other in good if self.plane[other] == self.plane[path])
                if (self.score[path] * len(good) > total + self.limit * len(good)
                        and same > self.minimum):
                    self.state[path] = SKIP
                    self.score[path] = max(1, self.rotations)
                    self.skips += 1
            else:
                self.score[path] = max(0, self.score[path] - 1)
        self.sacks = (self.sacks + 1) % 16
        if self.decay and self.sacks >= self.decay:
            self.sacks = 0
            for other in range(self.paths):
                if self.state[other] == GOOD and self.score[other] > 0:
                    self.score[other] -= 1


def run(sack_every, start, sacks, args, is_marked):
    qp = Qp(8, 2, args.limit, args.rotations, args.minimum, args.decay, start)
    counts = [0] * 8
    for _ in range(sacks):
        picks = [qp.pick() for _ in range(sack_every)]
        for path in picks:
            counts[path] += 1
        marked = [path for path in picks if is_marked(path)]
        if marked:
            qp.sack(marked[-1], True, len(marked))
        else:
            qp.sack(picks[-1], False, 0)
    return counts, qp.skips


def share(sack_every, start, sacks, args):
    counts, _ = run(sack_every, start, sacks, args, lambda path: path < 2)
    return (sum(counts[:2]) / 2) / (sum(counts[2:]) / 6)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--limit", type=int, default=4)
    parser.add_argument("--rotations", type=int, default=4)
    parser.add_argument("--minimum", type=int, default=2)
    parser.add_argument("--decay", type=int, default=8)
    parser.add_argument("--sacks", type=int, default=4000)
    parser.add_argument("--random-marks", type=float, default=0.2,
                        help="fraction of packets marked on every path in the second run")
    args = parser.parse_args()
    for sack_every in (16, 4, 1):
        figures = [share(sack_every, start, args.sacks, args) for start in range(8)]
        print(f"SACK every {sack_every:2d} packets: marked share {min(figures):.3f} to "
              f"{max(figures):.3f} over the eight starting pointers")
    draw = random.Random(1)
    counts, skips = run(16, 0, args.sacks, args, lambda path: draw.random() < args.random_marks)
    mean = sum(counts) / len(counts)
    print(f"{args.random_marks:.0%} of packets marked on every path, SACK every 16: shares "
          f"{min(counts) / mean:.3f} to {max(counts) / mean:.3f} of the mean, "
          f"{skips} SKIP entries in {args.sacks} SACKs")


if __name__ == "__main__":
    main()
