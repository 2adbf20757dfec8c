#!/usr/bin/env python3
"""Loadings of the 18-bit factor and the refinement on the Gram matrices of the closed loop."""
import argparse
import math
import os
import sys

import numpy as np
import scipy.linalg

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]

import loop  # noqa: E402
import loop_verify as lv  # noqa: E402
from loop_cases import signed  # noqa: E402
import sbd_aclr as sa  # noqa: E402
import sbd_adapt_model as am  # noqa: E402

N = am.COLUMNS
B_BASE = N * (N + 1) // 2
SOLVER_LOG = os.path.join(ROOT, "build", "loop", "cases", "adapt", "solver.txt")
ITERATIONS = loop.ITERATIONS_PER_CHAIN
TARGET_ITERATIONS = loop.TARGET_ITERATIONS
CONVERGED_FROM = TARGET_ITERATIONS
REFINE_STEPS = 12


def address(row, col):
    return row * N - row * (row - 1) // 2 + col - row


def mantissa_pair(word):
    return signed(word & 0x3FFFF, 18), signed(word >> 18, 18)


# Solver log of a closed-loop run (loop_adapt writes it with +solver_log)

def read_solves(path):
    """Every finished solve of the log: loadings, A, b, loaded mantissas, factor and outcome."""
    solves = []
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "S":
                current = dict(cycle=int(fields[1]), loading=int(fields[2]),
                               refined=int(fields[3]), acc={}, loaded={}, factor={})
                solves.append(current)
            elif fields[0] == "A":
                current["acc"][int(fields[1])] = complex(signed(int(fields[3], 16), 96),
                                                         signed(int(fields[2], 16), 96))
            elif fields[0] == "M":
                current["loaded"][int(fields[1])] = mantissa_pair(int(fields[2], 16))
            elif fields[0] == "F":
                current["factor"][int(fields[1])] = mantissa_pair(int(fields[2], 16))
            elif fields[0] == "D":
                current["fail"] = bool(int(fields[2]))
            else:
                raise ValueError(f"unparsed line in {path}: {line.strip()}")
    finished = [solve for solve in solves if "fail" in solve]
    for solve in finished:
        acc = solve["acc"]
        if len(acc) != B_BASE + N:
            raise ValueError(f"solve at cycle {solve['cycle']}: {len(acc)} accumulator items")
        A = np.zeros((N, N), complex)
        for row in range(N):
            for col in range(row, N):
                A[row, col] = acc[address(row, col)]
                A[col, row] = np.conj(acc[address(row, col)])
        solve["A"] = A
        solve["b"] = np.array([acc[B_BASE + i] for i in range(N)])
    return finished


def compare_with_model(solve):
    """Mismatches of the model against the logged mantissas, factor and outcome."""
    problems = []
    mantissas = am.loaded_mantissas(solve["A"], solve["loading"])
    if mantissas is None:
        if not solve["fail"]:
            problems.append("diagonal not positive but no pivot failure")
        return problems
    differ = sum(solve["loaded"].get(address(r, c)) != value for (r, c), value in mantissas.items())
    if differ:
        problems.append(f"{differ} of {len(mantissas)} loaded mantissas differ")
    upper, _, failed = am.factor(mantissas)
    differ = sum(solve["factor"].get(address(r, c)) != value for (r, c), value in upper.items())
    if differ or len(solve["factor"]) != len(upper):
        problems.append(f"{differ} of {len(upper)} factor entries differ, "
                        f"{len(solve['factor'])} written")
    if (failed is not None) != solve["fail"]:
        problems.append(f"model pivot failure in row {failed}, logged {solve['fail']}")
    return problems


def reduction(A, b, dc):
    """Error energy removed by the update dc, 2 Re(b^H dc) - dc^H A dc."""
    return float(2 * np.real(np.vdot(b, dc)) - np.real(np.vdot(dc, A @ dc)))


def refined_errors(A, b, factor_loading, refined_loading, steps):
    """Errors of x0 and of the refined solution against the loaded float64 solution, in float64.

    Conjugate gradient on the loaded system in the column-scaled coordinates,
    preconditioned by the 18-bit factor of the model, as the refinement runs
    it. The substitutions are float64 here, not the 28-bit vector file.
    """
    mantissas = am.loaded_mantissas(A, factor_loading)
    upper, _, failed = am.factor(mantissas)
    if failed is not None:
        return None
    U = np.zeros((N, N), complex)
    for (row, col), (re, im) in upper.items():
        U[row, col] = complex(re, im) * 2.0 ** -15
    scale = am.diagonal_scale(A)
    M = scale[:, None] * A * scale[None, :] + refined_loading * 2.0 ** -15 * np.eye(N)
    rhs = scale * b
    goal = scipy.linalg.solve(M, rhs, assume_a="her")

    def precondition(v):
        w = scipy.linalg.solve_triangular(U, v, trans="C")
        return scipy.linalg.solve_triangular(U, w)

    x = precondition(rhs)
    first = np.linalg.norm(x - goal) / np.linalg.norm(goal)
    r = rhs - M @ x
    z = precondition(r)
    p = z
    rz = np.vdot(r, z)
    for _ in range(steps):
        q = M @ p
        alpha = rz / np.vdot(p, q)
        x = x + alpha * p
        r = r - alpha * q
        z = precondition(r)
        rz, previous = np.vdot(r, z), rz
        p = z + rz / previous * p
    return first, np.linalg.norm(x - goal) / np.linalg.norm(goal)


def moved(change):
    return f"{20 * math.log10(change):.1f} dB" if change > 0 else "-inf dB"


def db(value):
    return 20 * math.log10(value) if value > 0 else -math.inf


def gram_sweep(path, loadings, mismatched=()):
    solves = read_solves(path)
    print(f"{len(solves)} solves in {path}")
    problems = 0
    for index, solve in enumerate(solves):
        for problem in compare_with_model(solve):
            print(f"  solve {index}: {problem}")
            problems += 1
    print(f"model against the logged load and factor: {problems} mismatches")

    rows = {loading: [] for loading in loadings}
    for index, solve in enumerate(solves):
        A, b = solve["A"], solve["b"]
        shifts = am.diagonal_scale(A)
        scaled = shifts[:, None] * A * shifts[None, :]
        kappa = np.linalg.cond(scaled)
        optimum = reduction(A, b, scipy.linalg.solve(A, b, assume_a="her"))
        reference = am.solve_reference(A, b, solve["refined"])
        line = [f"solve {index:2d} (chain {index % loop.CHAINS}): scaled kappa {kappa:.1e}, "
                f"logged {'PIVOT_FAIL' if solve['fail'] else 'ok'}"]
        for loading in loadings:
            pivot, failed = am.factor_margin(A, loading)
            eigenvalue = am.rounded_eigenvalue(A, loading)
            dc = am.solve_reference(A, b, loading)
            kept = reduction(A, b, dc) / optimum
            change = np.linalg.norm(dc - reference) / np.linalg.norm(reference)
            errors = (refined_errors(A, b, loading, loading, REFINE_STEPS) if failed is None
                      else (math.nan, math.nan))
            rows[loading].append((failed is not None, pivot, eigenvalue, kept, change, *errors))
            line.append(f"L{loading}: pivot {pivot:7.2f}{' FAIL' if failed is not None else ''}, "
                        f"eig {eigenvalue:6.2f}, kept {kept:.5f}")
        print("  " + "; ".join(line))
    print("summary over the solves of the log:")
    for loading in loadings:
        fails, pivots, eigenvalues, kept, change, first, refined = (
            np.array(v) for v in zip(*rows[loading]))
        print(f"  LOADING {loading:3d}: {int(fails.sum())} of {len(fails)} factors fail, "
              f"smallest pivot {pivots.min():.2f} steps, smallest eigenvalue of the rounded "
              f"loaded matrix {eigenvalues.min():.2f} steps, error reduction kept "
              f"{kept.min():.5f} to {kept.max():.5f} of least squares, solution "
              f"{moved(change.max())} from that of the logged refined loading at most, "
              f"x0 {db(np.nanmax(first)):.1f} dB and {REFINE_STEPS} refinement steps "
              f"{db(np.nanmax(refined)):.1f} dB from the loaded solution at worst")
    for factor_loading, refined_loading in mismatched:
        errors = [refined_errors(solve["A"], solve["b"], factor_loading, refined_loading,
                                 REFINE_STEPS) for solve in solves]
        worst = max(error[1] for error in errors if error is not None)
        print(f"  LOADING {factor_loading}, REFINED_LOADING {refined_loading}: {REFINE_STEPS} "
              f"refinement steps {db(worst):.1f} dB from the loaded solution at worst, "
              f"{sum(error is None for error in errors)} factors fail")
    return problems


# NumPy loop model with the 18-bit factor

def iterate(model, coef, start, loading, refined):
    """One iteration of the model: pending coefficients, alignment, pivot margin and failure."""
    z, y = model.capture(start, lv.MAIN_BEATS)
    d_int, h = model.align(z, y)
    y1 = am.farrow(y, d_int, h)
    ytilde = lv.reader_from_fit(z, y1, am.FIT_WINDOW)
    u = am.basis(ytilde, model.taps)
    A, b, _, _ = am.accumulate(u, z, coef, taps=model.taps)
    pivot, failed = am.factor_margin(A, loading)
    eigenvalue = am.rounded_eigenvalue(A, loading)
    # The refinement converges to the loaded float64 solution, so it stands in for the solver
    dc = am.solve_reference(A, b, refined)
    return am.pending_coefs(coef, dc, lv.MU), (d_int, h), pivot, eigenvalue, failed is not None


def chain_run(chain, shift, loading, refined, iterations, rng, noise_seed):
    """Iterations from identity tables under the verify rule, as loop_adapt runs a chain."""
    model = lv.LoopModel(chain, shift=shift, seed=noise_seed)
    coef = lv.identity_coefficients()
    model.use(*model.tables(coef)[:2])
    result = dict(fails=0, pivot=math.inf, eigenvalue=math.inf, rolled=0, late_rolled=0,
                  aclr={})
    for iteration in range(1, iterations + 1):
        new, alignment, pivot, eigenvalue, failed = iterate(
            model, coef, int(rng.integers(loop.PERIOD)), loading, refined)
        result["pivot"] = min(result["pivot"], pivot)
        result["eigenvalue"] = min(result["eigenvalue"], eigenvalue)
        if failed:
            result["fails"] += 1
        else:
            old_tables = model.gains, model.slopes
            E_old, X_old = model.verify(int(rng.integers(loop.PERIOD)), alignment)
            model.use(*model.tables(new)[:2])
            E_new, X_new = model.verify(int(rng.integers(loop.PERIOD)), alignment)
            if am.rollback(E_old, X_old, E_new, X_new):
                model.use(*old_tables)
                result["rolled"] += 1
                result["late_rolled"] += iteration > CONVERGED_FROM
            else:
                coef = new
        if iteration in (TARGET_ITERATIONS, iterations):
            result["aclr"][iteration] = sa.aclr(model.pa)
    return result


def model_sweep(loadings, iterations, seeds, refined=None):
    """Every chain of loop_adapt in the model, once per seed of the capture points and noise.

    The refined loading equals the factor loading unless it is given.
    """
    for loading in loadings:
        refined_loading = loading if refined is None else refined
        label = f"LOADING {loading:3d}" + ("" if refined is None else f" REFINED_LOADING {refined}")
        worst = {count: -math.inf for count in (TARGET_ITERATIONS, iterations)}
        fails = late = rolled = 0
        pivot = eigenvalue = math.inf
        for seed in range(lv.SPREAD_SEED, lv.SPREAD_SEED + seeds):
            rng = np.random.default_rng(seed)
            for chain, shift in lv.SPREAD_CHAINS:
                result = chain_run(chain, shift, loading, refined_loading, iterations, rng,
                                   seed + chain)
                figures = ", ".join(
                    f"ACLR after {count} {aclr['lower_dbc']:.2f} / {aclr['upper_dbc']:.2f} dBc"
                    for count, aclr in sorted(result["aclr"].items()))
                for count, aclr in result["aclr"].items():
                    worst[count] = max(worst[count], aclr["lower_dbc"], aclr["upper_dbc"])
                fails += result["fails"]
                late = max(late, result["late_rolled"])
                rolled += result["rolled"]
                pivot = min(pivot, result["pivot"])
                eigenvalue = min(eigenvalue, result["eigenvalue"])
                print(f"{label} seed {seed} chain {chain}: {result['fails']} pivot "
                      f"failures, smallest pivot {result['pivot']:.2f} steps, smallest eigenvalue "
                      f"{result['eigenvalue']:.2f} steps, {result['rolled']} rolled back "
                      f"({result['late_rolled']} after iteration {CONVERGED_FROM}), {figures}",
                      flush=True)
        print(f"{label}: {fails} pivot failures in {seeds * iterations * 4} "
              f"iterations, smallest pivot {pivot:.2f} steps, smallest eigenvalue {eigenvalue:.2f} "
              f"steps, {rolled} rollbacks, at most {late} per chain after iteration "
              f"{CONVERGED_FROM}, "
              "worst ACLR " + ", ".join(f"{value:.2f} dBc after {count}"
                                        for count, value in sorted(worst.items())), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--loadings", default="1,2,3,4,6,8,16")
    parser.add_argument("--gram", nargs="?", const=SOLVER_LOG, default=None,
                        help="solver log of a closed-loop run, that of loop_adapt by default")
    parser.add_argument("--model", action="store_true",
                        help="run the NumPy loop model of loop_adapt at each loading")
    parser.add_argument("--iterations", type=int, default=ITERATIONS)
    parser.add_argument("--seeds", type=int, default=1, help="model runs of every chain")
    parser.add_argument("--refined", type=int, default=None,
                        help="refined loading of the model runs, the factor loading by default")
    parser.add_argument("--mismatched", default="",
                        help="factor:refined loading pairs for the refinement on the Gram matrices")
    args = parser.parse_args()
    loadings = [int(value) for value in args.loadings.split(",")]
    if args.gram is None and not args.model:
        parser.error("give --gram, --model or both")
    status = 0
    if args.gram is not None:
        if not os.path.exists(args.gram):
            print(f"no solver log at {args.gram}")
            return 1
        pairs = [tuple(int(v) for v in pair.split(":")) for pair in args.mismatched.split(",") if pair]
        status = 1 if gram_sweep(args.gram, loadings, pairs) else 0
    if args.model:
        model_sweep(loadings, args.iterations, args.seeds, args.refined)
    return status


if __name__ == "__main__":
    sys.exit(main())
