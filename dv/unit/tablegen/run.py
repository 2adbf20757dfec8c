#!/usr/bin/env python3
"""Build and run the sbd_tablegen and sbd_rsqrt unit benches, and check every table write
against the adaptation model."""
import argparse
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.join(ROOT, "dv", "unit", "tablegen")
BUILD = os.path.join(ROOT, "build", "tablegen")
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]

import sbd_adapt_model as model  # noqa: E402
from run import verilator_build  # noqa: E402

RTL = ["sbd_sqrt_rom.v", "sbd_rsqrt_seed.v", "sbd_rsqrt.v", "sbd_tablegen_terms.v",
       "sbd_tablegen_norm.v", "sbd_tablegen_clamp.v", "sbd_tablegen.v"]
TABLES = 8
ENTRIES = 64
POINTS = 65
COLUMNS = 24
COEF_W = 18
GAIN_MAX = 32767
MAX_RUN = 2000
CLAMP_TOLERANCE = 2.0

KIND_RUN, KIND_RESET, KIND_RESTART = 0, 1, 2


# Stimulus

def taps_word(pairs):
    return sum(((l << 2) | m) << (4 * t) for t, (m, l) in enumerate(pairs))


def tap_sets(rng):
    """Fixed tap sets with shared data taps and repeated pairs, then random words."""
    fixed = [
        0x76543210,
        0x00000000,
        taps_word([(0, 0), (0, 1), (0, 2), (0, 3), (0, 0), (1, 0), (1, 0), (2, 3)]),
        taps_word([(1, 2), (1, 2), (3, 0), (3, 1), (3, 0), (2, 2), (0, 1), (1, 3)]),
        taps_word([(2, 0)] * 4 + [(2, 1)] * 4),
    ]
    while True:
        for word in fixed:
            yield word
        for _ in range(3):
            yield int(rng.integers(0, 1 << 32))


def random_coef(rng, scale):
    parts = rng.integers(-scale, scale + 1, (2, COLUMNS))
    # Order 0 of table 0 near unity, as after an adaptation
    if rng.random() < 0.5:
        parts[0, 0] = 16384 + rng.integers(-2000, 2001)
    lim = (1 << (COEF_W - 1)) - 1
    parts = np.clip(parts, -lim - 1, lim)
    return parts[0] + 1j * parts[1]


def limit_for(rng, coef, taps, shift):
    """A limit between the median and the largest |G|, so that some points clamp."""
    G, _, _, _ = model.tablegen(coef, taps, shift, 1 << 20)
    mags = np.abs(G[np.abs(G) > 0])
    if mags.size == 0:
        return int(rng.integers(1, GAIN_MAX + 1))
    limit = np.quantile(mags, rng.uniform(0.5, 0.97))
    return int(np.clip(round(limit), 1, GAIN_MAX))


def make_cases(seed, count):
    rng = np.random.default_rng(seed)
    taps_iter = tap_sets(rng)
    scales = [2000, 16384, 60000, (1 << 17) - 1]
    cases = []

    # Identity tables on the reset taps, nothing clamped
    for shift in range(8):
        coef = np.zeros(COLUMNS, complex)
        coef[0] = 16384
        cases.append(dict(kind=KIND_RUN, coef=coef, taps=0x76543210, shift=shift, limit=GAIN_MAX))

    for number in range(count):
        shift = number % 8
        coef = random_coef(rng, scales[number % len(scales)])
        taps = next(taps_iter)
        if number % 11 == 5:
            limit = 0
        elif number % 11 == 7:
            limit = GAIN_MAX
        elif number % 11 == 9:
            limit = int(rng.integers(GAIN_MAX + 1, 1 << 16))
        else:
            limit = limit_for(rng, coef, taps, shift)
        cases.append(dict(kind=KIND_RUN, coef=coef, taps=taps, shift=shift, limit=limit))

    # A run aborted by reset and runs that see start again while busy
    for kind, event_at in ((KIND_RESET, 777), (KIND_RESTART, 5), (KIND_RESET, 30), (KIND_RESTART, 600)):
        coef = random_coef(rng, 16384)
        taps = next(taps_iter)
        shift = int(rng.integers(0, 8))
        cases.append(dict(kind=kind, coef=coef, taps=taps, shift=shift,
                          limit=limit_for(rng, coef, taps, shift), event_at=event_at))

    for case in cases:
        case["idle"] = int(rng.integers(0, 6))
        case.setdefault("event_at", 0)
    return cases


def coef_hex(coef):
    mask = (1 << COEF_W) - 1
    word = 0
    for column, value in enumerate(coef):
        part_i = int(value.real) & mask
        part_q = int(value.imag) & mask
        word |= ((part_q << COEF_W) | part_i) << (2 * COEF_W * column)
    return "%0216x" % word


def write_stim(path, cases):
    with open(path, "w") as handle:
        for case in cases:
            handle.write("%d %d %d %s %08x %x %04x\n" % (
                case["kind"], case["idle"], case["event_at"], coef_hex(case["coef"]),
                case["taps"], case["shift"], case["limit"]))


# Build and run

def build(top, sources, folder):
    binary = verilator_build(ROOT, folder, top, ["-I" + os.path.dirname(sources[0])] + sources)
    if binary is None:
        raise SystemExit("build of %s failed, see %s" % (top, os.path.join(folder, "build.log")))
    return binary


def simulate(binary, args, seed):
    cmd = [binary, "+verilator+rand+reset+2", "+verilator+seed+%d" % seed] + args
    return subprocess.run(cmd, capture_output=True, text=True, cwd=os.path.dirname(binary))


# Checks

def sat16(value):
    return int(min(max(int(value), -32768), 32767))


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def parse_log(path):
    writes, runs, notes = {}, {}, {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            number = int(fields[1])
            if fields[0] == "W":
                table, entry, data = int(fields[2]), int(fields[3]), int(fields[4], 16)
                word = [signed16((data >> (16 * k)) & 0xFFFF) for k in range(4)]
                writes.setdefault(number, []).append((table, entry, word))
            elif fields[0] == "D":
                runs[number] = (int(fields[2]), int(fields[3]))
            else:
                notes.setdefault(number, []).append(" ".join(fields))
    return writes, runs, notes


def check_point(got, want, clamped, limit):
    """Error text for one written point, or None. Parts beyond 16 bits saturate, which
    only a limit above 32767 lets through."""
    got_i, got_q = got
    if not clamped:
        want_i, want_q = sat16(want.real), sat16(want.imag)
        if (got_i, got_q) != (want_i, want_q):
            return "got %d%+dj, want %d%+dj" % (got_i, got_q, want_i, want_q)
        return None
    if got_i * got_i + got_q * got_q > limit * limit:
        return "clamped %d%+dj above the limit %d" % (got_i, got_q, limit)
    target = limit * want / abs(want)
    target = complex(min(max(target.real, -32768), 32767), min(max(target.imag, -32768), 32767))
    if abs(complex(got_i, got_q) - target) > CLAMP_TOLERANCE:
        return "clamped %d%+dj, want %.2f%+.2fj" % (got_i, got_q, target.real, target.imag)
    return None


def check_case(case, writes, run, notes):
    errors = []
    kind = case["kind"]
    if kind == KIND_RESET:
        if notes != ["A %d" % case["number"]]:
            errors.append("reset case: %s" % notes)
        return errors
    if notes:
        errors += notes
    if run is None:
        return errors + ["no done"]
    cycles, clamp_count = run
    if cycles > MAX_RUN:
        errors.append("run took %d cycles" % cycles)

    G, clamp, _, _ = model.tablegen(case["coef"], case["taps"], case["shift"], case["limit"])
    if clamp_count != int(clamp.sum()):
        errors.append("clamp count %d, model %d" % (clamp_count, clamp.sum()))

    table_rows = {}
    for table, entry, word in writes:
        if (table, entry) in table_rows:
            errors.append("table %d entry %d written twice" % (table, entry))
        table_rows[(table, entry)] = word
    if len(table_rows) != TABLES * ENTRIES:
        errors.append("%d entries written" % len(table_rows))
        return errors

    limit = case["limit"]
    for table in range(TABLES):
        rows = [table_rows[(table, entry)] for entry in range(ENTRIES)]
        for entry, (gain_i, gain_q, slope_i, slope_q) in enumerate(rows):
            where = "table %d entry %d: " % (table, entry)
            error = check_point((gain_i, gain_q), G[table, entry], clamp[table, entry], limit)
            if error:
                errors.append(where + error)

            # Slope to the next written gain, and point 64 through the slope itself
            if entry + 1 < ENTRIES:
                next_i, next_q = rows[entry + 1][:2]
                if (slope_i, slope_q) != (next_i - gain_i, next_q - gain_q):
                    errors.append(where + "slope %d%+dj, want %d%+dj" % (
                        slope_i, slope_q, next_i - gain_i, next_q - gain_q))
                continue
            error = check_point((gain_i + slope_i, gain_q + slope_q), G[table, ENTRIES],
                                clamp[table, ENTRIES], limit)
            if error:
                errors.append("table %d point 64: " % table + error)
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=56, help="random cases")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="folder of the RTL under test")
    parser.add_argument("--build", default=BUILD, help="build folder")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    rtl = [os.path.join(args.rtl, name) for name in RTL]
    checker = os.path.join(ROOT, "dv", "checkers", "sbd_tablegen_checker.sv")
    passed = failed = 0

    # Reciprocal square root on its own
    rsqrt_bin = build("tb_sbd_rsqrt", rtl[1:3] + [os.path.join(HERE, "tb_sbd_rsqrt.sv")],
                      os.path.join(args.build, "rsqrt"))
    result = simulate(rsqrt_bin, [], args.seed)
    summary = [line for line in result.stdout.splitlines() if line.startswith("rsqrt:")]
    print(summary[0] if summary else "rsqrt: no summary")
    if result.returncode == 0 and summary and " 0 bad" in summary[0]:
        passed += 1
    else:
        failed += 1
        print(result.stdout[-2000:] + result.stderr[-2000:])

    # Table generator against the model
    cases = make_cases(args.seed, args.cases)
    for number, case in enumerate(cases):
        case["number"] = number
    stim = os.path.join(args.build, "stim.txt")
    log = os.path.join(args.build, "writes.txt")
    write_stim(stim, cases)
    tablegen_bin = build("tb_sbd_tablegen", rtl + [checker, os.path.join(HERE, "tb_sbd_tablegen.sv")],
                         os.path.join(args.build, "tablegen"))
    result = simulate(tablegen_bin, ["+stim=" + stim, "+out=" + log], args.seed)
    if result.returncode != 0:
        print("simulation failed:\n" + result.stdout[-3000:] + result.stderr[-3000:])
        failed += 1

    writes, runs, notes = parse_log(log) if os.path.exists(log) else ({}, {}, {})
    clamped_cases = 0
    for case in cases:
        number = case["number"]
        errors = check_case(case, writes.get(number, []), runs.get(number), notes.get(number, []))
        if errors:
            failed += 1
            print("case %d (kind %d, taps %08x, shift %d, limit %d): %d errors" % (
                number, case["kind"], case["taps"], case["shift"], case["limit"], len(errors)))
            for error in errors[:8]:
                print("  " + error)
        else:
            passed += 1
            if runs.get(number, (0, 0))[1] > 0:
                clamped_cases += 1

    longest = max((run[0] for run in runs.values()), default=0)
    print("tablegen: %d cases, %d with clamped points, longest run %d cycles" % (
        len(cases), clamped_cases, longest))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
