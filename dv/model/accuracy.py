"""Logical failures of the bit-exact model against the float64 model on the maximum code.

Usage: python3 -m dv.model.accuracy [--samples 20000] [--seed 2024] [--rate 0.01]
"""

import argparse
import math
import time

import numpy as np

from . import cbp_model as cm
from . import codes, tables
from .float_model import FloatCore

PRIOR_SCALE = 2.0
TARGET_RATIO = 1.25


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--samples", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--rate", type=float, default=0.01)
    parser.add_argument("--legs", type=int, default=1)
    args = parser.parse_args(argv)

    css = codes.maximum_code().analyse(logicals=True)
    llr = math.log((1 - args.rate) / args.rate)
    prior = min(127, int(round(PRIOR_SCALE * llr)))
    strengths = np.random.default_rng(1).integers(0, 16, (tables.LEGS, tables.QUBITS))
    strengths[0] = 5
    # X errors are seen by the Z checks, which sit in slot 1
    table = tables.make_table(css.hz, np.full(tables.QUBITS, prior), strengths, slot=1)
    fixed = cm.Core(table)
    floating = FloatCore(table, prior=np.full(css.hz.n, PRIOR_SCALE * llr))
    settings = cm.Settings(budget=65535, legs=args.legs).stored()
    h = css.hz.matrix().astype(np.int64)
    lz = css.lz.astype(np.int64)

    def failed(err, syn, res):
        if not res.converged:
            return True
        return bool((lz @ ((err + res.hd) % 2) % 2).any())

    rng = np.random.default_rng(args.seed)
    fails_fixed = fails_float = 0
    start = time.time()
    for _ in range(args.samples):
        err = (rng.random(css.hz.n) < args.rate).astype(np.int64)
        syn = h @ err % 2
        if not syn.any():
            continue
        fails_fixed += failed(err, syn, fixed.decode(syn, settings))
        fails_float += failed(err, syn, floating.decode(syn, settings))
    ratio = fails_fixed / fails_float if fails_float else float("inf") if fails_fixed else 1.0
    print(f"code gb_max n={css.hz.n} k={css.k} rate={args.rate} samples={args.samples} seed={args.seed}")
    print(f"settings ITER_FIRST={settings.iter_first} LEGS={settings.legs} ALPHA={settings.alpha} "
          f"prior={prior} (float {PRIOR_SCALE * llr:.3f})")
    print(f"bit-exact failures {fails_fixed}")
    print(f"float64 failures {fails_float}")
    print(f"ratio {ratio:.3f} (target at most {TARGET_RATIO})")
    print(f"time {time.time() - start:.1f} s")
    return 0 if ratio <= TARGET_RATIO else 1


if __name__ == "__main__":
    raise SystemExit(main())
