#!/usr/bin/env python3
"""Closed-loop model runs after convergence for several refined loadings."""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]

import loop_verify as lv  # noqa: E402
import sbd_adapt_model as am  # noqa: E402

CONVERGE_ITERATIONS = 2


def run(loading, iterations):
    """Rollbacks, true error ratios and worst ACLR per chain at one refined loading.

    The refinement converges to the float64 solution of the loaded system, so
    the loop model takes that solution in place of the solver.
    """
    rng = np.random.default_rng(lv.SPREAD_SEED)
    rows = []
    for chain, shift in lv.SPREAD_CHAINS:
        model = lv.LoopModel(chain, shift=shift, seed=lv.SPREAD_SEED + chain)
        iterate = model.iterate
        model.iterate = lambda coef, start, step=iterate: step(coef, start, loading=loading)
        coef, alignment = lv.converge(model, CONVERGE_ITERATIONS, rng, report=False)
        _, true, rolled = lv.follow(model, coef, alignment, iterations, am.RST_VERIFY_MARGIN, rng)
        rows.append((chain, int(rolled.sum()), float(np.mean(true)), float(np.max(true)),
                     model.output_aclr()))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--loadings", default="0,1,2,4,16")
    parser.add_argument("--iterations", type=int, default=8)
    args = parser.parse_args()
    for loading in (int(value) for value in args.loadings.split(",")):
        for chain, rolled, mean, largest, aclr in run(loading, args.iterations):
            print(f"REFINED_LOADING {loading:3d} chain {chain}: {rolled} of {args.iterations} "
                  f"rolled back, true error ratio mean {mean:.2f} max {largest:.2f}, "
                  f"worst ACLR {aclr:.2f} dBc", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
