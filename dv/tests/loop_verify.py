#!/usr/bin/env python3
"""Verify margin: spread of the verify error in a NumPy model of the loop, and rollback cases."""
import argparse
import functools
import math
import sys

import numpy as np

import loop
import loop_cases as lc
import sbd_aclr as sa
import sbd_adapt_model as am
import sbd_pa as sp

sm = loop.sm

SAMPLES = 3 * loop.PERIOD
MAIN_BEATS = lc.CAPTURE_BEATS
VERIFY_BEATS = am.VERIFY_BEATS
VERIFY_WINDOW = am.VERIFY_WINDOW
MU = 0x8000

# Capture of the feedback relative to the actuator output: the receiver delay
# and the six sample registers between the DAC port and the capture buffers
FEEDBACK_DELAY = lc.ORX_REGISTERS + lc.ORX_DELAY
FEEDBACK_FRAC = lc.ORX_FRAC


# NumPy model of the loop

class LoopModel:
    """One chain of the bench: actuator, PA and receiver, with captures at any beat."""

    def __init__(self, chain, taps=lc.RESET_TAPS, shift=0, noise_dbfs=-70.0, seed=1):
        beats, _ = loop.stimulus(chain)
        self.x = loop.model_drive(beats)
        self.taps = taps
        self.shift = shift
        self.rng = np.random.default_rng(seed)
        orx = sp.OrxParams()
        self.fir = np.array(sp.orx_fir(FEEDBACK_FRAC))
        self.orx_gain = 10 ** (orx.gain_db / 20) * np.exp(1j * math.radians(orx.phase_deg))
        self.orx_dc = complex(orx.dc_i, orx.dc_q)
        self.sigma = math.sqrt(10 ** (noise_dbfs / 10) / 2)
        self.input = complex_samples(self.x)
        self.use(*self.tables(identity_coefficients())[:2])

    def use(self, gains, slopes):
        """Tables in force from now on."""
        self.gains, self.slopes = gains, slopes
        z = lc.periodic_actuator(self.x, gains, slopes, self.taps, self.shift)
        self.z = complex_samples(z)
        wrapped = np.concatenate([self.z[-16:], self.z]) / sp.FULL_SCALE
        self.pa = sp.pa(wrapped)[16:]

    def tables(self, coef, limit=sm.RST_GAIN_LIMIT):
        _, clamp, gain, slope = am.tablegen(coef, self.taps, self.shift, limit)
        return np.stack(am.parts(gain), axis=-1), np.stack(am.parts(slope), axis=-1), clamp

    def feedback(self, index):
        """Receiver codes captured together with samples index of the actuator output."""
        offsets = FEEDBACK_DELAY - sp.ORX_FIR_CENTRE + np.arange(len(self.fir))
        clean = sum(h * self.pa[(index - offset) % SAMPLES] for h, offset in zip(self.fir, offsets))
        clean = self.orx_gain * clean

        # Sum of twelve uniforms, as in the bench receiver
        noise = self.sigma * (self.rng.random((len(index), 2, 12)).sum(axis=2) - 6.0)
        value = (clean + noise[:, 0] + 1j * noise[:, 1]) * sp.ORX_FULL_SCALE + self.orx_dc
        return am.cplx(np.clip(np.floor(value.real + 0.5), -8192, 8191),
                       np.clip(np.floor(value.imag + 0.5), -8192, 8191))

    def capture(self, start, beats, verify=False):
        index = (3 * start + np.arange(3 * beats)) % SAMPLES
        return (self.input if verify else self.z)[index], self.feedback(index)

    def align(self, z, y):
        R = am.xcorr(*am.envelopes(z, y))
        _, _, d_int, mu, fail = am.peak_and_fraction(R, lc.ALIGN_RATIO)
        if fail:
            raise ValueError("alignment fails in the loop model")
        return d_int, am.farrow_coefs(mu)[1]

    def iterate(self, coef, start, loading=lc.LOADING, mu=MU):
        """Pending coefficients of one iteration with its main capture at beat start."""
        z, y = self.capture(start, MAIN_BEATS)
        d_int, h = self.align(z, y)
        y1 = am.farrow(y, d_int, h)
        ytilde = reader_from_fit(z, y1, am.FIT_WINDOW)
        u = am.basis(ytilde, self.taps)
        A, b, _, _ = am.accumulate(u, z, coef, taps=self.taps)
        dc = am.solve_reference(A, b, loading)
        return am.pending_coefs(coef, dc, mu), (d_int, h)

    def verify(self, start, alignment, steadiness=False):
        """Verify sums E and X of a capture at beat start, with the main capture's delay.

        With steadiness, the largest |g_k| / X_k of the capture comes third.
        """
        x, y = self.capture(start, VERIFY_BEATS, verify=True)
        d_int, h = alignment
        y1 = am.farrow(y, d_int, h)
        ytilde = reader_from_fit(x, y1, VERIFY_WINDOW)
        E, X = am.verify_error(ytilde[VERIFY_WINDOW], x[VERIFY_WINDOW])
        if not steadiness:
            return E, X
        g, Xk = am.steadiness_sums(ytilde[VERIFY_WINDOW], x[VERIFY_WINDOW])
        return E, X, am.steadiness_ratio(g, Xk)

    def output_aclr(self):
        result = sa.aclr(self.pa)
        return max(result["lower_dbc"], result["upper_dbc"])


def complex_samples(beats):
    flat = np.asarray(beats, np.int64).reshape(-1, 2)
    return am.cplx(flat[:, 0], flat[:, 1])


def identity_coefficients():
    coef = np.zeros(am.COLUMNS, complex)
    coef[0] = 16384
    return coef


def reader_from_fit(z, y1, window):
    """Aligned feedback with gain, DC and reciprocal in the engine's formats."""
    G, d = am.gain_dc(z, y1, window)
    W, S = am.reciprocal(G)
    d = complex(math.floor(d.real + 0.5), math.floor(d.imag + 0.5))
    return am.reader(y1, d, W, S)


# Spread of the verify error

CONVERGE_ITERATIONS = 3
TABLE_SETS = 4
SPREAD_CAPTURES = 10000
SPREAD_SEED = 11
IDENTITY_CAPTURES = 1000
# Chains and index shifts as in loop_adapt
SPREAD_CHAINS = ((0, 0), (1, 0), (2, 0), (3, 1))


def converge(model, iterations, rng, report=True):
    """Iterate from identity tables, keeping every update, and return the coefficients."""
    coef = identity_coefficients()
    model.use(*model.tables(coef)[:2])
    alignment = None
    for iteration in range(iterations):
        start = int(rng.integers(loop.PERIOD))
        coef, alignment = model.iterate(coef, start)
        gains, slopes, clamp = model.tables(coef)
        model.use(gains, slopes)
        if report:
            levels = [verify_level(model, rng, alignment) for _ in range(8)]
            print(f"    iteration {iteration + 1}: worst ACLR {model.output_aclr():6.2f} dBc, "
                  f"verify error {10 * math.log10(np.median(levels)):6.2f} dB, "
                  f"{int(clamp.sum())} clamped points")
    return coef, alignment


def follow(model, coef, alignment, iterations, margin, rng, positions=16):
    """Iterations after convergence with the verify rule: ratios seen, true ratios, rollbacks."""
    seen, true, rolled = [], [], []
    for _ in range(iterations):
        old = coef
        old_tables = model.gains, model.slopes
        new, new_alignment = model.iterate(coef, int(rng.integers(loop.PERIOD)))
        starts = rng.integers(loop.PERIOD, size=positions)
        before = [model.verify(int(start), new_alignment) for start in starts]
        E_old, X_old = model.verify(int(rng.integers(loop.PERIOD)), new_alignment)
        model.use(*model.tables(new)[:2])
        E_new, X_new = model.verify(int(rng.integers(loop.PERIOD)), new_alignment)
        after = [model.verify(int(start), new_alignment) for start in starts]
        seen.append(E_new * X_old / (E_old * X_new))
        true.append(sum(e / x for e, x in after) / sum(e / x for e, x in before))
        back = am.rollback(E_old, X_old, E_new, X_new, margin)
        rolled.append(back)
        if back:
            model.use(*old_tables)
            coef = old
        else:
            coef, alignment = new, new_alignment
    return np.array(seen), np.array(true), np.array(rolled)


FOLLOW_ITERATIONS = 60


def report_follow(iterations):
    rng = np.random.default_rng(SPREAD_SEED)
    total = 0
    for chain, shift in SPREAD_CHAINS:
        model = LoopModel(chain, shift=shift, seed=SPREAD_SEED + chain)
        coef, alignment = converge(model, 2, rng, report=False)
        seen, true, rolled = follow(model, coef, alignment, iterations, am.RST_VERIFY_MARGIN, rng)
        total += int(rolled.sum())
        print(f"  chain {chain}: sigma(ln ratio) {np.std(np.log(seen)):.3f}, true ratio mean "
              f"{np.mean(true):.3f} sd {np.std(true):.3f} max {np.max(true):.3f}, "
              f"{int(rolled.sum())} of {iterations} rolled back")
    print(f"  {total} of {iterations * len(SPREAD_CHAINS)} rolled back at the reset margin")


def verify_level(model, rng, alignment):
    E, X = model.verify(int(rng.integers(loop.PERIOD)), alignment)
    return E / X


def verify_level_steadiness(model, rng, alignment):
    E, X, ratio = model.verify(int(rng.integers(loop.PERIOD)), alignment, steadiness=True)
    return E / X, ratio


def spread(captures=SPREAD_CAPTURES, seed=SPREAD_SEED):
    """Normalised verify errors of many captures, per chain and set of converged tables.

    Each set of tables is held while its captures are taken, and the sets
    come from successive iterations after convergence.
    """
    rng = np.random.default_rng(seed)
    results = {}
    ratios = {}
    identity = {}
    for chain, shift in SPREAD_CHAINS:
        print(f"  chain {chain}, shift {shift}")
        model = LoopModel(chain, shift=shift, seed=seed + chain)
        alignment = model.align(*model.capture(int(rng.integers(loop.PERIOD)), MAIN_BEATS))
        identity[chain] = np.array([verify_level_steadiness(model, rng, alignment)[1]
                                    for _ in range(IDENTITY_CAPTURES)])
        coef, alignment = converge(model, CONVERGE_ITERATIONS, rng)
        results[chain] = []
        ratios[chain] = []
        for _ in range(TABLE_SETS):
            coef, alignment = model.iterate(coef, int(rng.integers(loop.PERIOD)))
            model.use(*model.tables(coef)[:2])
            pairs = np.array([verify_level_steadiness(model, rng, alignment)
                              for _ in range(captures // TABLE_SETS)])
            results[chain].append(pairs[:, 0])
            ratios[chain].append(pairs[:, 1])
    return results, ratios, identity


def ratio_statistics(ratio):
    log = np.log(ratio)
    return dict(pairs=len(ratio), sigma=float(np.std(log)), median=float(np.median(ratio)),
                p01=float(np.quantile(ratio, 0.01)), p99=float(np.quantile(ratio, 0.99)),
                p999=float(np.quantile(ratio, 0.999)), max=float(ratio.max()))


# Closed-loop rollback cases

DUMP_BEATS = 2048
MODEL_CAPTURES = 400
CASE_SEED = 21
VERIFY_ITEM = lc.ADDR_EE


class RollbackCase:
    """Old tables written by software, then one iteration whose new tables must be rolled back.

    MU is zero, so the pending coefficients are the current ones and the
    generator writes their tables under the chain's gain limit.
    """

    def __init__(self, name, chain, coef, old_limit, new_limit, taps=lc.RESET_TAPS, shift=0):
        self.name = name
        self.chain = chain
        self.coef = coef
        self.new_limit = new_limit
        self.taps = taps
        self.shift = shift
        self.model = LoopModel(chain, taps, shift, seed=CASE_SEED + chain)
        self.old = self.model.tables(coef, old_limit)
        self.new = self.model.tables(coef, new_limit)
        self.clamped = None


def prepare(script, case):
    """Current coefficients and the old tables in both banks, then bypass off."""
    chain = case.chain
    if case.taps != lc.RESET_TAPS:
        script.write(sm.chain_addr(chain, sm.REG_ACT_TAPS), case.taps)
    script.write(sm.chain_addr(chain, sm.REG_ACT_CTRL), 1 | (case.shift << 4))
    lc.write_coefficients(script, chain, case.coef)
    loop.load_both_banks(script, chain, *case.old[:2])
    script.write(sm.chain_addr(chain, sm.REG_ACT_CTRL), case.shift << 4)


def rollback_script(case):
    script = lc.base_script()
    chain, tag = case.chain, case.name
    status = sm.chain_addr(chain, sm.REG_ACT_STATUS)
    prepare(script, case)
    script.write(sm.chain_addr(chain, sm.REG_GAIN_LIMIT), case.new_limit)
    script.write(lc.REG_MU, 0)
    script.write(lc.REG_REFINE, 0)
    script.write(loop.REG_SEQ_CTRL, lc.SEQ_SINGLE | (chain << 4))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.read(status, label=(tag, "status_old"))

    # Old tables on the DAC once the CFR has settled
    script.at(loop.PERIOD + sm.DP_LAT)
    script.dump(DUMP_BEATS, 1 << chain)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)

    # New tables on the DAC while the verify after the commit runs
    script.wait(loop.REG_SEQ_STATUS, 0xF, lc.SEQ_STEP_VERIFY_AFTER, lc.ITER_TIMEOUT,
                label=(tag, "verify_after"))
    script.read(status, label=(tag, "status_new"))
    script.dump(DUMP_BEATS, 1 << chain)
    script.read(loop.REG_SEQ_STATUS, label=(tag, "step_after_dump"))

    # Old tables again after the rollback
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.IDLE_TIMEOUT, label=(tag, "idle"))
    script.at(script.cycle + 2 * sm.DP_LAT)
    script.dump(DUMP_BEATS, 1 << chain)
    script.read(status, label=(tag, "status_end"))
    script.read(sm.REG_IRQ_STATUS, label=(tag, "irq"))
    for name, addr in lc.ALIGN_REGS.items():
        script.read(addr, label=(tag, name))
    lc.read_memory(script, chain, lc.MEM_Z, 3 * VERIFY_BEATS, tag)
    lc.read_memory(script, chain, lc.MEM_Y, 3 * VERIFY_BEATS, tag)
    for memory in (lc.MEM_CURRENT, lc.MEM_PREVIOUS, lc.MEM_PENDING):
        lc.read_memory(script, chain, memory, 2 * am.COLUMNS, tag)
    script.write(loop.REG_MEM_ADDR, (chain << 20) | (lc.MEM_ACC << 16) | (6 * VERIFY_ITEM))
    for index in range(12):
        script.read(loop.REG_MEM_DATA, label=(tag, lc.MEM_ACC, index))
    return script


def model_levels(case, tables, rng, captures=MODEL_CAPTURES):
    """Normalised verify errors of the model with the given tables at random capture points."""
    model = case.model
    model.use(*tables[:2])
    alignment = model.align(*model.capture(int(rng.integers(loop.PERIOD)), MAIN_BEATS))
    return np.array([verify_level(model, rng, alignment) for _ in range(captures)])


def dac_check(window, case, tables):
    """DAC samples against the actuator model, with the tolerance of clamped table points.

    A clamped point may differ from the model by 2 LSB, which moves the
    interpolated gain by at most 3 LSB per part. Every other sample must
    match exactly. Returns the verdict and a summary.
    """
    valid, dac, _ = window["chains"][case.chain]
    index = (window["start"] + np.arange(len(dac)) - sm.DP_LAT) % loop.PERIOD
    want = lc.periodic_actuator(case.model.x, tables[0], tables[1], case.taps, case.shift)[index]
    diff = np.abs(dac - want).reshape(-1, 2)

    x = case.model.x.reshape(-1, 2)
    samples = (3 * index[:, None] + np.arange(3)).reshape(-1)
    bound = np.zeros(len(samples))
    clamp = tables[2]
    for t, (m, l) in enumerate(am.tap_pairs(case.taps)):
        if not clamp[t].any():
            continue
        point, _ = sm.act_index(sm.power(x[(samples - l) % SAMPLES]), case.shift)
        touched = clamp[t][point] | clamp[t][point + 1]
        data = np.abs(x[(samples - m) % SAMPLES]).sum(axis=1)
        bound += np.where(touched, 3 * data / 2 ** 14, 0)
    limit = np.where(bound > 0, np.ceil(bound) + 1, 0)
    ok = valid.all() and np.all(diff <= limit[:, None])
    differ = int(np.any(diff > 0, axis=1).sum())
    return ok, (f"{differ} of {len(samples)} samples differ, all within the clamp tolerance"
                if ok else f"{int(np.any(diff > limit[:, None], axis=1).sum())} samples beyond "
                f"the tolerance, largest difference {int(diff.max())}")


def check_rollback_case(case, groups, check, folder):
    group = groups[case.name]
    regs = group["regs"]
    tag, chain = case.name, case.chain
    margin = am.RST_VERIFY_MARGIN / 2 ** 16

    # The design: every model capture of the new tables is worse than every one of the
    # old tables by more than the margin, so the rule must roll back
    rng = np.random.default_rng(CASE_SEED)
    old_levels = model_levels(case, case.old, rng)
    new_levels = model_levels(case, case.new, rng)
    print(f"  model verify error: old tables {10 * math.log10(old_levels.min()):.2f} to "
          f"{10 * math.log10(old_levels.max()):.2f} dB, new tables "
          f"{10 * math.log10(new_levels.min()):.2f} to {10 * math.log10(new_levels.max()):.2f} dB")
    check(f"{tag}/design_worse", new_levels.min() > old_levels.max() * (1 + margin),
          f"lowest new over highest old {new_levels.min() / old_levels.max():.2f}, "
          f"margin {margin:.3f}")

    clamped = [t for t in range(am.TABLES) if case.new[2][t].any()]
    print(f"  tables with clamped points: new {clamped}, "
          f"old {[t for t in range(am.TABLES) if case.old[2][t].any()]}")
    if case.clamped is not None:
        check(f"{tag}/design_clamp", clamped == case.clamped, f"clamped tables {clamped}")

    irq = regs["irq"]
    check(f"{tag}/rolled_back", irq & lc.ITER_DONE and irq & lc.ROLLBACK
          and not irq & lc.ENGINE_FAILS, loop.irq_names(irq))
    bank = regs["status_old"] & 1
    check(f"{tag}/banks", regs["status_old"] & 0xF == 0xC | bank
          and regs["status_new"] & 0x3 == 1 - bank and regs["status_end"] & 0x3 == bank,
          f"ACT_STATUS {regs['status_old']:x}, {regs['status_new']:x} in verify, "
          f"{regs['status_end']:x} at the end")
    check(f"{tag}/dump_in_verify", regs["step_after_dump"] & 0xF == lc.SEQ_STEP_VERIFY_AFTER,
          f"SEQ_STATUS {regs['step_after_dump']:08x} after the second window")

    # Coefficients: MU zero keeps them, and the rollback restores them
    pending = am.pending_coefs(case.coef, np.zeros(am.COLUMNS), 0)
    for name, memory, want in (("pending", lc.MEM_PENDING, pending),
                               ("current", lc.MEM_CURRENT, case.coef),
                               ("previous", lc.MEM_PREVIOUS, case.coef)):
        got = lc.coefficient_values(group["words"][memory])
        check(f"{tag}/{name}", np.array_equal(got, want), lc.first_difference(got, want))

    # DAC output before, during and after, against the actuator model
    windows = loop.read_dumps(folder)
    check(f"{tag}/dump_windows", len(windows) == 3 and all(w["complete"] for w in windows),
          f"{len(windows)} windows")
    if len(windows) == 3:
        valid, dac, _ = windows[1]["chains"][chain]
        index = (windows[1]["start"] + np.arange(len(dac)) - sm.DP_LAT) % loop.PERIOD
        old, new = (lc.periodic_actuator(case.model.x, tables[0], tables[1], case.taps,
                                         case.shift)[index] for tables in (case.old, case.new))
        distinct = int(np.any(old != new, axis=2).sum())
        samples = 3 * len(dac)
        check(f"{tag}/tables_differ", distinct >= samples // 20,
              f"{distinct} of {samples} samples differ between the two sets of tables")
        for name, window, tables in (("old", windows[0], case.old), ("new", windows[1], case.new),
                                     ("restored", windows[2], case.old)):
            check(f"{tag}/dac_{name}", *dac_check(window, case, tables))

    # Verify sums of the capture after the commit, from its buffers
    x = lc.capture_beats(group["words"][lc.MEM_Z])
    runs = lc.find_run(case.model.x, x)
    matched = max((run[1] for run in runs), default=0)
    check(f"{tag}/verify_capture_is_x", matched == VERIFY_BEATS, f"{matched} of {VERIFY_BEATS}")
    y = lc.y_samples(group["words"][lc.MEM_Y])
    x = complex_samples(x)
    signed = {name: lc.signed(regs[name], 32) for name in lc.ALIGN_REGS}
    h = np.array([signed[f"farrow{k}"] for k in range(4)], np.int64)
    y1 = am.farrow(y, signed["align_delay"] & 0xFF, h)
    G, d = am.gain_dc(x, y1, VERIFY_WINDOW)
    G_read = complex(signed["gain_i"], signed["gain_q"]) / 2 ** 16
    check(f"{tag}/verify_gain", abs(G_read - G) / abs(G) < 2 ** -12,
          f"got {G_read:.6f}, fit {G:.6f}")
    ytilde = am.reader(y1, complex(signed["dc_i"], signed["dc_q"]),
                       complex(signed["recip_i"], signed["recip_q"]), signed["recip_shift"])
    E, X = am.verify_error(ytilde[VERIFY_WINDOW], x[VERIFY_WINDOW])
    words = group["words"][lc.MEM_ACC]
    got = [lc.signed(sum(w << (32 * k) for k, w in enumerate(words[6 * i:6 * i + 3])), 96)
           for i in range(2)]
    check(f"{tag}/verify_sums", got == [E, X], f"got E {got[0]} X {got[1]}, want {E} {X}")
    level = E / X
    print(f"  bench verify error after the commit {10 * math.log10(level):.2f} dB")
    check(f"{tag}/after_above_old", level > old_levels.max() * (1 + margin),
          f"{level / old_levels.max():.2f} times the highest model level of the old tables")


def converged_coefficients(model, iterations=2):
    return converge(model, iterations, np.random.default_rng(CASE_SEED), report=False)[0]


# Tables 0 and 1 share data tap 0, the other tables repeat table 0 and are masked
CLAMP_TAPS = lc.taps_word([(0, 0), (0, 1)] + [(0, 0)] * 6)
CLAMP_CHAIN = 0
CLAMP_LIMIT = 16384


def gain_clamp_case():
    """Converged tables written unclamped, then regenerated under a gain limit of 1.0.

    Table 0 passes 1.0 from about a quarter of full-scale power, table 1
    stays far below it, so only table 0 is clamped.
    """
    model = LoopModel(CLAMP_CHAIN, CLAMP_TAPS, seed=CASE_SEED)
    coef = converged_coefficients(model)
    case = RollbackCase("verify_gain_clamp", CLAMP_CHAIN, coef, 32767, CLAMP_LIMIT, CLAMP_TAPS)
    case.clamped = [0]
    return case


WRONG_CHAIN = 1


def wrong_table_case():
    """Converged tables in both banks, and software writes the coefficients with Q negated."""
    model = LoopModel(WRONG_CHAIN, seed=CASE_SEED)
    good = converged_coefficients(model)
    case = RollbackCase("verify_wrong_table", WRONG_CHAIN, np.conj(good), sm.RST_GAIN_LIMIT,
                        sm.RST_GAIN_LIMIT)
    case.old = case.model.tables(good)
    return case


# Iterations with the reset settings, each judged against the model

REFINED_CHAIN = 0
REFINED_ITERATIONS = 6
LEVEL_CAPTURES = 64


class RefinedCase:
    """Single iterations from identity tables with the solver as after reset."""

    name = "verify_refined_tables"
    chain = REFINED_CHAIN

    def __init__(self):
        self.model = LoopModel(REFINED_CHAIN, seed=CASE_SEED)
        self.coef = identity_coefficients()
        self.old = self.model.tables(self.coef)
        self.taps, self.shift = lc.RESET_TAPS, 0


def refined_script(case):
    script = lc.base_script()
    prepare(script, case)
    script.write(loop.REG_SEQ_CTRL, lc.SEQ_SINGLE | (case.chain << 4))
    for iteration in range(REFINED_ITERATIONS):
        tag = f"iteration{iteration}"
        script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
        script.write(loop.REG_SEQ_CMD, loop.SEQ_START)
        script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                    label=(tag, "event"))
        script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.IDLE_TIMEOUT, label=(tag, "idle"))
        script.read(sm.REG_IRQ_STATUS, label=(tag, "irq"))
        for memory in (lc.MEM_CURRENT, lc.MEM_PREVIOUS, lc.MEM_PENDING):
            lc.read_memory(script, case.chain, memory, 2 * am.COLUMNS, tag)
    return script


def true_level(model, coef, rng):
    """Mean verify error of the tables of coef over many model captures."""
    gains, slopes, _ = model.tables(coef)
    model.use(gains, slopes)
    alignment = model.align(*model.capture(int(rng.integers(loop.PERIOD)), MAIN_BEATS))
    return float(np.mean([verify_level(model, rng, alignment) for _ in range(LEVEL_CAPTURES)]))


def check_refined_case(case, groups, check, folder):
    """A rollback must reject tables that the model finds worse by more than the margin."""
    rng = np.random.default_rng(CASE_SEED)
    margin = am.RST_VERIFY_MARGIN / 2 ** 16
    for iteration in range(REFINED_ITERATIONS):
        tag = f"iteration{iteration}"
        group = groups[tag]
        irq = group["regs"]["irq"]
        rolled = bool(irq & lc.ROLLBACK)
        current, previous, pending = (lc.coefficient_values(group["words"][memory]) for memory in
                                      (lc.MEM_CURRENT, lc.MEM_PREVIOUS, lc.MEM_PENDING))
        old = true_level(case.model, previous, rng)
        new = true_level(case.model, pending, rng)
        largest = max(np.abs(pending.real).max(), np.abs(pending.imag).max())
        print(f"  {tag}: {'rolled back' if rolled else 'kept'}, model verify error "
              f"{10 * math.log10(old):.2f} dB before, {10 * math.log10(new):.2f} dB for the new "
              f"tables, largest coefficient part {largest:.0f}")
        check(f"{tag}/done", irq & lc.ITER_DONE and not irq & lc.ENGINE_FAILS,
              f"IRQ_STATUS {irq:08x}")
        check(f"{tag}/coefficients", np.array_equal(current, previous if rolled else pending),
              "rollback restores the previous ones" if rolled else "kept as pending")
        if rolled:
            check(f"{tag}/rollback_justified", new > old * (1 + margin),
                  f"new tables {new / old:.2f} times worse in the model")


ROLLBACK_CASES = {"verify_gain_clamp": gain_clamp_case, "verify_wrong_table": wrong_table_case}
CASES = dict.fromkeys(ROLLBACK_CASES) | {RefinedCase.name: None}


def run_case(binary, name):
    if name in ROLLBACK_CASES:
        case = ROLLBACK_CASES[name]()
        script, checker = rollback_script(case), check_rollback_case
    else:
        case = RefinedCase()
        script, checker = refined_script(case), check_refined_case
    # The receiver noise stays on, as in the loop model
    return lc.run_script(binary, name, script, functools.partial(checker, case), plusargs=())


def report_spread(captures):
    results, steady, identity = spread(captures)
    logs = {}
    for chain, sets in results.items():
        ratios = [levels[1::2] / levels[0::2] for levels in sets]
        logs[chain] = np.log(np.concatenate(ratios))
        stats = ratio_statistics(np.concatenate(ratios))
        per_set = ", ".join(f"{np.std(np.log(r)):.3f}" for r in ratios)
        floor = 10 * math.log10(np.median(np.concatenate(sets)))
        print(f"  chain {chain}: floor {floor:.2f} dB, sigma(ln ratio) {stats['sigma']:.4f} "
              f"(table sets {per_set}), median {stats['median']:.4f}, 1 % {stats['p01']:.4f}, "
              f"99 % {stats['p99']:.4f}, 99.9 % {stats['p999']:.4f}, max {stats['max']:.4f} "
              f"({stats['pairs']} pairs)")
    sigma = float(np.std(np.concatenate(list(logs.values()))))
    margin = margin_rule(sigma)
    print(f"  pooled sigma(ln ratio) {sigma:.4f}, margin by the rule {margin} "
          f"({margin / 2 ** 16:.4f}), reset value {am.RST_VERIFY_MARGIN}")
    limit = math.log1p(am.RST_VERIFY_MARGIN / 2 ** 16)
    for chain, log in logs.items():
        print(f"  chain {chain}: {100 * np.mean(log > limit):.2f} % of the pairs beyond the "
              f"reset margin")
    print(f"  all chains: {100 * np.mean(np.concatenate(list(logs.values())) > limit):.2f} %")
    for worse in (2, 3):
        kept = {chain: 100 * np.mean(log + math.log(worse) <= limit) for chain, log in logs.items()}
        print(f"  tables {worse} times worse kept at the reset margin: " + ", ".join(
            f"chain {chain} {value:.2f} %" for chain, value in kept.items()))
    report_steadiness(steady, identity)


def report_steadiness(steady, identity):
    """Largest |g_k| / X_k of steady captures, the threshold rule and the false discards."""
    pooled = np.concatenate([np.concatenate(sets) for sets in steady.values()])
    start = np.concatenate(list(identity.values()))
    rho = rho_rule(start)
    reset = am.RST_STEADY_RHO / 2 ** 16
    for chain, ratio in identity.items():
        print(f"  chain {chain}, identity tables: largest |g_k|/X_k median {np.median(ratio):.5f}, "
              f"99 % {np.quantile(ratio, 0.99):.5f}, max {ratio.max():.5f}, false discards at "
              f"the reset rho {100 * np.mean(ratio > reset):.3f} % ({len(ratio)} captures)")
    for chain, sets in steady.items():
        ratio = np.concatenate(sets)
        print(f"  chain {chain}: largest |g_k|/X_k median {np.median(ratio):.5f}, "
              f"99 % {np.quantile(ratio, 0.99):.5f}, 99.9 % {np.quantile(ratio, 0.999):.5f}, "
              f"max {ratio.max():.5f}, false discards at the reset rho "
              f"{100 * np.mean(ratio > reset):.3f} % ({len(ratio)} captures)")
    print(f"  all chains converged: 99.9 % {np.quantile(pooled, 0.999):.5f}, max {pooled.max():.5f}, "
          f"false discards {100 * np.mean(pooled > reset):.3f} %; identity tables: max "
          f"{start.max():.5f}, false discards {100 * np.mean(start > reset):.3f} %")
    print(f"  rho by the rule {rho} ({rho / 2 ** 16:.5f}), reset value {am.RST_STEADY_RHO}")


def rho_rule(ratio):
    """1.25 times the largest |g_k| / X_k of identity tables, rounded up to 2^-10, in Q0.16."""
    return min(math.ceil(1.25 * float(ratio.max()) * 1024) * 64, 0xFFFF)


def margin_rule(sigma):
    """exp(3 sigma) - 1, rounded up to a multiple of 2^-8, in Q0.16."""
    return min(math.ceil(math.expm1(3 * sigma) * 256) * 256, 0xFFFF)


def main():
    parser = loop.case_arguments(argparse.ArgumentParser(description=__doc__), CASES)
    parser.add_argument("--spread", action="store_true",
                        help="measure the spread of the verify error in the model instead")
    parser.add_argument("--follow", action="store_true",
                        help="model iterations after convergence under the verify rule instead")
    parser.add_argument("--captures", type=int, default=SPREAD_CAPTURES)
    parser.add_argument("--iterations", type=int, default=FOLLOW_ITERATIONS)
    args = parser.parse_args()
    if args.spread:
        report_spread(args.captures)
        return 0
    if args.follow:
        report_follow(args.iterations)
        return 0

    return loop.run_cases(loop.chosen(args, CASES), run_case)


if __name__ == "__main__":
    sys.exit(main())
