#!/usr/bin/env python3
"""Unit test of sbd_capture: capture, discard rules, alignment and the aligned reader."""
import fcntl
import os
import subprocess
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
# --macros builds the bench from the ASAP7 macro build and the macro models
MACROS = "--macros" in sys.argv[1:]
SUFFIX = "_asap7" if MACROS else ""
BENCH = os.path.join(ROOT, "build", "capture" + SUFFIX)
BUILD = os.path.join(ROOT, "build",
                     ("capture_edges" if "--edges" in sys.argv[1:] else "capture") + SUFFIX)
sys.path[:0] = [os.path.join(ROOT, "dv", "tests"), os.path.join(ROOT, "dv", "model")]

import sbd_adapt_model as model  # noqa: E402
from run import macro_sources, verilator_build  # noqa: E402

BEATS = 2731
VERIFY_BEATS = 1454
SAMPLES = 3 * BEATS
ALIGN_BUDGET = 15000
TOL = 2.0 ** -12
RATIO = 24
# Alignment run ahead of an expected failure, to show what the failure keeps
PASSING_SEED = 7
PASSING_DELAY = 100.4
# Initial value seeds of the peaks at the ends of the search after a short reset
EDGE_RESET_SEEDS = (3, 17, 256, 4099, 65537, 90001)
EDGE_PEAK_SEED = 11

RTL = ["sbd_ram_sp.v", "sbd_divider.v", "sbd_stream.v", "sbd_farrow.v", "sbd_reader.v",
       "sbd_xcorr.v", "sbd_align.v", "sbd_capture_rules.v", "sbd_capture_ctrl.v", "sbd_capture.v"]

results = {"passed": 0, "failed": 0}


def check(name, ok, detail=""):
    if ok:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


def build():
    """One build for both runs, which may start side by side: the first builds, the other waits."""
    sources = [os.path.join(ROOT, "rtl", f) for f in RTL]
    sources += [os.path.join(ROOT, "dv", "checkers", "sbd_capture_checker.sv"),
                os.path.join(HERE, "tb_sbd_capture.sv")]
    if MACROS:
        sources += macro_sources(ROOT)
    os.makedirs(BENCH, exist_ok=True)
    os.makedirs(BUILD, exist_ok=True)
    with open(os.path.join(BENCH, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return verilator_build(ROOT, BENCH, "tb_sbd_capture", sources) is not None


# Stimulus

def ofdm(rng, n, rms):
    spec = np.zeros(n, complex)
    band = int(0.35 * n)
    k = np.r_[1:band, n - band:n]
    spec[k] = rng.choice([1, -1], len(k)) + 1j * rng.choice([1, -1], len(k))
    return spec, rms


def make_pair(rng, delay, gain, dc, noise, rms=6000.0):
    """z (16-bit) and y (14-bit) with y(n) = gain z(n - delay)/4 + dc + noise."""
    n = SAMPLES
    spec, _ = ofdm(rng, n, rms)
    x = np.fft.ifft(spec)
    scale = rms / np.sqrt(np.mean(np.abs(x) ** 2))
    z = np.fft.ifft(spec) * scale
    f = np.fft.fftfreq(n)
    yv = np.fft.ifft(spec * np.exp(-2j * np.pi * f * delay)) * scale * gain / 4
    yv = yv + complex(*dc) + noise * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    zi = np.clip(np.round(z.real), -32768, 32767).astype(np.int64)
    zq = np.clip(np.round(z.imag), -32768, 32767).astype(np.int64)
    yi = np.clip(np.round(yv.real), -8192, 8191).astype(np.int64)
    yq = np.clip(np.round(yv.imag), -8192, 8191).astype(np.int64)
    return zi, zq, yi, yq


def pack16(i, q):
    return (int(q) & 0xFFFF) << 16 | (int(i) & 0xFFFF)


def write_stim(path, zi, zq, yi, yq, beats, tx_valid=None, obs_valid=None):
    tv = np.ones(beats, int) if tx_valid is None else tx_valid
    ov = np.ones(beats, int) if obs_valid is None else obs_valid
    with open(path, "w") as f:
        for w in range(beats):
            tx = obs = 0
            for lane in range(3):
                s = 3 * w + lane
                tx |= pack16(zi[s], zq[s]) << (32 * lane)
                obs |= pack16(yi[s], yq[s]) << (32 * lane)
            f.write(f"{tv[w]} {ov[w]} {tx:024x} {obs:024x}\n")


def expected_words(zi, zq, yi, yq, beats):
    zw, yw = [], []
    for w in range(beats):
        tx = obs = 0
        for lane in range(3):
            s = 3 * w + lane
            tx |= pack16(zi[s], zq[s]) << (32 * lane)
            obs |= ((int(yq[s]) & 0x3FFF) << 14 | (int(yi[s]) & 0x3FFF)) << (28 * lane)
        zw.append(tx)
        yw.append(obs)
    return zw, yw


def discard_rule(zi, zq, yi, yq, beats, tx_valid, obs_valid, clip_max, low_power):
    """First reason in beat order, lowest code first within a beat, low power last."""
    clipped = 0
    for w in range(beats):
        if not tx_valid[w]:
            return 1, 0
        if not obs_valid[w]:
            return 1, 1
        for lane in range(3):
            s = 3 * w + lane
            if yi[s] in (-8192, 8191) or yq[s] in (-8192, 8191):
                clipped += 1
        if clipped > clip_max:
            return 1, 2
    n = 3 * beats
    power = int(np.sum(zi[:n] * zi[:n] + zq[:n] * zq[:n]))
    if (power >> (12 if beats < 2048 else 13)) < low_power:
        return 1, 3
    return 0, 0


def interpolate(yi, yq, d_int, h):
    return model.parts(model.farrow(model.cplx(yi, yq), d_int, h))


def s18(v):
    v &= 0x3FFFF
    return v - (1 << 18) if v >> 17 else v


def s16(v):
    v &= 0xFFFF
    return v - (1 << 16) if v >> 15 else v


# Simulation

def simulate(name, commands, seed=None, reset_cycles=None):
    if seed is None:
        seed = zlib.crc32(name.encode()) % 100000 + 1
    options = [] if reset_cycles is None else [f"+reset_cycles={reset_cycles}"]
    cmd_path = os.path.join(BUILD, f"{name}.cmd")
    out_path = os.path.join(BUILD, f"{name}.out")
    with open(cmd_path, "w") as f:
        f.write("\n".join(commands) + "\n")
    with open(os.path.join(BUILD, f"{name}.log"), "w") as log:
        rc = subprocess.call([os.path.join(BENCH, "obj", "Vtb_sbd_capture"), f"+cmd={cmd_path}",
                              f"+out={out_path}", "+verilator+rand+reset+2",
                              f"+verilator+seed+{seed}"] + options,
                             stdout=log, stderr=subprocess.STDOUT, timeout=600)
    logtext = open(os.path.join(BUILD, f"{name}.log")).read()
    check(f"{name}/sim", rc == 0 and "Assertion failed" not in logtext and "%Error" not in logtext,
          f"rc={rc}, see {os.path.relpath(BUILD, ROOT)}/{name}.log")
    lines = open(out_path).read().split("\n") if os.path.exists(out_path) else []
    check(f"{name}/complete", "end" in lines)
    return [line.split() for line in lines if line]


def parse_align(fields):
    fail, d_int, mu = int(fields[1]), int(fields[2]), int(fields[3])
    coef_word = int(fields[4], 16)
    h = [s18(coef_word >> (18 * k)) for k in range(4)]
    g = int(fields[5], 16)
    dcw = int(fields[6], 16)
    rw = int(fields[7], 16)
    return dict(fail=fail, d_int=d_int, mu=mu, h=h, g=(s18(g), s18(g >> 18)),
                d=(s18(dcw), s18(dcw >> 18)), w=(s18(rw), s18(rw >> 18)), s=int(fields[8]),
                cycles=int(fields[9]))


def check_fit(name, res, zi, zq, yi, yq, window):
    n_range = np.arange(window.start, window.stop)
    y1i, y1q = interpolate(yi, yq, res["d_int"], res["h"])
    z = model.cplx(zi, zq)
    y1 = model.cplx(y1i, y1q)
    G, d = model.gain_dc(z, y1, window)
    g_hw = complex(*res["g"]) / 65536
    d_hw = complex(*res["d"])
    inv_hw = complex(*res["w"]) / 2.0 ** res["s"]
    check(f"{name}/gain", abs(g_hw - G) < TOL * abs(G), f"{g_hw} vs {G}")
    check(f"{name}/dc", abs(d_hw - d) <= max(TOL * abs(d), 1.0), f"{d_hw} vs {d}")
    # A zero model gain has no reciprocal, and its gain check has already failed
    if G != 0:
        check(f"{name}/recip", abs(inv_hw - 1 / G) < TOL / abs(G), f"{inv_hw} vs {1 / G}")
    big = max(abs(res["w"][0]), abs(res["w"][1]))
    check(f"{name}/recip_range", (1 << 15) <= big < (1 << 16), f"W={res['w']}")
    return y1i, y1q, n_range


def check_pairs(name, out, first, count, zi, zq, y1i, y1q, res):
    pairs = [f for f in out if f[0] == "pair"]
    check(f"{name}/pair_count", len(pairs) == count, f"{len(pairs)} of {count}")
    n = np.arange(first, first + count)
    ti, tq = model.parts(model.reader(model.cplx(y1i[n], y1q[n]), complex(*res["d"]),
                                      complex(*res["w"]), res["s"]))
    bad = 0
    for j, f in enumerate(pairs[:count]):
        zw, yw, last = int(f[1], 16), int(f[2], 16), int(f[3])
        ok = (s16(zw) == zi[n[j]] and s16(zw >> 16) == zq[n[j]] and s18(yw) == ti[j]
              and s18(yw >> 18) == tq[j] and last == (j == count - 1))
        if not ok:
            if bad < 3:
                print(f"  {name} pair {j}: z {s16(zw)},{s16(zw >> 16)} vs {zi[n[j]]},{zq[n[j]]} "
                      f"y {s18(yw)},{s18(yw >> 18)} vs {ti[j]},{tq[j]} last {last}")
            bad += 1
    check(f"{name}/pairs_exact", bad == 0, f"{bad} mismatches")


def alignment_case(name, rng, delay, gain, dc, noise, verify=False, dump=False):
    zi, zq, yi, yq = make_pair(rng, delay, gain, dc, noise)
    stim = os.path.join(BUILD, f"{name}.stim")
    write_stim(stim, zi, zq, yi, yq, BEATS)
    commands = [f"cap {BEATS} 8193 0 {stim}"]
    if dump:
        commands.append(f"dump {BEATS}")
    commands += [f"align 0 {RATIO}", "read 8 7680 70"]
    if verify:
        vz = make_pair(rng, delay, gain * 1.1, dc, noise)
        vstim = os.path.join(BUILD, f"{name}_v.stim")
        write_stim(vstim, *vz, VERIFY_BEATS)
        commands += [f"cap {VERIFY_BEATS} 8193 0 {vstim}", f"align 1 {RATIO}", "read 8 4096 50"]
    out = simulate(name, commands)

    caps = [f for f in out if f[0] == "cap"]
    check(f"{name}/kept", len(caps) >= 1 and caps[0][1:3] == ["0", "0"], str(caps[:1]))
    if dump:
        zw, yw = expected_words(zi, zq, yi, yq, BEATS)
        mem = {(int(f[1]), int(f[2])): int(f[3], 16) for f in out if f[0] == "mem"}
        zbad = sum(mem.get((0, w)) != zw[w] for w in range(BEATS))
        ybad = sum(mem.get((1, w)) != yw[w] for w in range(BEATS))
        check(f"{name}/z_buffer", zbad == 0, f"{zbad} words")
        check(f"{name}/y_buffer", ybad == 0, f"{ybad} words")

    aligns = [parse_align(f) for f in out if f[0] == "align"]
    if not aligns:
        check(f"{name}/align", False, "no result")
        return
    res = aligns[0]
    ez, ey = model.envelopes(model.cplx(zi, zq), model.cplx(yi, yq))
    R = model.xcorr(ez, ey)
    d_star, q, d_int, mu, fail = model.peak_and_fraction(R, RATIO)
    check(f"{name}/fail", res["fail"] == int(fail), f"{res['fail']} vs {fail}")
    check(f"{name}/d_int", res["d_int"] == d_int, f"{res['d_int']} vs {d_int} (true {delay})")
    check(f"{name}/mu", res["mu"] == mu, f"{res['mu']} vs {mu}")
    _, h_model = model.farrow_coefs(mu)
    check(f"{name}/farrow_coefs", all(abs(a - b) <= 1 for a, b in zip(res["h"], h_model)),
          f"{res['h']} vs {list(h_model)}")
    check(f"{name}/cycles", res["cycles"] <= ALIGN_BUDGET, f"{res['cycles']} cycles")
    y1i, y1q, _ = check_fit(name, res, zi, zq, yi, yq, model.FIT_WINDOW)
    reads = [i for i, f in enumerate(out) if f[0] == "read_end"]
    first_read = out[:reads[0] + 1] if reads else out
    check_pairs(name, first_read, 8, 7680, zi, zq, y1i, y1q, res)

    if verify:
        vi, vq, wi, wq = vz
        valigns = aligns[1:]
        check(f"{name}/verify_align", len(valigns) == 1 and valigns[0]["fail"] == 0)
        if valigns:
            vres = valigns[0]
            check(f"{name}/verify_keeps_delay", vres["d_int"] == res["d_int"] and vres["h"] == res["h"])
            # Samples past the verify capture read as zero
            lim = 3 * VERIFY_BEATS
            pad = np.zeros(SAMPLES - lim, np.int64)
            vi, vq, wi, wq = (np.r_[a[:lim], pad] for a in (vi, vq, wi, wq))
            y1i_v, y1q_v = interpolate(wi, wq, vres["d_int"], vres["h"])
            G, d = model.gain_dc(model.cplx(vi, vq), model.cplx(y1i_v, y1q_v), model.VERIFY_WINDOW)
            g_hw = complex(*vres["g"]) / 65536
            check(f"{name}/verify_gain", abs(g_hw - G) < TOL * abs(G), f"{g_hw} vs {G}")
            check(f"{name}/verify_dc", abs(complex(*vres["d"]) - d) <= max(TOL * abs(d), 1.0),
                  f"{vres['d']} vs {d}")
            second = out[reads[0] + 1:]
            check_pairs(name + "_verify", second, 8, 4096, vi, vq, y1i_v, y1q_v, vres)


def discard_case(name, rng, beats, clip_max, low_power, tx_off=(), obs_off=(), clip_at=(),
                 noise=3.0, gain=1.0, clip_q=()):
    zi, zq, yi, yq = make_pair(rng, 5, gain, (0, 0), noise)
    for s in clip_at:
        yi[s] = 8191 if s % 2 else -8192
    for s in clip_q:
        yq[s] = -8192 if s % 2 else 8191
    tv = np.ones(beats, int)
    ov = np.ones(beats, int)
    for w in tx_off:
        tv[w] = 0
    for w in obs_off:
        ov[w] = 0
    if low_power < 0:
        # Between the means scaled by 2^-12 and by 2^-13, so only the right shift passes
        n = 3 * beats
        power = int(np.sum(zi[:n] * zi[:n] + zq[:n] * zq[:n]))
        low_power = ((power >> 12) + (power >> 13)) // 2
    stim = os.path.join(BUILD, f"{name}.stim")
    write_stim(stim, zi, zq, yi, yq, beats, tv, ov)
    out = simulate(name, [f"cap {beats} {clip_max} {low_power} {stim}", f"dump {beats}"])
    exp = discard_rule(zi, zq, yi, yq, beats, tv, ov, clip_max, low_power)
    caps = [f for f in out if f[0] == "cap"]
    got = (int(caps[0][1]), int(caps[0][2])) if caps else None
    check(f"{name}/reason", got == exp, f"{got} vs {exp}")
    zw, yw = expected_words(zi, zq, yi, yq, beats)
    mem = {(int(f[1]), int(f[2])): int(f[3], 16) for f in out if f[0] == "mem"}
    bad = sum(mem.get((0, w)) != zw[w] or mem.get((1, w)) != yw[w] for w in range(beats))
    check(f"{name}/buffers", bad == 0, f"{bad} words")
    return got


def fail_case(name, rng):
    zi, zq, _, _ = make_pair(rng, 0, 1.0, (0, 0), 1.0)
    yi = np.clip(np.round(rng.standard_normal(SAMPLES) * 1500), -8192, 8191).astype(np.int64)
    yq = np.clip(np.round(rng.standard_normal(SAMPLES) * 1500), -8192, 8191).astype(np.int64)
    stim = os.path.join(BUILD, f"{name}.stim")
    write_stim(stim, zi, zq, yi, yq, BEATS)
    out = simulate(name, [f"cap {BEATS} 8193 0 {stim}", f"align 0 {RATIO}"])
    aligns = [parse_align(f) for f in out if f[0] == "align"]
    ez, ey = model.envelopes(model.cplx(zi, zq), model.cplx(yi, yq))
    _, _, d_int, mu, fail = model.peak_and_fraction(model.xcorr(ez, ey), RATIO)
    check(f"{name}/model_fails", fail)
    check(f"{name}/fail", bool(aligns) and aligns[0]["fail"] == 1)


def gain_floor_case(name, rng, gain):
    """A gain below the bound of the gain check: the delay is published, the fit is not."""
    zi, zq, yi, yq = make_pair(rng, 60.4, gain, (20, -10), 2.0)
    stim = os.path.join(BUILD, f"{name}.stim")
    write_stim(stim, zi, zq, yi, yq, BEATS)
    out = simulate(name, [f"cap {BEATS} 8193 0 {stim}", f"align 0 {RATIO}"])
    aligns = [parse_align(f) for f in out if f[0] == "align"]
    if not aligns:
        check(f"{name}/align", False, "no result")
        return
    res = aligns[0]
    R = model.xcorr(*model.envelopes(model.cplx(zi, zq), model.cplx(yi, yq)))
    _, _, d_int, mu, fail = model.peak_and_fraction(R, RATIO)
    check(f"{name}/model_search_passes", not fail)
    check(f"{name}/delay", (res["d_int"], res["mu"]) == (d_int, mu),
          f"{res['d_int']} {res['mu']} vs {d_int} {mu}")
    y1 = model.farrow(model.cplx(yi, yq), d_int, model.farrow_coefs(mu)[1])
    G, _ = model.gain_dc(model.cplx(zi, zq), y1)
    check(f"{name}/model_gain_fails", model.gain_fails(G * (1 + TOL)), f"fit {G}")
    check(f"{name}/fail", res["fail"] == 1)
    check(f"{name}/fit_not_published", res["g"] == res["d"] == res["w"] == (0, 0) and res["s"] == 0,
          f"G {res['g']} d {res['d']} W {res['w']} S {res['s']}")


def delay_edge_case(name, rng, delay, model_fails, peak_passes=None):
    """A delay near either end of the search, judged by the model on the same samples.

    An expected failure follows a passing alignment in the same run, whose
    delay and Farrow taps must still read back after the failed search.
    """
    zi, zq, yi, yq = make_pair(rng, delay, 0.8 - 0.3j, (15, -20), 2.0)
    stim = os.path.join(BUILD, f"{name}.stim")
    write_stim(stim, zi, zq, yi, yq, BEATS)
    commands = [f"cap {BEATS} 8193 0 {stim}", f"align 0 {RATIO}"]
    if model_fails:
        # Its own generator, so the draws of the later cases stay as they were
        before = make_pair(np.random.default_rng(PASSING_SEED), PASSING_DELAY, 0.9, (0, 0), 2.0)
        passing_stim = os.path.join(BUILD, f"{name}_passing.stim")
        write_stim(passing_stim, *before, BEATS)
        commands = [f"cap {BEATS} 8193 0 {passing_stim}", f"align 0 {RATIO}"] + commands
    out = simulate(name, commands)
    aligns = [parse_align(f) for f in out if f[0] == "align"]
    R = model.xcorr(*model.envelopes(model.cplx(zi, zq), model.cplx(yi, yq)))
    d_star, q, d_int, mu, fail = model.peak_and_fraction(R, RATIO)
    check(f"{name}/model_outcome", fail == model_fails,
          f"peak at lag {d_star}, q {q}, D_int {d_int}, fails {fail} (true delay {delay})")
    if peak_passes is not None:
        peak_fail = 16 * 259 * int(max(R)) < RATIO * int(sum(R)) or d_star in (-1, 257)
        check(f"{name}/model_peak_test", peak_fail != peak_passes,
              f"peak at lag {d_star}, D_int {d_int}, peak test fails {peak_fail}")
    if len(aligns) != len(commands) // 2:
        check(f"{name}/align", False, f"{len(aligns)} results")
        return
    res = aligns[-1]
    check(f"{name}/fail", res["fail"] == int(fail), f"{res['fail']} vs {fail}")
    if not fail:
        check(f"{name}/delay", (res["d_int"], res["mu"]) == (d_int, mu),
              f"{res['d_int']} {res['mu']} vs {d_int} {mu}")
    else:
        # A failed delay search publishes nothing, so the passing one still reads back
        kept = aligns[0]
        check(f"{name}/passing_first", kept["fail"] == 0 and kept["d_int"] == int(PASSING_DELAY),
              f"fail {kept['fail']}, D_int {kept['d_int']}")
        check(f"{name}/delay_kept", (res["d_int"], res["mu"], res["h"])
              == (kept["d_int"], kept["mu"], kept["h"]),
              f"D_int {res['d_int']} mu {res['mu']} h {res['h']}, before {kept['d_int']} "
              f"{kept['mu']} {kept['h']}")


def rising_peak_pair():
    """A constant envelope of z and a feedback envelope that only grows after
    sample 2,047, so every lag of the search is a new best and the peak is at 257."""
    rng = np.random.default_rng(EDGE_PEAK_SEED)
    zi = rng.choice([-11314, 11314], SAMPLES).astype(np.int64)
    zq = rng.choice([-11314, 11314], SAMPLES).astype(np.int64)
    k = np.arange(SAMPLES) - 2047
    yi = np.where(k < 0, 64, np.round(8000 * np.sqrt(np.clip(k + 1, 1, 258) / 258)))
    return zi, zq, yi.astype(np.int64), np.zeros(SAMPLES, np.int64)


def reset_start_case(name):
    """Buffer words read right after a reset of one cycle, which must differ
    from seed to seed for the seeds to mean anything."""
    starts = set()
    for seed in EDGE_RESET_SEEDS:
        out = simulate(f"{name}_{seed}", ["dump 1"], seed=seed, reset_cycles=1)
        starts.add(tuple(f[3] for f in out if f[0] == "mem"))
    check(f"{name}/seeds_differ", len(starts) == len(EDGE_RESET_SEEDS), f"{len(starts)} starts")


def edge_reset_case(name, lag):
    """A peak at one end of the search, right after a reset of one cycle.

    The runs differ only in their initial values, or in an earlier passing
    alignment before the reset, so every result and the cycle of the
    failure must be the same in all of them.
    """
    if lag == -1:
        pair = make_pair(np.random.default_rng(EDGE_PEAK_SEED), -1.0, 0.9, (0, 0), 2.0)
    else:
        pair = rising_peak_pair()
    zi, zq, yi, yq = pair
    stim = os.path.join(BUILD, f"{name}.stim")
    write_stim(stim, *pair, BEATS)
    before = make_pair(np.random.default_rng(PASSING_SEED), PASSING_DELAY, 0.9, (0, 0), 2.0)
    before_stim = os.path.join(BUILD, f"{name}_before.stim")
    write_stim(before_stim, *before, BEATS)

    # The stimulus must fail on the end of the search alone
    R = model.xcorr(*model.envelopes(model.cplx(zi, zq), model.cplx(yi, yq)))
    d_star, _, _, _, fail = model.peak_and_fraction(R, RATIO)
    peak_fail = 16 * 259 * int(max(R)) < RATIO * int(sum(R))
    check(f"{name}/model_peak", d_star == lag and fail and not peak_fail,
          f"peak at lag {d_star}, fails {fail}, peak test fails {peak_fail}")
    if lag == 257:
        check(f"{name}/model_rising", all(np.diff(R) > 0), "not every lag a new best")
    R_before = model.xcorr(*model.envelopes(model.cplx(*before[:2]), model.cplx(*before[2:])))
    _, _, d_before, mu_before, fail_before = model.peak_and_fraction(R_before, RATIO)
    check(f"{name}/model_before", not fail_before)

    # Nothing published since the reset, so the reader gives y~ of zero
    zero = dict(d=(0, 0), w=(0, 0), s=0)
    y1i, y1q = interpolate(yi, yq, 0, [0, 0, 0, 0])
    pairs = 64
    alone = [f"cap {BEATS} 8193 0 {stim}", f"align 0 {RATIO}", f"read 8 {pairs} 100"]
    runs = {}
    after = [f"cap {BEATS} 8193 0 {before_stim}", f"align 0 {RATIO}", "reset 1"] + alone
    for variant, commands, captures in (("alone", alone, 1), ("after", after, 2)):
        for seed in EDGE_RESET_SEEDS:
            run = f"{name}_{variant}_{seed}"
            out = simulate(run, commands, seed=seed, reset_cycles=1)
            caps = [i for i, f in enumerate(out) if f[0] == "cap"]
            aligns = [parse_align(f) for f in out if f[0] == "align"]
            if len(caps) != captures or len(aligns) != captures:
                check(f"{run}/results", False, f"{len(caps)} captures, {len(aligns)} alignments")
                continue
            if variant == "after":
                first = aligns[0]
                check(f"{run}/passing_before", first["fail"] == 0
                      and (first["d_int"], first["mu"]) == (d_before, mu_before),
                      f"fail {first['fail']}, D_int {first['d_int']} mu {first['mu']}")
            tail = out[caps[-1]:]
            runs[run] = tail
            res = aligns[-1]
            check(f"{run}/kept", tail[0][1:3] == ["0", "0"], str(tail[0]))
            check(f"{run}/fail", res["fail"] == 1)
            check(f"{run}/nothing_published",
                  (res["d_int"], res["mu"], res["h"], res["g"], res["d"], res["w"], res["s"])
                  == (0, 0, [0] * 4, (0, 0), (0, 0), (0, 0), 0),
                  f"D_int {res['d_int']} mu {res['mu']} h {res['h']} G {res['g']} "
                  f"d {res['d']} W {res['w']} S {res['s']}")
            check_pairs(run, tail, 8, pairs, zi, zq, y1i, y1q, zero)

    # Every run alike, down to the cycle of each line
    check(f"{name}/all_runs", len(runs) == 2 * len(EDGE_RESET_SEEDS), f"{len(runs)} runs")
    reference = next(iter(runs), None)
    for run, lines in runs.items():
        diff = next(((a, b) for a, b in zip(runs[reference] + [[]], lines + [[]]) if a != b),
                    None)
        check(f"{run}/same_as_{reference}", diff is None,
              diff and f"{' '.join(diff[1])} against {' '.join(diff[0])}")


def edge_cases(rng):
    """Capture rules at the first and last beat and sample, and delays and peaks at the
    ends of the search."""
    last = SAMPLES - 1
    discard_case("tdd_first_beat", rng, BEATS, 20, 0, tx_off=(0,))
    discard_case("tdd_last_beat", rng, BEATS, 20, 0, tx_off=(BEATS - 1,))
    discard_case("tdd_last_verify_beat", rng, VERIFY_BEATS, 20, 0, tx_off=(VERIFY_BEATS - 1,))
    discard_case("obs_first_beat", rng, BEATS, 20, 0, obs_off=(0,))
    discard_case("obs_last_beat", rng, BEATS, 20, 0, obs_off=(BEATS - 1,))
    discard_case("clip_last_sample", rng, BEATS, 0, 0, clip_at=(last,))
    discard_case("clip_last_sample_allowed", rng, BEATS, 1, 0, clip_at=(last,))
    discard_case("clip_q_rails", rng, BEATS, 5, 0, clip_q=(3, 100, 101, 4000, 8000, last))
    discard_case("clip_q_limit", rng, BEATS, 6, 0, clip_q=(3, 100, 101, 4000, 8000, last))
    # A sample with I and Q both at a rail counts once
    both = (7, 700, 7000, last)
    discard_case("clip_both_parts", rng, BEATS, 4, 0, clip_at=both, clip_q=both)
    discard_case("clip_both_parts_over", rng, BEATS, 3, 0, clip_at=both, clip_q=both)
    delay_edge_case("delay_lag_minus1", rng, -1.0, True)
    delay_edge_case("delay_below_zero", rng, -0.3, True)
    delay_edge_case("delay_just_above_zero", rng, 0.05, False)
    delay_edge_case("delay255_half", rng, 255.5, False)
    # The peak test passes at lag 256 and the fraction takes D_int to 256
    delay_edge_case("delay256_3", rng, 256.3, True, peak_passes=True)
    reset_start_case("reset_start")
    edge_reset_case("reset_peak_lag_minus1", -1)
    edge_reset_case("reset_peak_lag257", 257)


def main():
    if not build():
        print("0 passed, 1 failed")
        return 1
    rng = np.random.default_rng(20240611)
    if "--edges" in sys.argv[1:]:
        edge_cases(rng)
        print(f"{results['passed']} passed, {results['failed']} failed")
        return 0 if results["failed"] == 0 else 1
    alignment_case("delay0", rng, 0.3, 0.9 + 0.2j, (40, -25), 2.0, dump=True)
    alignment_case("delay17_half", rng, 17.5, 1.1 - 0.3j, (-120, 60), 2.0, verify=True)
    alignment_case("delay255", rng, 255.25, 0.7 + 0.1j, (10, 300), 3.0)
    alignment_case("delay100_int", rng, 100.0, 1.0, (0, 0), 1.0)
    alignment_case("delay42_low_gain", rng, 42.8, 0.3 - 0.2j, (5, 5), 2.0)
    discard_case("keep", rng, BEATS, 20, 100)
    # The earliest beat gives the reason, and the table order breaks a tie within a beat
    first_reasons = {
        "tdd": (discard_case("tdd", rng, BEATS, 20, 0, tx_off=(1500,), obs_off=(2000,)), 0),
        "obs": (discard_case("obs", rng, BEATS, 20, 0, obs_off=(700,), tx_off=(701,)), 1),
        "same_beat": (discard_case("same_beat", rng, 683, 20, 0, obs_off=(300,), tx_off=(300,)), 0),
        "clip": (discard_case("clip", rng, BEATS, 3, 0, clip_at=(10, 20, 30, 40, 50),
                              obs_off=(2500,)), 2),
    }
    for name, (got, reason) in first_reasons.items():
        check(f"{name}/first_reason", got == (1, reason), f"{got}, want reason {reason}")
    discard_case("clip_limit", rng, BEATS, 5, 0, clip_at=(10, 20, 30, 40, 50))
    discard_case("low_power", rng, BEATS, 20, 1 << 27, noise=1.0)
    discard_case("power_shift_verify", rng, VERIFY_BEATS, 20, -1, noise=1.0)
    discard_case("power_shift_main", rng, BEATS, 20, -1, noise=1.0)
    discard_case("verify_short", rng, VERIFY_BEATS, 20, 0)
    fail_case("uncorrelated", rng)
    alignment_case("gain_floor", rng, 60.4, 0.14 + 0.02j, (20, -10), 2.0)
    gain_floor_case("gain_below_floor", rng, 0.12 - 0.02j)
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 0 if results["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
