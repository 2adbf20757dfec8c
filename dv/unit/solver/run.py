#!/usr/bin/env python3
"""Build and run the sbd_solver unit bench against exact accumulators and float64 solutions."""
import argparse
import math
import os
import subprocess
import sys

import numpy as np
import scipy.linalg

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.join(ROOT, "dv", "unit", "solver")
BUILD = os.path.join(ROOT, "build", "solver")
BUILD_MACROS = os.path.join(ROOT, "build", "solver_asap7")
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]

import sbd_adapt_model as model  # noqa: E402
from run import macro_sources, verilator_build  # noqa: E402

RTL = ["sbd_rsqrt_seed.v", "sbd_rsqrt.v", "sbd_ram_1r1w.v", "sbd_solver_shift.v",
       "sbd_solver_len.v", "sbd_solver_norm.v", "sbd_solver_exp_min.v", "sbd_solver_mac.v",
       "sbd_solver_cache.v", "sbd_solver_load.v", "sbd_solver_ctrl.v", "sbd_solver_vec.v",
       "sbd_solver_update.v", "sbd_solver_pass.v", "sbd_solver_refine.v", "sbd_solver_route.v",
       "sbd_solver.v"]
N = 24
ENTRIES = N * (N + 1) // 2
FIELD = 96
COEF_W = 18
ACC_SCALE = 2.0 ** 44
MAX_SOLVE_CYCLES = 7000
STEP_BUDGET = 1400
KNOWN_FAILURES = {"step_budget"}
REFINED_TARGET_DB = -60.0
ERR_SCALE = 1 << 16
MASKED_DIAG = 7680 << 30
RST_LOADING = model.RST_LOADING
LOADED_W = 112


# Stimulus

def integer_hermitian(M):
    A = np.round(M.real) + 1j * np.round(M.imag)
    upper = np.triu(A, 1)
    return upper + upper.conj().T + np.diag(np.diag(A).real)


def system(kappa, seed, column_shifts=True):
    """Exact A and b as the correlator holds them, with uneven column powers."""
    rng = np.random.default_rng(seed)
    M = model.cond_matrix(kappa, seed)
    shifts = rng.integers(0, 7, N) if column_shifts else np.zeros(N, int)
    d = 2.0 ** -shifts
    A = integer_hermitian(ACC_SCALE * d[:, None] * M * d[None, :])
    x = (rng.standard_normal(N) + 1j * rng.standard_normal(N)) * 0.05 / d
    b = A @ x
    return A, np.round(b.real) + 1j * np.round(b.imag)


def review_system():
    A = integer_hermitian(ACC_SCALE * model.review_matrix())
    b = np.zeros(N, complex)
    b[0], b[1], b[5] = 2.0 ** 30, -2.0 ** 30, 3 * 2.0 ** 40
    return A, b


def masked_system(seed):
    """Two masked tables: rows and columns 6..11 as the correlator leaves them."""
    A, b = system(1e2, seed)
    for col in range(6, 12):
        A[col, :] = 0
        A[:, col] = 0
        A[col, col] = MASKED_DIAG
        b[col] = 0
    return A, b


def random_coef(rng):
    coef = rng.integers(-60000, 60001, N) + 1j * rng.integers(-60000, 60001, N)
    coef[0] = 16384
    return coef


def to_twos(value, width):
    value = int(value)
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise ValueError("value out of range")
    return value & ((1 << width) - 1)


def acc_words(A, b):
    words = []
    for row in range(N):
        for col in range(row, N):
            words.append(A[row, col])
    words.extend(b)
    out = []
    for value in words:
        part_i = to_twos(value.real, FIELD)
        part_q = to_twos(value.imag, FIELD)
        out.append("%024x%024x" % (part_q, part_i))
    return out


def coef_hex(coef):
    word = 0
    for column, value in enumerate(coef):
        word |= ((to_twos(value.imag, COEF_W) << COEF_W) | to_twos(value.real, COEF_W)) << (2 * COEF_W * column)
    return "%0216x" % word


def make_cases(seed):
    rng = np.random.default_rng(seed)
    cases = []

    def add(name, A, b, loading, steps=0, expect_fail=False, first_check=True, thresh=0,
            target=False, refined=0):
        cases.append(dict(name=name, A=A, b=b, loading=loading, mu=int(rng.integers(4096, 32769)),
                          steps=steps, coef=random_coef(rng), expect_fail=expect_fail,
                          first_check=first_check, thresh=thresh, target=target, refined=refined))

    for number in range(3):
        add("kappa 1e2 #%d" % number, *system(1e2, 10 + number), loading=number)
    for number in range(3):
        add("kappa 1e4 #%d" % number, *system(1e4, 20 + number), loading=number)
    add("masked tables", *masked_system(30), loading=2)
    add("review matrix, loading 16", *review_system(), loading=16)
    add("kappa 1e6, loading 64, 4 steps", *system(1e6, 40), loading=64, steps=4, first_check=False)
    add("kappa 1e4, 1 step", *system(1e4, 41), loading=1, steps=1)
    add("kappa 1e2, 1 step", *system(1e2, 42), loading=0, steps=1)
    zero = np.zeros((N, N), complex)
    add("all zero", zero, np.zeros(N, complex), loading=8, expect_fail=True)
    add("review matrix, no loading", *review_system(), loading=0, expect_fail=None, first_check=False)
    negative = system(1e2, 50)[0]
    negative[3, 3] = -negative[3, 3]
    add("negative diagonal", negative, np.ones(N, complex), loading=4, expect_fail=True)
    add("mu full scale", *system(1e2, 51), loading=0)
    cases[-1]["mu"] = 32768

    # Refinement at zero refined loading against the unloaded float64 solution
    for number, kappa in enumerate((1e2, 1e4, 1e6)):
        for steps in (12, 20):
            add("kappa %g, %d steps" % (kappa, steps), *system(kappa, 60 + number), loading=4,
                steps=steps, first_check=False, target=True)

    # Same systems at the reset loadings, against the float64 solution of the loaded system
    for number, kappa in enumerate((1e2, 1e4, 1e6)):
        add("kappa %g, 12 steps, reset loadings" % kappa, *system(kappa, 60 + number),
            loading=RST_LOADING, steps=12, first_check=False, refined=model.RST_REFINED_LOADING)
    add("kappa 1e6, 12 steps, loading 4, reset refined loading", *system(1e6, 62), loading=4,
        steps=12, first_check=False, refined=model.RST_REFINED_LOADING)
    add("kappa 1e6, 12 steps, loading 2, refined loading 64", *system(1e6, 65), loading=2,
        steps=12, first_check=False, refined=64)
    add("kappa 1e6, 20 steps, masked tables", *masked_system(63), loading=4, steps=20,
        first_check=False, target=True)
    A, b = system(1e6, 64)
    add("kappa 1e6, 20 steps, early exit at 2^-24", A, b, loading=4, steps=20, first_check=False,
        thresh=1 << 8)
    return cases


def write_stim(path, cases):
    with open(path, "w") as handle:
        handle.write("%d\n" % len(cases))
        for case in cases:
            handle.write("%d %d %d %d %d\n" % (case["loading"], case["refined"], case["mu"], case["steps"],
                                               case["thresh"]))
            handle.write(coef_hex(case["coef"]) + "\n")
            for word in acc_words(case["A"], case["b"]):
                handle.write(word + "\n")


# Build and run

def build(sources, build_dir):
    binary = verilator_build(ROOT, build_dir, "tb_sbd_solver", sources)
    if binary is None:
        raise SystemExit("build failed, see %s" % os.path.join(build_dir, "build.log"))
    return binary


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def parse_log(path):
    runs, sols, coefs, vecs, loads, timeouts = {}, {}, {}, {}, {}, set()
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            number = int(fields[1])
            if fields[0] == "D":
                runs[number] = dict(cycles=int(fields[2]), fail=int(fields[3]), requests=int(fields[4]),
                                    unrefined=int(fields[5]))
            elif fields[0] == "S":
                word = int(fields[3], 16)
                sols.setdefault(number, {})[int(fields[2])] = (
                    signed(word & ((1 << 28) - 1), 28), signed((word >> 28) & ((1 << 28) - 1), 28),
                    (word >> 56) & 63)
            elif fields[0] == "C":
                word = int(fields[2], 16)
                coefs[number] = [complex(signed((word >> (36 * j)) & 0x3FFFF, 18),
                                         signed((word >> (36 * j + 18)) & 0x3FFFF, 18)) for j in range(N)]
            elif fields[0] == "V":
                request, op, frac, index = (int(v) for v in fields[2:6])
                word = int(fields[6], 16)
                vecs.setdefault(number, {}).setdefault(request, {})[index] = (
                    op, frac, signed(word & ((1 << 35) - 1), 35), signed(word >> 35, 35))
            elif fields[0] == "L":
                request, index = int(fields[2]), int(fields[3])
                loads.setdefault(number, {}).setdefault(request, {})[index] = (
                    signed(int(fields[5], 16), LOADED_W), signed(int(fields[4], 16), LOADED_W))
            elif fields[0] == "O":
                runs[number]["vec_issues"] = int(fields[2])
                runs[number]["vec_hazards"] = int(fields[3])
            elif fields[0] == "T":
                timeouts.add(number)
    return runs, sols, coefs, vecs, loads, timeouts


# Checks

def exact_value(sol):
    """Read-back entry as (I, Q, E): value = mantissa 2^-E."""
    return complex(sol[0] * 2.0 ** -sol[2], sol[1] * 2.0 ** -sol[2])


def pending_exact(c, mant, exponent, mu):
    """floor(c - mu mant 2^-(E+1) + 1/2), saturated, in integers."""
    num = c * (1 << (exponent + 1)) - mu * mant + (1 << exponent)
    return int(np.clip(num >> (exponent + 1), -(1 << 17), (1 << 17) - 1))


def quantised_reference(A, b, loading):
    """float64 solution of the 18-bit scaled system the solver factors."""
    s = model.diagonal_scale(A)
    M = s[:, None] * A * s[None, :]
    Mq = (np.round(M.real * 2 ** 15) + 1j * np.round(M.imag * 2 ** 15)) * 2.0 ** -15
    Mq = Mq + loading * 2.0 ** -15 * np.eye(N)
    return s * scipy.linalg.solve(Mq, s * b, assume_a="her")


def rel_err(got, want):
    return np.linalg.norm(got - want) / np.linalg.norm(want)


def check_loaded(case, vecs, loads):
    """Loaded correlator results of every request, exact against the model."""
    A, b = case["A"], case["b"]
    shifts = model.column_shifts(A)
    checked = mismatches = 0
    for request, vector in sorted(vecs.items()):
        if len(vector) != N or len(loads.get(request, {})) != N:
            return ["request %d: %d vector entries, %d loaded results"
                    % (request, len(vector), len(loads.get(request, {})))], 0
        op, frac = vector[0][0], vector[0][1]
        V = [complex(vector[j][2], vector[j][3]) for j in range(N)]
        if op == 2:
            want = model.loaded_residual(A, b, V, frac, case["refined"], shifts)
        else:
            want = model.loaded_product(A, V, case["refined"], shifts)
        for j in range(N):
            checked += 1
            if tuple(loads[request][j]) != tuple(want[j]):
                mismatches += 1
    if not vecs:
        return ["no correlator request"], 0
    return (["%d of %d loaded results differ from the model" % (mismatches, checked)]
            if mismatches else []), checked


def check_case(case, run, sols, coef_pending, vecs, loads):
    errors, notes = [], []
    if run is None:
        return ["no done"], notes
    # The operand port of the vector file reads in the issue cycle
    if "vec_issues" not in run:
        errors.append("no operand count")
    elif run["vec_hazards"]:
        errors.append("%d vector operands issued with a file write or a block change before their "
                      "operand stage" % run["vec_hazards"])
    elif not run["fail"] and not run["vec_issues"]:
        errors.append("no vector operand issued")
    if run["fail"] and any(sols.get(32 + j, (0, 0, 0)) != (0, 0, 0) for j in range(N)):
        errors.append("x0 not cleared after pivot_fail")
    if run["fail"] and any(sols.get(j, (0, 0, 0)) != (0, 0, 0) for j in range(N)):
        errors.append("dc not cleared after pivot_fail")
    if case["expect_fail"]:
        if not run["fail"]:
            errors.append("pivot_fail expected")
        return errors, notes
    if case["expect_fail"] is None and run["fail"]:
        notes.append("pivot_fail (the rounded matrix is singular)")
        return errors, notes
    if run["fail"]:
        return ["unexpected pivot_fail"], notes
    A, b, loading, steps = case["A"], case["b"], case["loading"], case["steps"]
    first_cycles = run["cycles"] if not steps else None
    if not steps and run["cycles"] > MAX_SOLVE_CYCLES:
        errors.append("took %d cycles" % run["cycles"])

    dc = np.array([exact_value(sols[j]) for j in range(N)])
    x0 = np.array([exact_value(sols[32 + j]) for j in range(N)])
    ref = model.solve_reference(A, b, loading)
    err = rel_err(x0, ref)
    err_q = rel_err(x0, quantised_reference(A, b, loading))
    unloaded = scipy.linalg.solve(A, b, assume_a="her") if np.linalg.cond(A) < 1e12 else None
    note = "first solve %.1f dB (2^%.1f) vs loaded float64, 2^%.1f vs 18-bit system" % (
        20 * math.log10(err), math.log2(err), math.log2(err_q))
    if unloaded is not None:
        note += ", %.1f dB vs unloaded" % (20 * math.log10(rel_err(x0, unloaded)))
    notes.append(note + ", %d cycles" % run["cycles"])
    scale = model.diagonal_scale(A)
    loaded = scale[:, None] * np.asarray(A, complex) * scale[None, :] + loading * 2.0 ** -15 * np.eye(N)
    limit = np.linalg.cond(loaded) * 2.0 ** -15
    if case["first_check"] and err > limit:
        errors.append("first solve error 2^%.1f above kappa*2^-15 = 2^%.1f"
                      % (math.log2(err), math.log2(limit)))
    if not steps:
        if not np.array_equal(dc, x0):
            errors.append("dc differs from x0 without refinement")
        if run["unrefined"] != 0:
            errors.append("unrefined_err %d without refinement" % run["unrefined"])
    else:
        # Zero refined loading converges to A x = b, otherwise to the loaded system
        if case["refined"]:
            goal, label = model.refined_reference(A, b, case["refined"]), \
                "loaded float64 (refined loading %d)" % case["refined"]
        else:
            goal, label = unloaded, "unloaded float64"
        refined_db = 20 * math.log10(rel_err(dc, goal))
        unrefined_db = 20 * math.log10(rel_err(x0, goal))
        notes.append("refined %.1f dB, unrefined %.1f dB vs %s (%d steps, %d requests)"
                     % (refined_db, unrefined_db, label, steps, run["requests"]))
        if case["target"] and refined_db > REFINED_TARGET_DB:
            errors.append("refined error %.1f dB above the %.0f dB target" % (refined_db, REFINED_TARGET_DB))
        if not case["target"] and refined_db > unrefined_db:
            errors.append("refinement made the solution worse")
        if case["thresh"]:
            if not 1 < run["requests"] < steps + 1:
                errors.append("no early exit: %d requests" % run["requests"])
        elif run["requests"] != steps + 1:
            errors.append("%d correlator requests for %d steps" % (run["requests"], steps))
        # Unrefined error register against the read-back solutions
        want = min(rel_err(x0, dc), (ERR_SCALE - 1) / ERR_SCALE) * ERR_SCALE
        got = run["unrefined"]
        notes.append("unrefined_err %d, %.1f from the read-back solutions" % (got, want))
        if abs(got - want) > max(2.0, 0.002 * want):
            errors.append("unrefined_err %d, want %.1f" % (got, want))

    # Damped update from the read-back dc
    for j in range(N):
        mant_i, mant_q, exponent = sols[j]
        want = complex(pending_exact(int(case["coef"][j].real), mant_i, exponent, case["mu"]),
                       pending_exact(int(case["coef"][j].imag), mant_q, exponent, case["mu"]))
        if coef_pending[j] != want:
            errors.append("coef %d: got %s, want %s" % (j, coef_pending[j], want))
            break

    # Loaded results of every correlator request, bit for bit
    if case["steps"]:
        loaded_errors, checked = check_loaded(case, vecs, loads)
        errors.extend(loaded_errors)
        notes.append("%d loaded correlator results checked exactly" % checked)

    # First correlator request: exact residual of x0
    if case["steps"]:
        first = vecs.get(1, {})
        if len(first) != N:
            errors.append("no residual request")
            return errors, notes
        op, frac = first[0][0], first[0][1]
        if op != 2:
            errors.append("correlator op %d" % op)
        V = []
        for j in range(N):
            _, _, v_i, v_q = first[j]
            mant_i, mant_q, exponent = sols[32 + j]
            for got, mant in ((v_i, mant_i), (v_q, mant_q)):
                shift = frac - exponent
                want = mant << shift if shift >= 0 else (mant + (1 << (-shift - 1))) >> -shift
                if got != want:
                    errors.append("V_%d = %d, want %d for F = %d" % (j, got, want, frac))
            V.append((v_i, v_q))
        # Exact residual the correlator returns
        Ai = [[(int(A[i, j].real), int(A[i, j].imag)) for j in range(N)] for i in range(N)]
        res2 = ref2 = 0
        for i in range(N):
            r_i = int(b[i].real) << frac
            r_q = int(b[i].imag) << frac
            ref2 += r_i * r_i + r_q * r_q
            for j in range(N):
                a_i, a_q = Ai[i][j]
                r_i -= a_i * V[j][0] - a_q * V[j][1]
                r_q -= a_i * V[j][1] + a_q * V[j][0]
            res2 += r_i * r_i + r_q * r_q
        notes.append("exact residual of x0: %.1f dB of |b| (F = %d)" % (
            10 * math.log10(max(res2, 1) / ref2), frac))
    return errors, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="folder of the RTL under test")
    parser.add_argument("--build", help="build folder")
    parser.add_argument("--macros", action="store_true",
                        help="build from the ASAP7 macro build with the macro models")
    args = parser.parse_args()
    args.build = args.build or (BUILD_MACROS if args.macros else BUILD)
    os.makedirs(args.build, exist_ok=True)

    sources = [os.path.join(args.rtl, name) for name in RTL]
    sources += [os.path.join(ROOT, "dv", "checkers", "sbd_solver_checker.sv"),
                os.path.join(HERE, "tb_sbd_solver.sv")]
    if args.macros:
        sources += macro_sources(ROOT)
    cases = make_cases(args.seed)
    stim = os.path.join(args.build, "stim.txt")
    log = os.path.join(args.build, "results.txt")
    write_stim(stim, cases)
    binary = build(sources, args.build)
    result = subprocess.run([binary, "+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed,
                             "+stim=" + stim, "+out=" + log], capture_output=True, text=True,
                            cwd=args.build)
    passed = failed = 0
    first_solve = 0
    step_cycles = []
    if result.returncode != 0 or "%Error" in result.stdout + result.stderr:
        print("simulation failed:\n" + result.stdout[-3000:] + result.stderr[-3000:])
        failed += 1

    runs, sols, coefs, vecs, loads, timeouts = (parse_log(log) if os.path.exists(log)
                                                else ({}, {}, {}, {}, {}, set()))
    for number, case in enumerate(cases):
        if number in timeouts:
            errors, notes = ["timed out"], []
        else:
            errors, notes = check_case(case, runs.get(number), sols.get(number, {}),
                                       coefs.get(number), vecs.get(number, {}), loads.get(number, {}))
            run = runs.get(number)
            if run and case["steps"] >= 12 and not case["thresh"] and not run["fail"]:
                step_cycles.append((run["cycles"] - first_solve, max(run["requests"] - 1, 1), case["name"]))
            elif run and not case["steps"] and not run["fail"] and not case["expect_fail"]:
                first_solve = max(first_solve, run["cycles"])
        print("%-4s %s" % ("ok" if not errors else "FAIL", case["name"]))
        for line in notes + errors:
            print("     " + line)
        if errors:
            failed += 1
        else:
            passed += 1
    # Refinement step budget, cycles after the first solve per conjugate-gradient step
    if step_cycles:
        worst = max(cycles / count for cycles, count, _ in step_cycles)
        # A known failure, listed in the README: it is reported and must not pass unnoticed
        known = "step_budget" in KNOWN_FAILURES
        verdict = "ok" if worst <= STEP_BUDGET else ("XFAIL" if known else "FAIL")
        if known and worst <= STEP_BUDGET:
            verdict = "XPASS"
        print("%-4s refinement step budget" % verdict)
        print("     %.0f cycles per step at worst (budget %d), first solve %d cycles"
              % (worst, STEP_BUDGET, first_solve))
        if verdict == "ok":
            passed += 1
        elif verdict in ("FAIL", "XPASS"):
            failed += 1
    else:
        # No refined run to time is a failed check, not a skipped one
        print("FAIL refinement step budget")
        print("     no run of 12 or more steps finished")
        failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
