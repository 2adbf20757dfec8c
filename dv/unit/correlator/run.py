#!/usr/bin/env python3
"""Build and run the sbd_correlator unit bench, and check every readback against the
adaptation model and exact integer products."""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.join(ROOT, "dv", "unit", "correlator")
BUILD = os.path.join(ROOT, "build", "correlator")
BUILD_MACROS = os.path.join(ROOT, "build", "correlator_asap7")
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]

import sbd_adapt_model as model  # noqa: E402
from run import macro_sources, verilator_build  # noqa: E402

RTL = ["sbd_ram_1r1w.v", "sbd_isqrt.v", "sbd_corr_schedule.v", "sbd_corr_tree.v",
       "sbd_corr_lane.v", "sbd_corr_basis.v", "sbd_correlator.v"]
CHECKERS = ["sbd_correlator_checker.sv"]
TOP = "tb_sbd_correlator"

COLUMNS = 24
FIRST_N = 5
WINDOW_FIRST = 8
FULL_LAST = 7687
VERIFY_PAIRS = 4096
PART18 = 1 << 17
PART16 = 1 << 15
VEC_W = 35
RES_W = 96
RES_MASK = (1 << RES_W) - 1
ADDR_B, ADDR_EE, ADDR_EZ, ADDR_STEADY = 300, 324, 325, 326
GRAM_BUDGET = 169_200
# Two cycles a pair, then the test of the last segment
VERIFY_BUDGET = 2 * VERIFY_PAIRS + 400
RST_STEADY_RHO = model.RST_STEADY_RHO
PRODUCT_BUDGET = 1400

RESET_TAPS = 0x76543210


def taps_word(pairs):
    return sum(((l << 2) | m) << (4 * t) for t, (m, l) in enumerate(pairs))


TAP_SETS = [
    RESET_TAPS,
    taps_word([(0, 0), (0, 1), (0, 2), (0, 3), (0, 0), (1, 0), (1, 0), (2, 3)]),
    taps_word([(1, 2), (1, 2), (3, 0), (3, 1), (3, 0), (2, 2), (0, 1), (1, 3)]),
    taps_word([(2, 0)] * 4 + [(2, 1)] * 4),
    0x00000000,
]


# Stimulus

def random_parts(rng, half, size, full_scale):
    values = rng.integers(-half, half, size)
    if full_scale:
        # Every fourth value sits on a rail
        rails = rng.random(size) < 0.25
        values = np.where(rails, rng.choice([-half, half - 1], size), values)
    return values


def random_stream(rng, last, full_scale):
    """z and ytilde for n = 0 .. last; n < FIRST_N is never streamed."""
    size = last + 1
    z = model.cplx(random_parts(rng, PART16, size, full_scale), random_parts(rng, PART16, size, full_scale))
    if full_scale:
        y = model.cplx(random_parts(rng, PART18, size, True), random_parts(rng, PART18, size, True))
    else:
        # Feedback near z with a mild compression, as after alignment
        scale = rng.uniform(0.7, 1.3)
        y = np.round(z * scale + rng.normal(0, 300, size) + 1j * rng.normal(0, 300, size))
        y = model.cplx(model.clamp18(y.real), model.clamp18(y.imag))
    return z, y


def random_coef(rng, small):
    half = 3000 if small else PART18
    coef = model.cplx(rng.integers(-half, half, COLUMNS), rng.integers(-half, half, COLUMNS))
    if small:
        coef[0] = 16384 + 1j * rng.integers(-500, 500)
    return coef


def random_vector(rng):
    half = 1 << (VEC_W - 1)
    parts = rng.integers(-half, half, (2, COLUMNS))
    parts[:, rng.integers(0, COLUMNS)] = [-half, half - 1]
    return parts


def hex_pair(z, y):
    zI, zQ = model.parts(z)
    yI, yQ = model.parts(y)
    return "%08x %09x" % (((int(zQ) & 0xFFFF) << 16) | (int(zI) & 0xFFFF),
                          ((int(yQ) & 0x3FFFF) << 18) | (int(yI) & 0x3FFFF))


def coef_hex(coef):
    cI, cQ = model.parts(coef)
    word = 0
    for column in range(COLUMNS):
        word |= (((int(cQ[column]) & 0x3FFFF) << 18) | (int(cI[column]) & 0x3FFFF)) << (36 * column)
    return "%0216x" % word


def vector_hex(vector, column):
    mask = (1 << VEC_W) - 1
    return "%018x" % (((int(vector[1, column]) & mask) << VEC_W) | (int(vector[0, column]) & mask))


# Expected values

def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gram_expect(z, y, taps, coef):
    u = model.basis(y, taps)
    A, b, Ee, Ez = model.accumulate(u, z, coef, window=slice(WINDOW_FIRST, len(y)), taps=taps)
    AI, AQ = model.parts(A)
    bI, bQ = model.parts(b)
    entries = {}
    address = 0
    for i in range(COLUMNS):
        for j in range(i, COLUMNS):
            entries[address] = (int(AI[i, j]), int(AQ[i, j]))
            address += 1
    for i in range(COLUMNS):
        entries[ADDR_B + i] = (int(bI[i]), int(bQ[i]))
    entries[ADDR_EE] = (Ee, 0)
    entries[ADDR_EZ] = (Ez, 0)
    return entries, (AI, AQ, bI, bQ)


def product_expect(gram, taps, vector, frac, residual):
    AI, AQ, bI, bQ = gram
    masked = model.masked_columns(taps)
    results = {}
    for i in range(COLUMNS):
        re = im = 0
        if not masked[i]:
            for j in range(COLUMNS):
                ar, ai = int(AI[i, j]), int(AQ[i, j])
                vr, vi = int(vector[0, j]), int(vector[1, j])
                re += ar * vr - ai * vi
                im += ar * vi + ai * vr
            if residual:
                re = (int(bI[i]) << frac) - re
                im = (int(bQ[i]) << frac) - im
        results[i] = (signed(re, RES_W), signed(im, RES_W))
    return results


# Build and run

def build(sources, build_dir):
    binary = verilator_build(ROOT, build_dir, TOP, sources)
    if binary is None:
        raise SystemExit("build failed, see %s" % os.path.join(build_dir, "build.log"))
    return binary


def make_cases(seed, short_last, full):
    rng = np.random.default_rng(seed)
    cases = []

    def gram_case(last, taps, full_scale, small_coef, rots):
        z, y = random_stream(rng, last, full_scale)
        coef = random_coef(rng, small_coef)
        for rot in rots:
            cases.append(dict(kind="G", rot=rot, stall=int(rng.integers(0, 60)), taps=taps,
                              coef=coef, z=z, y=y))
            for residual in (False, True):
                for frac in (0, 17, 30) if residual else (0,):
                    cases.append(dict(kind="R" if residual else "Q", rot=int(rng.integers(0, 16)),
                                      frac=frac, vector=random_vector(rng), taps=taps))

    if full:
        gram_case(FULL_LAST, RESET_TAPS, False, True, [0, 11])
    for number, taps in enumerate(TAP_SETS):
        gram_case(short_last + number, taps, number % 2 == 0, number % 2 == 1,
                  [int(r) for r in rng.choice(16, 2, replace=False)])
    gram_case(short_last, int(rng.integers(0, 1 << 32)), True, False, [int(rng.integers(0, 16))])

    def verify_case(x, y, rho, rot=None):
        stall = int(rng.integers(0, 40)) if len(cases) % 2 else 0
        cases.append(dict(kind="V", rot=int(rng.integers(0, 16)) if rot is None else rot,
                          stall=stall, taps=0, rho=rho,
                          coef=np.zeros(COLUMNS, complex), z=x, y=y))

    # Unrelated full-scale pairs, with the check at its reset threshold and off
    for rot, rho in ((0, RST_STEADY_RHO), (9, 0)):
        x = model.cplx(random_parts(rng, PART16, VERIFY_PAIRS, True), random_parts(rng, PART16, VERIFY_PAIRS, True))
        y = model.cplx(random_parts(rng, PART18, VERIFY_PAIRS, True), random_parts(rng, PART18, VERIFY_PAIRS, True))
        verify_case(x, y, rho, rot)

    # Feedback close to x: steady, a gain step in one segment, and the
    # threshold on either side of the largest segment ratio
    x = model.cplx(random_parts(rng, PART16, VERIFY_PAIRS, False), random_parts(rng, PART16, VERIFY_PAIRS, False))
    noise = rng.normal(0, 200, VERIFY_PAIRS) + 1j * rng.normal(0, 200, VERIFY_PAIRS)
    steady = np.round(x * 1.02 + noise)
    stepped = steady.copy()
    stepped[1500:1700] = np.round(stepped[1500:1700] * 0.89)
    for y in (steady, stepped):
        y = model.cplx(model.clamp18(y.real), model.clamp18(y.imag))
        verify_case(x, y, RST_STEADY_RHO)
        g, X = model.steadiness_sums(y, x)
        edge = int(model.steadiness_ratio(g, X) * 2 ** 16)
        verify_case(x, y, edge)
        verify_case(x, y, edge + 1)
    return cases


def write_stim(path, cases):
    with open(path, "w") as handle:
        for case in cases:
            if case["kind"] in "GV":
                first = FIRST_N if case["kind"] == "G" else 0
                count = len(case["z"]) - first
                handle.write("%s %d %d %08x %s %d %04x\n" % (
                    case["kind"], case["rot"], case["stall"], case["taps"], coef_hex(case["coef"]),
                    count, case.get("rho", 0)))
                for n in range(first, len(case["z"])):
                    handle.write(hex_pair(case["z"][n], case["y"][n]) + "\n")
            else:
                handle.write("%s %d %d %d\n" % (case["kind"], case["rot"], case["frac"], COLUMNS))
                for column in range(COLUMNS):
                    handle.write(vector_hex(case["vector"], column) + "\n")


HOLD_ERRORS = []


def parse(path):
    reads, cycles, timeouts = {}, {}, []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "R":
                case, addr = int(fields[1]), int(fields[2])
                reads.setdefault(case, {})[addr] = (signed(int(fields[4], 16), RES_W),
                                                     signed(int(fields[3], 16), RES_W))
            elif fields[0] == "D":
                cycles[int(fields[1])] = int(fields[2])
            elif fields[0] == "T":
                timeouts.append(int(fields[1]))
            elif fields[0] == "H":
                HOLD_ERRORS.append((int(fields[1]), int(fields[2])))
    return reads, cycles, timeouts


def check(cases, reads, cycles, timeouts):
    passed = failed = 0
    gram = None
    verdicts = {False: 0, True: 0}
    gram_reads = {}

    def verdict(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print("FAIL " + text)

    for number, case in enumerate(cases):
        kind = case["kind"]
        if number in timeouts or number not in cycles:
            verdict(False, "case %d (%s): no done" % (number, kind))
            break
        got = reads.get(number, {})
        if kind == "G":
            expect, gram = gram_expect(case["z"], case["y"], case["taps"], case["coef"])
            budget = GRAM_BUDGET * (len(case["z"]) - FIRST_N) // (FULL_LAST + 1 - FIRST_N) + 200
            key = (case["taps"], len(case["z"]))
        elif kind == "V":
            E, X = model.verify_error(case["y"], case["z"])
            g, Xk = model.steadiness_sums(case["y"], case["z"])
            unsteady = model.unsteady(g, Xk, case["rho"])
            expect = {ADDR_EE: (E, 0), ADDR_EZ: (X, 0), ADDR_STEADY: (int(unsteady), 0)}
            # The bench withholds a pair with the stall probability in each cycle
            budget = VERIFY_BUDGET + 2 * VERIFY_PAIRS * case["stall"] // (100 - case["stall"])
            verdicts[unsteady] += 1
        else:
            expect = product_expect(gram, case["taps"], case["vector"], case["frac"], kind == "R")
            expect = {384 + i: value for i, value in expect.items()}
            budget = PRODUCT_BUDGET
        wrong = [a for a in expect if got.get(a) != expect[a]]
        verdict(not wrong, "case %d (%s rot %d): %d of %d readbacks differ, first at %s: got %s, want %s" % (
            number, kind, case["rot"], len(wrong), len(expect), wrong[0] if wrong else None,
            got.get(wrong[0]) if wrong else None, expect[wrong[0]] if wrong else None))
        verdict(cycles[number] <= budget, "case %d (%s): %d cycles, budget %d" % (
            number, kind, cycles[number], budget))
        if kind == "G":
            # Every rotation gives the same bits
            if key in gram_reads:
                verdict(gram_reads[key] == got, "case %d: readback differs between rotations" % number)
            gram_reads[key] = got
    # The VERIFY cases must meet both verdicts, or the steadiness compare is not exercised
    if verdicts[False] == 0 or verdicts[True] == 0:
        failed += 1
        print("FAIL VERIFY cases expect %d steady and %d unsteady passes" % (verdicts[False],
                                                                            verdicts[True]))
    else:
        passed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--short", type=int, default=80, help="last n of the short windows")
    parser.add_argument("--no-full", action="store_true", help="skip the full 7,680-sample window")
    parser.add_argument("--macros", action="store_true",
                        help="build from the ASAP7 macro build with the macro models")
    args = parser.parse_args()
    folder = BUILD_MACROS if args.macros else BUILD

    os.makedirs(folder, exist_ok=True)
    sources = [os.path.join(ROOT, "dv", "checkers", name) for name in CHECKERS]
    sources += [os.path.join(ROOT, "rtl", name) for name in RTL]
    sources.append(os.path.join(HERE, TOP + ".sv"))
    if args.macros:
        sources += macro_sources(ROOT)
    binary = build(sources, folder)

    cases = make_cases(args.seed, args.short, not args.no_full)
    stim = os.path.join(folder, "stim.txt")
    out = os.path.join(folder, "out.txt")
    write_stim(stim, cases)
    result = subprocess.run([binary, "+stim=" + stim, "+out=" + out, "+verilator+seed+%d" % args.seed,
                             "+verilator+rand+reset+2"], capture_output=True, text=True, cwd=folder)
    with open(os.path.join(folder, "sim.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)

    passed, failed = check(cases, *parse(out))
    if HOLD_ERRORS:
        failed += 1
        print("FAIL read data changed without a read: case %d address %d" % HOLD_ERRORS[0])
    else:
        passed += 1
    errors = [line for line in (result.stdout + result.stderr).splitlines()
              if "%Error" in line or "Assertion failed" in line or "%Fatal" in line]
    for line in errors[:10]:
        print(line)
    if result.returncode != 0 or errors:
        failed += 1
        print("FAIL simulator exit %d with %d assertion or error lines" % (result.returncode, len(errors)))
    else:
        passed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
