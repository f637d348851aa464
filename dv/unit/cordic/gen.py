"""Vectors for the CORDIC unit test.

Usage: gen.py OUT_DIR [SEED]
"""

import os
import sys

import numpy as np

IN_W = 20
COUNT = 2000


def main():
    out = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    limit = (1 << (IN_W - 1)) - 1
    xs = list(rng.integers(-limit, limit + 1, COUNT))
    ys = list(rng.integers(-limit, limit + 1, COUNT))

    # axes, the half-turn fold and small magnitudes
    corners = [(limit, 0), (-limit, 0), (0, limit), (0, -limit), (-limit, 1), (-limit, -1),
               (limit, limit), (-limit, -limit), (1 << 16, -(1 << 16)), (-(1 << 17), 3)]
    for x, y in corners:
        xs.insert(0, x)
        ys.insert(0, y)

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "vectors.hex"), "w") as handle:
        for x, y in zip(xs, ys):
            angle = np.arctan2(float(y), float(x)) / (2 * np.pi)
            expect = int(np.round(angle * (1 << 24))) & 0xFFFFFF
            mask = (1 << IN_W) - 1
            word = ((int(x) & mask) << 44) | ((int(y) & mask) << 24) | expect
            handle.write("%016x\n" % word)
    with open(os.path.join(out, "count.hex"), "w") as handle:
        handle.write("%08x\n" % len(xs))


if __name__ == "__main__":
    main()
