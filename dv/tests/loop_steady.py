#!/usr/bin/env python3
"""Closed-loop cases for the steadiness check of the verify captures and the margin of the verify."""
import math
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_control as lcon
import loop_guard as lg
import loop_irq as li
import loop_reset as lr
import loop_verify as lv
from cases_header import load_header
from loop_irq import wait_step

sm = loop.sm
am = lc.am
H = load_header()
MAX32 = 0xFFFFFFFF

BUSY_STEP = H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK
LOADED = H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1
ROLLED = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK

# Before the commit: good tables in use and 3.1 times worse current coefficients
BEFORE_CHAIN = lg.STEP_CHAIN
# After the commit: current coefficients and the tables in use agree, and MU is zero
AFTER_CHAIN = 2
AFTER_SEED = 130

# A retry costs the hold-off and a whole try, which no decide comes near
HOLDOFF = 8192
TRIES = 3
SLOT = 5 * loop.PERIOD
POLL = 16
# Cycles a rollback may add to decide over a kept iteration (swap back and restore)
DECIDE_SLACK = 1024

VERIFY_BEATS = am.VERIFY_BEATS
WINDOW = am.VERIFY_WINDOW
# Feedback samples from the actuator input to the captured y of the same window sample
FEEDBACK_DELAY = lc.ORX_REGISTERS + lc.ORX_DELAY + lc.ORX_FRAC
# The receiver computes a beat one cycle before the capture takes it
ORX_LEAD = 1
# A capture starts 16 quiet cycles after its step is entered, seen up to a poll late
QUIET = 16
LONG = 100_000_000

# Where a disturbance lands, as a fraction of the window. A -1 dB step inside
# the first or last segment can stay below the reset STEADY_RHO, so the steps
# fall an eighth of the window in from either end, where whole segments see it.
POSITIONS = {"start": 1 / 8, "middle": 1 / 2, "end": 7 / 8}
# Disturbance: (gain in dB, cycles), the steps lasting to the end of the run
DISTURBANCES = {"step_1db": (-1.0, LONG), "step_10db": (-10.0, LONG),
                "dropout": (-300.0, 100)}
SHORT_DROPOUT = 20
# Centre of segment 7, so the short dropout stays inside one segment
SHORT_AT = WINDOW.start + 7 * am.SEGMENT + am.SEGMENT // 2


def window_cycle(capture_start, sample):
    """Receiver cycle whose beat holds the feedback of window sample n of a capture."""
    return capture_start + round((sample + FEEDBACK_DELAY) / 3) - ORX_LEAD


def position_sample(fraction):
    return WINDOW.start + round(fraction * (WINDOW.stop - WINDOW.start))


# Script pieces

def base_script(tries=TRIES):
    """Both chains prepared, the same for every run, so each run starts on the same beat."""
    script = lg.wrong_tables_script(BEFORE_CHAIN)
    lr.prepare_chain(script, AFTER_CHAIN, after_coefficients())
    script.write(H.SBD_REG_RETRY, HOLDOFF << H.SBD_RETRY_HOLDOFF_SHIFT | tries)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    for addr in li.DISCARDS.values():
        script.write(addr, 0)
    script.first = (script.cycle + 4096) & ~15
    return script


def after_coefficients():
    return lc.coefficients(lc.RESET_TAPS, AFTER_SEED)


def iteration(script, tag, chain, slot, watch_discard=False, commits=True):
    """One single iteration from the start of a slot, to idle, with its closing reads."""
    lg.arm_single(script, chain)
    lc.align_to_beat(script, script.first + slot * SLOT, (tag, "aligned"), 2 * SLOT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    wait_step(script, tag, H.SBD_STEP_VERIFY_BEFORE, "at_verify_before")
    if watch_discard:
        # The first discard shows while the step still reads verify before
        script.wait(H.SBD_REG_DISCARD_UNSTEADY, MAX32, 0, lc.ITER_TIMEOUT, not_equal=True,
                    label=(tag, "discarded"))
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "after_discard"))
    if commits:
        wait_step(script, tag, H.SBD_STEP_COMMIT, "at_commit")
        wait_step(script, tag, H.SBD_STEP_VERIFY_AFTER, "at_verify_after")
    li.finish(script, tag, chain)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV, H.SBD_MEM_PENDING):
        lc.read_memory(script, chain, memory, 2 * am.COLUMNS, tag)


def capture_reads(script, tag, chain):
    for name, addr in lc.ALIGN_REGS.items():
        script.read(addr, label=(tag, name))
    lc.read_memory(script, chain, H.SBD_MEM_Z, 3 * VERIFY_BEATS, tag)
    lc.read_memory(script, chain, H.SBD_MEM_Y, 3 * VERIFY_BEATS, tag)


def calibration_script():
    """Both chains undisturbed: the reference length of each iteration and its capture times."""
    script = base_script()
    iteration(script, "after", AFTER_CHAIN, 0)
    capture_reads(script, "after", AFTER_CHAIN)
    iteration(script, "before", BEFORE_CHAIN, 1)
    capture_reads(script, "before", BEFORE_CHAIN)
    return script


def disturbed_script(chain, burst, watch_discard, tries=TRIES):
    script = base_script(tries)
    iteration(script, "run", chain, 0, watch_discard, commits=tries > 1)
    capture_reads(script, "run", chain)
    lcon.settle_and_dump(script, "final", chain)
    script.plusargs = burst_plusargs(*burst)
    return script


def burst_plusargs(start, cycles, gain_db):
    return [f"+orx_burst_start={start}", f"+orx_burst_cycles={cycles}",
            f"+orx_burst_db={gain_db}"]


# Read-back analysis

def capture_start(check, tag, group, chain, entry):
    """Cycle of the first verify beat in the x buffer, the one nearest the cycle entry."""
    beats, _ = loop.stimulus(chain)
    x = loop.model_drive(beats)
    captured = lc.capture_beats(group["words"][H.SBD_MEM_Z])
    runs = lc.find_run(x, captured)
    start, matched = max(runs, key=lambda run: run[1]) if runs else (None, 0)
    check(f"{tag}/capture_is_x", matched == VERIFY_BEATS, f"{matched} of {VERIFY_BEATS} beats")
    if start is None:
        return None
    # Buffer word 0 holds the x of the beat on m_dac_data in the capture's first cycle
    base = start + sm.DP_LAT
    return base + round((entry - base) / loop.PERIOD) * loop.PERIOD


def steadiness(check, tag, group, chain):
    """g_k and X_k of the capture in the buffers, from the alignment values read back."""
    regs = {name: lc.signed(group["regs"][name], 32) for name in lc.ALIGN_REGS}
    x = lv.complex_samples(lc.capture_beats(group["words"][H.SBD_MEM_Z]))
    y = lc.y_samples(group["words"][H.SBD_MEM_Y])
    h = np.array([regs[f"farrow{k}"] for k in range(4)], np.int64)
    y1 = am.farrow(y, regs["align_delay"] & 0xFF, h)
    G, _ = am.gain_dc(x, y1, WINDOW)
    G_read = complex(regs["gain_i"], regs["gain_q"]) / 2 ** 16
    check(f"{tag}/verify_gain", abs(G_read - G) < 2 ** -12 * abs(G),
          f"read {G_read:.6f}, fit of the buffers {G:.6f}")
    ytilde = am.reader(y1, complex(regs["dc_i"], regs["dc_q"]),
                       complex(regs["recip_i"], regs["recip_q"]), regs["recip_shift"])
    return am.steadiness_sums(ytilde[WINDOW], x[WINDOW])


def worst_segment(g, X):
    ratios = [math.hypot(*part) / total for part, total in zip(g, X)]
    return int(np.argmax(ratios)), max(ratios)


def check_unsteady(check, tag, group, chain, rho=None):
    rho = H.SBD_RST_STEADY_RHO if rho is None else rho
    g, X = steadiness(check, tag, group, chain)
    segment, ratio = worst_segment(g, X)
    check(f"{tag}/model_unsteady", am.unsteady(g, X, rho),
          f"largest |g_k|/X_k {ratio:.4f} in segment {segment}, rho {rho / 2 ** 16:.4f}")
    return g, X


def act_after_rollback(act):
    """A rolled-back iteration leaves the shadow bank marked not loaded."""
    return act & (LOADED | H.SBD_ACT_STATUS_PENDING) == \
        H.SBD_ACT_STATUS_LOADED0 << (act & H.SBD_ACT_STATUS_BANK)


def check_end(check, tag, regs, bits, discards, skipped=0):
    got = regs["irq"] & li.ENGINE
    check(f"{tag}/engine_bits", got == bits, f"got {li.names(got)}, want {li.names(bits)}")
    li.check_discards(check, tag, regs, discards)
    li.check_idle(check, tag, regs, skipped)


def after_discards(check, tag, group, chain, before=0):
    """Discards expected with the capture after the commit in the buffers, from the model."""
    g, X = steadiness(check, tag, group, chain)
    segment, ratio = worst_segment(g, X)
    unsteady = am.unsteady(g, X, H.SBD_RST_STEADY_RHO)
    print(f"  info {tag}: capture after the commit {'unsteady' if unsteady else 'steady'} in "
          f"the model, largest |g_k|/X_k {ratio:.4f} in segment {segment}")
    count = before + int(unsteady)
    return {"unsteady": count} if count else {}


def check_coefficients(check, tag, group, coef):
    current = lc.coefficient_values(group["words"][H.SBD_MEM_COEF])
    check(f"{tag}/current_kept", np.array_equal(current, coef),
          lc.first_difference(current, coef))


def step_cycles(group):
    cycles = group["cycles"]
    return {name: cycles[f"at_{name}"] for name in ("verify_before", "commit", "verify_after")
            if f"at_{name}" in cycles}


def reference(groups, check):
    """Capture starts and lengths of the undisturbed iterations, as cycles of a run in slot 0."""
    result = {}
    for tag, chain, slot in (("after", AFTER_CHAIN, 0), ("before", BEFORE_CHAIN, 1)):
        group = groups[tag]
        regs = group["regs"]
        steps = {name: cycle - slot * SLOT for name, cycle in step_cycles(group).items()}
        result[tag] = dict(iter_cycles=regs["iter_cycles"], steps=steps,
                           verify_before_length=steps["commit"] - steps["verify_before"])
        if tag == "before":
            # Rolled back, as the model finds these tables 3.1 times worse, by the compare
            # or, where their error makes the capture after the commit unsteady, at once
            check_end(check, "calibration/before", regs, ROLLED,
                      after_discards(check, "calibration/before", group, chain))
            result[tag]["capture"] = steps["verify_before"] + QUIET // 2
        else:
            check_end(check, "calibration/after", regs, H.SBD_IRQ_ITER_DONE, {})
            start = capture_start(check, "calibration/after", group, chain,
                                  step_cycles(group)["verify_after"])
            result[tag]["capture"] = None if start is None else start - slot * SLOT
            g, X = steadiness(check, "calibration/after", group, chain)
            segment, ratio = worst_segment(g, X)
            check("calibration/after_steady", not am.unsteady(g, X, H.SBD_RST_STEADY_RHO),
                  f"largest |g_k|/X_k {ratio:.4f} in segment {segment}")
        print(f"  info calibration/{tag}: ITER_CYCLES {regs['iter_cycles']}, steps "
              f"{steps}, capture from {result[tag]['capture']} cycles after the start")
    return result


CALIBRATION = "steady_calibration"


def run_calibration(binary):
    """The undisturbed reference, run once a test run and shared by the cases that ask."""
    script = calibration_script()

    def calibration():
        found = {}

        def analyse(groups, check, folder):
            found["reference"] = reference(groups, check)

        failed = lc.run_script(binary, CALIBRATION, script, analyse)
        usable = found.get("reference", {}).get("after", {}).get("capture") is not None
        return (found if usable else None), failed

    found, failed = loop.shared(binary, CALIBRATION, script.text() + " ".join(lc.QUIET_RECEIVER),
                                calibration)
    return found, [f"calibration:{failure}" for failure in failed]


# Disturbances before and after the commit

def before_run(binary, name, ref, burst, tag, tries=TRIES):
    """Wrong tables and a disturbance in the first verify-before try. With a further try
    it is discarded and retried and the tables roll back, as the only try the chain is
    skipped and the try stays in the buffers."""
    script = disturbed_script(BEFORE_CHAIN, burst, watch_discard=True, tries=tries)
    start = burst[0]
    good, wrong = lg.bypass_coefficients()

    def analyse(groups, check, folder):
        group = groups["run"]
        regs = group["regs"]
        steps = step_cycles(group)

        # The first try sees the disturbance and is discarded at its end
        first_try = ref["before"]["verify_before_length"]
        discarded = group["cycles"]["discarded"] - steps["verify_before"]
        check(f"{tag}/in_first_try", steps["verify_before"] < start
              and abs(discarded - first_try) <= 4 * POLL,
              f"verify before from {steps['verify_before']}, disturbance from {start}, "
              f"discard seen {discarded} cycles in, an undisturbed try takes {first_try}")
        after = regs["after_discard"]
        if tries > 1:
            check(f"{tag}/still_verify_before", after & BUSY_STEP
                  == H.SBD_SEQ_STATUS_BUSY | H.SBD_STEP_VERIFY_BEFORE, f"SEQ_STATUS {after:08x}")
            check_end(check, tag, regs, ROLLED,
                      after_discards(check, tag, group, BEFORE_CHAIN, before=1))

            # One retry: verify before lasts two tries and the hold-off
            length = steps["commit"] - steps["verify_before"]
            want = HOLDOFF + 2 * first_try
            extra = regs["iter_cycles"] - ref["before"]["iter_cycles"]
            check(f"{tag}/one_retry", abs(length - want) <= 4 * POLL,
                  f"verify before {length} cycles, hold-off and two tries {want}, ITER_CYCLES "
                  f"{extra} over the undisturbed run")
        else:
            check_end(check, tag, regs, ROLLED | H.SBD_IRQ_SKIPPED, {"unsteady": 1},
                      skipped=1 << BEFORE_CHAIN)
            begin = capture_start(check, tag, group, BEFORE_CHAIN, steps["verify_before"])
            want = ref["before"]["capture"]
            check(f"{tag}/try_in_buffer", begin is not None and abs(begin - want) <= POLL,
                  f"capture from cycle {begin}, about {want} expected")
            check_unsteady(check, tag, group, BEFORE_CHAIN)
        check(f"{tag}/shadow_dropped", act_after_rollback(regs["act_status"]),
              f"ACT_STATUS {regs['act_status']:x}")
        check_coefficients(check, tag, group, wrong)
        lcon.check_dac(check, f"{tag}/final", dict(zip(script.dump_tags,
                       loop.read_dumps(folder))).get("final"), BEFORE_CHAIN, good, wrong)

    return lc.run_script(binary, f"{name}_{tag}", script, analyse,
                         plusargs=lc.QUIET_RECEIVER + script.plusargs)


def after_run(binary, name, ref, burst, tag):
    """Tables no worse than the ones in use, a disturbance in verify after: rolled back at once."""
    script = disturbed_script(AFTER_CHAIN, burst, watch_discard=False)
    start = burst[0]
    coef = after_coefficients()

    def analyse(groups, check, folder):
        group = groups["run"]
        regs = group["regs"]
        steps = step_cycles(group)
        check(f"{tag}/in_verify_after", steps["verify_after"] < start,
              f"verify after from {steps['verify_after']}, disturbance from {start}")
        check_end(check, tag, regs, ROLLED, {"unsteady": 1})

        # No retry: the buffers hold the try that saw the disturbance, and decide follows it
        begin = capture_start(check, tag, group, AFTER_CHAIN, steps["verify_after"])
        want = ref["after"]["capture"]
        check(f"{tag}/first_try_kept_in_buffer", begin == want,
              f"capture from cycle {begin}, the undisturbed first try from {want}")
        extra = regs["iter_cycles"] - ref["after"]["iter_cycles"]
        check(f"{tag}/no_retry", extra <= DECIDE_SLACK,
              f"ITER_CYCLES {extra} over the undisturbed run, a retry adds over {HOLDOFF}")
        check_unsteady(check, tag, group, AFTER_CHAIN)
        check(f"{tag}/shadow_dropped", act_after_rollback(regs["act_status"]),
              f"ACT_STATUS {regs['act_status']:x}")
        check_coefficients(check, tag, group, coef)
        lcon.check_dac(check, f"{tag}/final", dict(zip(script.dump_tags,
                       loop.read_dumps(folder))).get("final"), AFTER_CHAIN, coef)

    return lc.run_script(binary, f"{name}_{tag}", script, analyse,
                         plusargs=lc.QUIET_RECEIVER + script.plusargs)


def placed(ref, side, sample, cycles, gain_db, centred=False):
    """Burst (start, cycles, dB) whose edge, or centre, meets window sample n of a capture."""
    begin = window_cycle(ref[side]["capture"], sample)
    if centred:
        begin -= cycles // 2
    return begin, cycles, gain_db


def disturbance_case(kind, side):
    gain_db, cycles = DISTURBANCES[kind]
    centred = cycles < LONG
    run = before_run if side == "before" else after_run

    def case(binary, name):
        found, failures = run_calibration(binary)
        if found is None:
            return failures or ["calibration"]
        for position, fraction in POSITIONS.items():
            burst = placed(found["reference"], side, position_sample(fraction), cycles, gain_db,
                           centred)
            failed = run(binary, name, found["reference"], burst, position)
            failures += [f"{position}:{failure}" for failure in failed]
        if side == "before":
            # The middle one again as the only try, which the buffers then keep for the model
            burst = placed(found["reference"], side, position_sample(POSITIONS["middle"]), cycles,
                           gain_db, centred)
            failed = before_run(binary, name, found["reference"], burst, "last_try", tries=1)
            failures += [f"last_try:{failure}" for failure in failed]
        return failures
    return case


def short_dropout_case(binary, name):
    found, failures = run_calibration(binary)
    if found is None:
        return failures or ["calibration"]
    burst = placed(found["reference"], "before", SHORT_AT, SHORT_DROPOUT,
                   DISTURBANCES["dropout"][0], centred=True)
    for tag, tries in (("short", TRIES), ("short_last_try", 1)):
        failed = before_run(binary, name, found["reference"], burst, tag, tries)
        failures += [f"{tag}:{failure}" for failure in failed]
    return failures


def at_once_case(binary, name):
    """A -10 dB step in the middle of verify after, with tries and hold-off to spare."""
    found, failures = run_calibration(binary)
    if found is None:
        return failures or ["calibration"]
    burst = placed(found["reference"], "after", position_sample(0.5), LONG,
                   DISTURBANCES["step_10db"][0])
    return failures + after_run(binary, name, found["reference"], burst, "at_once")


# Every try before the commit unsteady

def all_tries_script():
    """A threshold that no capture meets, on tables the compare would keep."""
    script = base_script()
    script.write(H.SBD_REG_STEADY_RHO, 1)
    lg.arm_single(script, AFTER_CHAIN)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    wait_step(script, "run", H.SBD_STEP_VERIFY_BEFORE, "at_verify_before")
    li.finish(script, "run", AFTER_CHAIN)
    script.read(H.SBD_REG_IRQ_STATUS, label=("run", "irq"))
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PENDING):
        lc.read_memory(script, AFTER_CHAIN, memory, 2 * am.COLUMNS, "run")
    capture_reads(script, "run", AFTER_CHAIN)
    script.write(H.SBD_REG_STEADY_RHO, H.SBD_RST_STEADY_RHO)
    lcon.settle_and_dump(script, "final", AFTER_CHAIN)
    return script


def all_tries_case(binary, name):
    script = all_tries_script()
    return lc.run_script(binary, name, script, check_all_tries(script))


def check_all_tries(script):
    coef = after_coefficients()

    def analyse(groups, check, folder):
        group = groups["run"]
        regs = group["regs"]
        check_end(check, "run", regs, ROLLED | H.SBD_IRQ_SKIPPED, {"unsteady": TRIES},
                  skipped=1 << AFTER_CHAIN)
        check("run/iter_cycles", 0 < regs["iter_cycles"] <= lc.ITER_BUDGET + 2 * HOLDOFF,
              f"ITER_CYCLES {regs['iter_cycles']}")
        check("run/bank_kept", act_after_rollback(regs["act_status"])
              and regs["act_status"] & H.SBD_ACT_STATUS_BANK, f"ACT_STATUS {regs['act_status']:x}")
        check_coefficients(check, "run", group, coef)

        # The last try is in the buffers: unsteady at a threshold of 2^-16, steady at the reset one
        g, X = check_unsteady(check, "run", group, AFTER_CHAIN, rho=1)
        segment, ratio = worst_segment(g, X)
        check("run/steady_at_reset_rho", not am.unsteady(g, X, H.SBD_RST_STEADY_RHO),
              f"largest |g_k|/X_k {ratio:.4f} in segment {segment}")
        windows = dict(zip(script.dump_tags, loop.read_dumps(folder)))
        lcon.check_dac(check, "final", windows.get("final"), AFTER_CHAIN, coef)
    return analyse


# Software tables worse than the ones in use by a set factor

WORSE_CHAINS = ((0, 0), (3, 1))
WORSE_COLUMN = 1
WORSE_DIRECTION = 6000
WORSE_CAPTURES = 128
WORSE_STEPS = 14
WORSE_TOLERANCE = 0.03
WORSE_SEED = 131
DUMP_BEATS = 2048


class WorseCase:
    """Converged tables in use, and current coefficients whose tables the model finds
    factor times worse, found by bisection along one order-1 coefficient."""

    def __init__(self, chain, shift, factor):
        self.chain, self.shift, self.factor = chain, shift, factor
        self.taps = lc.RESET_TAPS
        self.model = lv.LoopModel(chain, shift=shift, seed=WORSE_SEED + chain)
        rng = np.random.default_rng(WORSE_SEED)
        self.good = lv.converge(self.model, lv.CONVERGE_ITERATIONS, rng, report=False)[0]
        self.old = self.model.tables(self.good)
        self.starts = rng.integers(loop.PERIOD, size=WORSE_CAPTURES)
        self.base = self.level(self.good)
        low, high = 0.0, 1.0
        for _ in range(WORSE_STEPS):
            middle = (low + high) / 2
            if self.level(self.scaled(middle)) / self.base < factor:
                low = middle
            else:
                high = middle
        self.coef = self.scaled(high)
        self.ratio = self.level(self.coef) / self.base

    def scaled(self, amount):
        coef = self.good.copy()
        coef[WORSE_COLUMN] += round(amount * WORSE_DIRECTION)
        return coef

    def level(self, coef):
        """Mean E/X of the tables of coef over the same capture points."""
        model = self.model
        model.use(*model.tables(coef)[:2])
        alignment = model.align(*model.capture(int(self.starts[0]), lv.MAIN_BEATS))
        levels = []
        for start in self.starts:
            E, X = model.verify(int(start), alignment)
            levels.append(E / X)
        return float(np.mean(levels))


def worse_script(cases):
    script = lc.base_script()
    script.write(H.SBD_REG_MU, 0)
    script.write(H.SBD_REG_REFINE, 0)
    for case in cases:
        lv.prepare(script, case)
    for case in cases:
        tag = f"chain{case.chain}"
        lg.start_single(script, case.chain)
        li.finish(script, tag, case.chain)
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
        lc.read_memory(script, case.chain, H.SBD_MEM_COEF, 2 * am.COLUMNS, tag)
        script.at(script.cycle + 2 * sm.DP_LAT)
        script.dump(DUMP_BEATS, 1 << case.chain, tag)
    return script


def check_worse(script, cases):
    def analyse(groups, check, folder):
        windows = dict(zip(script.dump_tags, loop.read_dumps(folder)))
        for case in cases:
            tag = f"chain{case.chain}"
            check(f"{tag}/model_factor", abs(case.ratio / case.factor - 1) <= WORSE_TOLERANCE,
                  f"the model finds the new tables {case.ratio:.2f} times worse")
            group = groups[tag]
            regs = group["regs"]
            check_end(check, tag, regs, ROLLED, {})
            check(f"{tag}/shadow_dropped", act_after_rollback(regs["act_status"]),
                  f"ACT_STATUS {regs['act_status']:x}")
            check_coefficients(check, tag, group, case.coef)
            window = windows.get(tag)
            if window is None or not window["complete"]:
                check(f"{tag}/dump", False, "dump window missing")
            else:
                check(f"{tag}/dac_old_tables", *lv.dac_check(window, case, case.old))
    return analyse


def worse_case(factor):
    def case(binary, name):
        cases = [WorseCase(chain, shift, factor) for chain, shift in WORSE_CHAINS]
        script = worse_script(cases)
        # The receiver noise stays on, as in the model of the margin
        return lc.run_script(binary, name, script, check_worse(script, cases), plusargs=())
    return case


CASES = {f"steady_{kind}_{side}": disturbance_case(kind, side)
         for kind in DISTURBANCES for side in ("before", "after")}
CASES.update({
    "steady_dropout_short": short_dropout_case,
    "steady_after_at_once": at_once_case,
    "steady_all_tries": all_tries_case,
    "steady_worse_2x": worse_case(2),
    "steady_worse_3x": worse_case(3),
})


def run_case(binary, name):
    return CASES[name](binary, name)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
