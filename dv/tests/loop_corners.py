#!/usr/bin/env python3
"""Closed-loop corner cases of the adaptation engine: skips, retries, pivot failure, delay."""
import bisect
import os
import sys

import numpy as np

import loop
import loop_cases as lc
import sbd_adapt_model as am
import sbd_waveform as wf

sm = loop.sm

PERIOD = loop.PERIOD
CAPTURE_BEATS = lc.CAPTURE_BEATS
POLL = 16

# Registers beyond those of loop.py and loop_cases.py
REG_CLIP_MAX = 0x054
DISCARDS = (("tdd", 0x080), ("obs", 0x084), ("clip", 0x088), ("lowpwr", 0x08C))
REG_DISCARD = dict(DISCARDS)
SETTLE = 512
CLIP_MAX = 16
DEFAULT_TRIES = 3
DEFAULT_HOLDOFF = 1024


def retry_word(tries, holdoff):
    return (holdoff << 16) | tries


# Script pieces

def base_script():
    script = lc.base_script()
    script.write(sm.REG_IRQ_ENABLE, loop.IRQ_ENGINE)
    return script


def start_single(script, tag, chain, beat=None):
    """Single iteration on a chain, started at a given beat count when one is given."""
    script.write(loop.REG_SEQ_CTRL, lc.SEQ_SINGLE | (chain << 4))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    if beat is not None:
        lc.align_to_beat(script, beat, (tag, "aligned"), 3 * PERIOD)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)


def read_outcome(script, tag):
    """Status after the iteration, then the discard counters, which are cleared."""
    for name, addr in (("irq", sm.REG_IRQ_STATUS), ("status", loop.REG_SEQ_STATUS),
                       ("iter_cycles", loop.REG_ITER_CYCLES)):
        script.read(addr, label=(tag, name))
    for name, addr in DISCARDS:
        script.read(addr, label=(tag, name))
        script.write(addr, 0)


def end_single(script, tag):
    script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "event"))
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.IDLE_TIMEOUT, label=(tag, "idle"))
    read_outcome(script, tag)


def stop_after_capture(script, tag):
    """Stop once the capture has been taken, which leaves the engine idle after align."""
    script.wait(loop.REG_SEQ_STATUS, 0xF, lc.SEQ_STEP_ALIGN, lc.STEP_TIMEOUT, label=(tag, "align"))
    script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.IDLE_TIMEOUT, label=(tag, "idle"))
    read_outcome(script, tag)


def read_coefficients(script, chain, tag):
    lc.read_memory(script, chain, lc.MEM_CURRENT, 2 * am.COLUMNS, tag)


# Read-back checks

def engine_names(bits):
    return loop.irq_names(bits) or "none"


def check_outcome(check, tag, regs, chain, irq, discards, iter_cycles=0, skipped=None,
                  either=0):
    """Engine status bits, discard counts and ITER_CYCLES; bits in either may go both ways."""
    got = regs["irq"] & loop.IRQ_ENGINE
    check(f"{tag}/irq", got & ~either == irq, f"got {engine_names(got)}, want {engine_names(irq)}"
          + (f" (and maybe {engine_names(either)})" if either else ""))
    counts = {name: regs[name] for name, _ in DISCARDS}
    want = {name: discards.get(name, 0) for name, _ in DISCARDS}
    check(f"{tag}/discards", counts == want, f"got {counts}, want {want}")
    if iter_cycles is not None:
        check(f"{tag}/iter_cycles", regs["iter_cycles"] == iter_cycles,
              f"ITER_CYCLES {regs['iter_cycles']}, want {iter_cycles}")
    status = regs["status"]
    check(f"{tag}/idle", status & (loop.SEQ_BUSY | 0xF) == 0, f"SEQ_STATUS {status:08x}")
    if skipped is not None:
        field = (status >> 16) & 0xF
        check(f"{tag}/skipped_field", bool(field >> chain & 1) == skipped,
              f"SEQ_STATUS[19:16] {field:x}, chain {chain} {'' if skipped else 'not '}expected")


def dump_matches_tables(check, tag, window, chain, beats, coef, taps=lc.RESET_TAPS):
    """DAC beats of a dump against the actuator model with the tables written by the script."""
    valid, dac, _ = window["chains"][chain]
    x = loop.model_drive(beats)
    z = lc.periodic_actuator(x, *lc.chain_tables(coef, taps, 0))
    index = (window["start"] + np.arange(len(dac)) - sm.DP_LAT) % PERIOD
    wrong = int(np.any(dac != z[index], axis=(1, 2)).sum())
    moved = int(np.any(x[index] != z[index], axis=(1, 2)).sum())
    check(f"{tag}/dac_equals_tables", valid.all() and wrong == 0,
          f"{wrong} of {len(dac)} beats differ, the tables change {moved} beats")


def irq_changes(folder):
    changes = []
    with open(os.path.join(folder, "irq.txt")) as handle:
        for line in handle:
            cycle, level = line.split()
            changes.append((int(cycle), int(level)))
    return changes


def check_irq_pin(check, groups, folder):
    """irq in the setup cycle of every IRQ_STATUS read against the enabled engine bits read."""
    changes = irq_changes(folder)
    cycles = [cycle for cycle, _ in changes]
    wrong = []
    reads = 0
    for tag, group in groups.items():
        if "irq" not in group["regs"] or "irq" not in group["cycles"]:
            continue
        setup = group["cycles"]["irq"] - 1
        index = bisect.bisect_right(cycles, setup) - 1
        level = changes[index][1] if index >= 0 else 0
        want = int(bool(group["regs"]["irq"] & loop.IRQ_ENGINE))
        reads += 1
        if level != want:
            wrong.append(f"{tag}: irq {level} with IRQ_STATUS {group['regs']['irq']:08x}")
    check("irq_pin", reads > 0 and not wrong, "; ".join(wrong[:4]) or f"{reads} reads")


# Case 1: singular matrices

ZERO_CHAIN, LOW_CHAIN, TDD_CHAIN, FULL_CHAIN = 0, 1, 2, 3
# At -46 dBFS the largest aligned sample stays below 812 counts, so a2 * a and
# ytilde * a2 round to zero and every order 2 and 3 column of A is empty.
# The envelopes still carry enough to pass the delay search.
LOW_RMS = 0.005
SINGULAR_DUMP = 4096


def singular_stimulus(chain):
    beats, valid = loop.stimulus(chain)
    if chain == ZERO_CHAIN:
        beats = np.zeros_like(beats)
    elif chain == LOW_CHAIN:
        iq = wf.ofdm_2x100(3 * PERIOD, rms=LOW_RMS, seed=loop.SEEDS[chain], filtered=True)
        beats = wf.to_beats(iq)
    elif chain == TDD_CHAIN:
        valid = np.zeros_like(valid)
    return beats, valid


def singular_coefficients(chain):
    return lc.coefficients(lc.RESET_TAPS, 10 + chain)


def singular_script():
    script = base_script()
    script.write(lc.REG_REFINE, 0)
    for chain in (ZERO_CHAIN, LOW_CHAIN, TDD_CHAIN, FULL_CHAIN):
        lc.prepare_chain(script, chain, lc.RESET_TAPS, 0, singular_coefficients(chain))
        read_coefficients(script, chain, f"written{chain}")

    # One whole iteration first, so that ITER_CYCLES has a value to keep
    start_single(script, "full", FULL_CHAIN)
    end_single(script, "full")

    # Low-power rule at its reset value
    for chain in (ZERO_CHAIN, LOW_CHAIN, TDD_CHAIN):
        start_single(script, f"rule{chain}", chain)
        end_single(script, f"rule{chain}")

    # Without it the zero capture reaches the delay search and the low one the solver
    script.write(lc.REG_LOW_POWER, 0)
    for chain in (ZERO_CHAIN, LOW_CHAIN, TDD_CHAIN):
        tag = f"norule{chain}"
        start_single(script, tag, chain)
        end_single(script, tag)
        for name, addr in lc.ALIGN_REGS.items():
            script.read(addr, label=(tag, name))
        if chain == LOW_CHAIN:
            lc.read_results(script, tag, chain)
        else:
            read_coefficients(script, chain, tag)
        if chain == ZERO_CHAIN:
            lc.read_memory(script, chain, lc.MEM_Z, 3 * CAPTURE_BEATS, tag)
            lc.read_memory(script, chain, lc.MEM_Y, 3 * CAPTURE_BEATS, tag)
        script.read(sm.chain_addr(chain, sm.REG_ACT_STATUS), label=(tag, "act_status"))

    # Both banks of the low-level chain, the active one and then the other after a swap
    script.at(script.cycle + 2 * sm.DP_LAT)
    script.dump(SINGULAR_DUMP, 1 << LOW_CHAIN)
    status = sm.chain_addr(LOW_CHAIN, sm.REG_ACT_STATUS)
    loop.commit(script, LOW_CHAIN, 0)
    script.wait(status, 0x2, 0, 2000, label=("swap", "done"))
    script.read(status, label=("swap", "act_status"))
    script.at(script.cycle + 2 * sm.DP_LAT)
    script.dump(SINGULAR_DUMP, 1 << LOW_CHAIN)

    # Continuous mode moves on past the skipped chain
    script.write(lc.REG_LOW_POWER, lc.RST_LOW_POWER)
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(loop.REG_SEQ_CTRL, loop.SEQ_CONTINUOUS | ((1 << TDD_CHAIN | 1 << FULL_CHAIN) << 8))
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)
    for index in range(2):
        tag = f"round{index}"
        script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                    label=(tag, "event"))
        script.read(sm.REG_IRQ_STATUS, label=(tag, "irq"))
        script.read(loop.REG_SEQ_STATUS, label=(tag, "status"))
        script.write(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.STEP_TIMEOUT, label=("round", "idle"))
    return script


def check_singular_case(groups, check, folder):
    tries = DEFAULT_TRIES
    full = groups["full"]["regs"]
    cycles = full["iter_cycles"]
    check("full/iter_done", full["irq"] & lc.ITER_DONE and cycles > 0,
          f"{engine_names(full['irq'] & loop.IRQ_ENGINE)}, ITER_CYCLES {cycles}")

    rule_reason = {ZERO_CHAIN: "lowpwr", LOW_CHAIN: "lowpwr", TDD_CHAIN: "tdd"}
    for chain in rule_reason:
        written = groups[f"written{chain}"]["words"][lc.MEM_CURRENT]
        lc.check_coefficients(check, f"written{chain}/coefficients", written,
                              singular_coefficients(chain))
    for chain, reason in rule_reason.items():
        check_outcome(check, f"rule{chain}", groups[f"rule{chain}"]["regs"], chain, lc.SKIPPED,
                      {reason: tries}, cycles, skipped=True)

    # Zero capture: every lag of R is zero, so the peak is at lag -1 and alignment fails
    tag = f"norule{ZERO_CHAIN}"
    group = groups[tag]
    z = lc.z_samples(group["words"][lc.MEM_Z])
    y = lc.y_samples(group["words"][lc.MEM_Y])
    fail = am.peak_and_fraction(am.xcorr(*am.envelopes(z, y)), lc.ALIGN_RATIO)[4]
    check(f"{tag}/capture_zero", not z.any() and y.any(),
          f"{np.count_nonzero(z)} z samples non-zero")
    check(f"{tag}/model_align_fails", fail)
    check_outcome(check, tag, group["regs"], ZERO_CHAIN, lc.ALIGN_FAIL if fail else lc.ITER_DONE,
                  {}, cycles)
    lc.check_coefficients(check, f"{tag}/coefficients", group["words"][lc.MEM_CURRENT],
                          singular_coefficients(ZERO_CHAIN))
    check(f"{tag}/act_status", group["regs"]["act_status"] & 0xF == 0xD,
          f"ACT_STATUS {group['regs']['act_status']:x}")

    # Low-level capture: aligned, accumulated bit for bit, and empty columns in A
    tag = f"norule{LOW_CHAIN}"
    group = groups[tag]
    m = lc.model_capture(group, lc.RESET_TAPS)
    lc.check_alignment(check, tag, m)
    lc.check_accumulators(check, tag, m)
    empty = int(np.sum(np.diag(m["A"]).real <= 0))
    check(f"{tag}/model_empty_columns", empty > 0, f"{empty} diagonal entries of A not positive")
    check_outcome(check, tag, group["regs"], LOW_CHAIN, lc.PIVOT_FAIL, {}, cycles)
    current = m["data"]["current"]
    want = singular_coefficients(LOW_CHAIN)
    check(f"{tag}/coefficients", np.array_equal(current, want), lc.first_difference(current, want))
    check(f"{tag}/act_status", group["regs"]["act_status"] & 0xF == 0xD,
          f"ACT_STATUS {group['regs']['act_status']:x}")

    # TDD-off capture: still discarded for TDD, the low-power rule plays no part
    tag = f"norule{TDD_CHAIN}"
    group = groups[tag]
    check_outcome(check, tag, group["regs"], TDD_CHAIN, lc.SKIPPED, {"tdd": tries}, cycles,
                  skipped=True)
    lc.check_coefficients(check, f"{tag}/coefficients", group["words"][lc.MEM_CURRENT],
                          singular_coefficients(TDD_CHAIN))

    # Tables of both banks as written
    swap = groups["swap"]["regs"]["act_status"]
    check("swap/bank_changed", swap & 0x3 == 0, f"ACT_STATUS {swap:x}")
    windows = loop.read_dumps(folder)
    check("dump_windows", len(windows) == 2 and all(w["complete"] for w in windows))
    beats, _ = singular_stimulus(LOW_CHAIN)
    for window, bank in zip(windows, ("bank1", "bank0")):
        dump_matches_tables(check, bank, window, LOW_CHAIN, beats, singular_coefficients(LOW_CHAIN))

    # One skip and one finished iteration make a round, whichever comes first
    rounds = [groups[f"round{index}"]["regs"] for index in range(2)]
    events = sorted(engine_names(regs["irq"] & loop.IRQ_ENGINE) for regs in rounds)
    check("round/events", events in (["ITER_DONE", "SKIPPED"], ["ITER_DONE ROLLBACK", "SKIPPED"]),
          f"events {events}")
    fields = [(regs["status"] >> 16) & 0xF for regs in rounds]
    check("round/skipped_field", fields[-1] == 1 << TDD_CHAIN
          and not any(field >> FULL_CHAIN & 1 for field in fields),
          f"SEQ_STATUS[19:16] {[f'{field:x}' for field in fields]}")


# Case 2: clipped and missing feedback

CLIP_CHAIN = 0
CLIP_TRIES = 4
CLIP_HOLDOFF = 5000
CLIP_START = PERIOD + 4096
ONCE_START = CLIP_START + PERIOD // 2
RECOVER_START = CLIP_START + PERIOD
RECOVER_HOLDOFF = 2000
# The receiver is overdriven from just before the first start until 1,200 beats
# into the first capture of the second iteration
BURST_DB = 10.0
BURST_START = CLIP_START - 64
BURST_END = RECOVER_START + SETTLE + 1200
# Observation tvalid low for a few cycles inside the first capture of a third iteration
DROPOUT_START = RECOVER_START + 2 * PERIOD
DROPOUT_AT = DROPOUT_START + SETTLE + 1500
DROPOUT_CYCLES = 20


def clip_script():
    script = base_script()
    lc.prepare_chain(script, CLIP_CHAIN, lc.RESET_TAPS, 0, lc.coefficients(lc.RESET_TAPS, 20))
    script.write(lc.REG_RETRY, retry_word(CLIP_TRIES, CLIP_HOLDOFF))

    # Every try clipped
    start_single(script, "all", CLIP_CHAIN, CLIP_START)
    for count in range(1, CLIP_TRIES + 1):
        timeout = 2 * CLIP_HOLDOFF + 2 * CAPTURE_BEATS + 2 * SETTLE
        script.wait(REG_DISCARD["clip"], 0xFFFFFFFF, count, timeout,
                    label=("all", f"discard{count}"))
    end_single(script, "all")

    # A try count of zero gives one try
    script.write(lc.REG_RETRY, retry_word(0, CLIP_HOLDOFF))
    start_single(script, "once", CLIP_CHAIN, ONCE_START)
    end_single(script, "once")

    # First try clipped, the retry clean
    script.write(lc.REG_RETRY, retry_word(DEFAULT_TRIES, RECOVER_HOLDOFF))
    start_single(script, "recover", CLIP_CHAIN, RECOVER_START)
    script.wait(REG_DISCARD["clip"], 0xFFFFFFFF, 1, 2 * CAPTURE_BEATS + 2 * SETTLE,
                label=("recover", "discard1"))
    stop_after_capture(script, "recover")
    lc.read_memory(script, CLIP_CHAIN, lc.MEM_Y, 3 * CAPTURE_BEATS, "recover")

    start_single(script, "dropout", CLIP_CHAIN, DROPOUT_START)
    script.wait(REG_DISCARD["obs"], 0xFFFFFFFF, 1, 2 * CAPTURE_BEATS + 2 * SETTLE,
                label=("dropout", "discard1"))
    stop_after_capture(script, "dropout")
    return script


def check_clip_case(groups, check, folder):
    group = groups["all"]
    regs, cycles = group["regs"], group["cycles"]
    check_outcome(check, "all", regs, CLIP_CHAIN, lc.SKIPPED, {"clip": CLIP_TRIES}, skipped=True)

    # From one discard to the next: the hold-off, then at most one capture
    times = [cycles[f"discard{k}"] for k in range(1, CLIP_TRIES + 1)]
    gaps = np.diff(times)
    low, high = CLIP_HOLDOFF - POLL, CLIP_HOLDOFF + CAPTURE_BEATS + 8 * POLL
    check("all/holdoff", all(low <= g <= high for g in gaps),
          f"cycles between discards {gaps.tolist()}, allowed {low} to {high}")
    check("all/first_try", times[0] - cycles["aligned"] <= SETTLE + CAPTURE_BEATS + 8 * POLL,
          f"first discard {times[0] - cycles['aligned']} cycles after the start")

    check_outcome(check, "once", groups["once"]["regs"], CLIP_CHAIN, lc.SKIPPED, {"clip": 1},
                  skipped=True)

    group = groups["recover"]
    regs = group["regs"]
    check_outcome(check, "recover", regs, CLIP_CHAIN, 0, {"clip": 1}, iter_cycles=None)
    check("recover/stopped_in_align", regs["align"] & 0xF == lc.SEQ_STEP_ALIGN,
          f"SEQ_STATUS {regs['align']:08x}")
    rails = rail_samples(group["words"][lc.MEM_Y])
    check("recover/capture_clean", rails <= CLIP_MAX, f"{rails} feedback samples at a rail")
    discard = group["cycles"]["discard1"]
    check("recover/discard_in_burst", discard <= BURST_END + CAPTURE_BEATS + 8 * POLL,
          f"discard in cycle {discard}, burst ends in cycle {BURST_END}")

    group = groups["dropout"]
    regs = group["regs"]
    check_outcome(check, "dropout", regs, CLIP_CHAIN, 0, {"obs": 1}, iter_cycles=None)
    check("dropout/stopped_in_align", regs["align"] & 0xF == lc.SEQ_STEP_ALIGN,
          f"SEQ_STATUS {regs['align']:08x}")
    discard = group["cycles"]["discard1"]
    latest = DROPOUT_START + SETTLE + CAPTURE_BEATS + 8 * POLL
    check("dropout/discard_time", DROPOUT_AT <= discard <= latest,
          f"discard seen in cycle {discard}, tvalid low from cycle {DROPOUT_AT}")


# Case 3: loop delay of 255.5 samples

DELAY_CHAIN = 0
DELAY_ORX = 249
DELAY_FRAC = 0.5
DELAY_TOTAL = lc.ORX_REGISTERS + DELAY_ORX + DELAY_FRAC
DELAY_ITERATIONS = 4


def delay_coefficients():
    coef = np.zeros(am.COLUMNS, complex)
    coef[0] = 16384
    return coef


def delay_script():
    script = base_script()
    lc.prepare_chain(script, DELAY_CHAIN, lc.RESET_TAPS, 0, delay_coefficients())

    # Baseline once the CFR has settled
    script.at(PERIOD + sm.DP_LAT)
    script.dump(PERIOD, 1 << DELAY_CHAIN)

    # One iteration held before its commit, so the capture can be read
    lc.run_iteration(script, "first", DELAY_CHAIN, refine=lc.REFINE_STEPS)
    lc.read_results(script, "first", DELAY_CHAIN)

    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(loop.REG_SEQ_CTRL, loop.SEQ_CONTINUOUS | (1 << (8 + DELAY_CHAIN)))
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)
    for index in range(DELAY_ITERATIONS):
        tag = f"iter{index}"
        script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                    label=(tag, "event"))
        for name, addr in (("irq", sm.REG_IRQ_STATUS),
                           ("align_delay", lc.ALIGN_REGS["align_delay"]),
                           ("iter_cycles", loop.REG_ITER_CYCLES)):
            script.read(addr, label=(tag, name))
        script.write(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.STEP_TIMEOUT, label=("end", "idle"))
    for name, addr in DISCARDS:
        script.read(addr, label=("end", name))
    script.at(script.cycle + 2 * sm.DP_LAT)
    script.dump(PERIOD, 1 << DELAY_CHAIN)
    return script


def delay_value(word):
    return (word & 0xFF) + ((word >> 16) & 0xFFFF) / 2 ** 16


def check_delay_case(groups, check, folder):
    m = lc.model_capture(groups["first"], lc.RESET_TAPS)
    check("first/align_pass", not m["fail"], "model alignment fails" if m["fail"] else "")
    check("first/align_delay", (m["dut_int"], m["dut_mu"]) == (m["d_int"], m["mu"]),
          f"got D_int {m['dut_int']} mu {m['dut_mu']}, want {m['d_int']} {m['mu']}")
    check("first/farrow", np.array_equal(m["h_read"], m["h_round"]),
          f"got {m['h_read'].tolist()}, want {m['h_round'].tolist()}")
    delay = m["dut_int"] + m["dut_mu"] / 2 ** 16
    check("first/receiver_delay", m["dut_int"] == int(DELAY_TOTAL)
          and abs(delay - DELAY_TOTAL) <= lc.DELAY_TOLERANCE,
          f"{delay:.4f} samples, set {DELAY_TOTAL:.2f}")
    lc.check_accumulators(check, "first", m)

    for index in range(DELAY_ITERATIONS):
        tag = f"iter{index}"
        regs = groups[tag]["regs"]
        bits = regs["irq"] & loop.IRQ_ENGINE
        delay = delay_value(regs["align_delay"])
        print(f"  {tag}: {engine_names(bits)}, ALIGN_DELAY {delay:.4f}, "
              f"ITER_CYCLES {regs['iter_cycles']}")
        check(f"{tag}/done", bits & lc.ITER_DONE and not bits & lc.ENGINE_FAILS, engine_names(bits))
        check(f"{tag}/delay", regs["align_delay"] & 0xFF == int(DELAY_TOTAL)
              and abs(delay - DELAY_TOTAL) <= lc.DELAY_TOLERANCE, f"{delay:.4f} samples")
    counts = {name: groups["end"]["regs"][name] for name, _ in DISCARDS}
    print(f"  discards {counts}")

    windows = loop.read_dumps(folder)
    check("dump_windows", len(windows) == 2 and all(w["complete"] for w in windows))
    if len(windows) != 2:
        return
    before = loop.window_aclr(windows[0], DELAY_CHAIN)
    after = loop.window_aclr(windows[1], DELAY_CHAIN)
    for side in ("lower_dbc", "upper_dbc"):
        check(f"aclr/{side}", after[side] <= loop.ACLR_TARGET_DBC,
              f"{before[side]:.2f} dBc before, {after[side]:.2f} dBc after "
              f"{DELAY_ITERATIONS} iterations")


# Just beyond the longest delay the alignment fails, by D_int 256 or by the peak at lag 257

BEYOND_ORX = 250
BEYOND_FRACS = {"corner_delay_256": 0.3, "corner_delay_257": 0.6}


def beyond_script():
    script = base_script()
    lc.prepare_chain(script, DELAY_CHAIN, lc.RESET_TAPS, 0, delay_coefficients())
    start_single(script, "beyond", DELAY_CHAIN, PERIOD + 4096)
    end_single(script, "beyond")
    for name, addr in lc.ALIGN_REGS.items():
        script.read(addr, label=("beyond", name))
    read_coefficients(script, DELAY_CHAIN, "beyond")
    lc.read_memory(script, DELAY_CHAIN, lc.MEM_Z, 3 * CAPTURE_BEATS, "beyond")
    lc.read_memory(script, DELAY_CHAIN, lc.MEM_Y, 3 * CAPTURE_BEATS, "beyond")
    script.read(sm.chain_addr(DELAY_CHAIN, sm.REG_ACT_STATUS), label=("beyond", "act_status"))
    return script


def check_beyond_case(groups, check, folder):
    group = groups["beyond"]
    frac = BEYOND_FRACS[os.path.basename(folder)]
    z = lc.z_samples(group["words"][lc.MEM_Z])
    y = lc.y_samples(group["words"][lc.MEM_Y])
    peak, _, d_int, _, fail = am.peak_and_fraction(am.xcorr(*am.envelopes(z, y)), lc.ALIGN_RATIO)
    total = lc.ORX_REGISTERS + BEYOND_ORX + frac
    check("beyond/model_align_fails", fail,
          f"model peak at lag {peak}, D_int {d_int}, set delay {total:.2f}")
    check_outcome(check, "beyond", group["regs"], DELAY_CHAIN,
                  lc.ALIGN_FAIL if fail else lc.ITER_DONE, {})
    lc.check_coefficients(check, "beyond/coefficients", group["words"][lc.MEM_CURRENT],
                          delay_coefficients())
    check("beyond/act_status", group["regs"]["act_status"] & 0xF == 0xD,
          f"ACT_STATUS {group['regs']['act_status']:x}")


# Case 4: TDD transmit-off edges inside a capture

TDD_EDGE_CHAIN = 1
TDD_STARTS = (PERIOD + 4096, 3 * PERIOD + 4096)
# A short gap with both edges inside the first capture, then a gap that is
# already running when the capture starts and ends inside it
TDD_GAPS = ((SETTLE + 1000, 40), (SETTLE - 200, 600))
TDD_SLACK = 64


def tdd_stimulus(chain):
    beats, valid = loop.stimulus(chain)
    if chain == TDD_EDGE_CHAIN:
        valid = valid.copy()
        for start, (offset, length) in zip(TDD_STARTS, TDD_GAPS):
            first = start + offset - sm.DP_LAT
            valid[np.arange(first, first + length) % PERIOD] = False
    return beats, valid


def tdd_script():
    script = base_script()
    lc.prepare_chain(script, TDD_EDGE_CHAIN, lc.RESET_TAPS, 0, lc.coefficients(lc.RESET_TAPS, 30))
    for index, start in enumerate(TDD_STARTS):
        tag = f"gap{index}"
        start_single(script, tag, TDD_EDGE_CHAIN, start)
        script.wait(REG_DISCARD["tdd"], 0xFFFFFFFF, 1, 2 * CAPTURE_BEATS + 2 * SETTLE,
                    label=(tag, "discard1"))
        stop_after_capture(script, tag)
        lc.read_memory(script, TDD_EDGE_CHAIN, lc.MEM_Z, 3 * CAPTURE_BEATS, tag)
    return script


def check_tdd_case(groups, check, folder):
    beats, valid = tdd_stimulus(TDD_EDGE_CHAIN)
    x = loop.model_drive(np.where(valid[:, None, None], beats, 0))
    z = lc.periodic_actuator(x, *lc.chain_tables(lc.coefficients(lc.RESET_TAPS, 30),
                                                 lc.RESET_TAPS, 0))
    for index, (start, (offset, length)) in enumerate(zip(TDD_STARTS, TDD_GAPS)):
        tag = f"gap{index}"
        group = groups[tag]
        regs, cycles = group["regs"], group["cycles"]
        check_outcome(check, tag, regs, TDD_EDGE_CHAIN, 0, {"tdd": 1}, iter_cycles=None)

        # The gap on m_dac_valid is in DAC cycles start + offset onwards
        gap_start, gap_end = start + offset, start + offset + length
        discard = cycles["discard1"]
        check(f"{tag}/discard_time", gap_start <= discard + POLL
              and discard <= start + SETTLE + CAPTURE_BEATS + 8 * POLL,
              f"discard seen in cycle {discard}, gap in cycles {gap_start} to {gap_end - 1}")

        # The kept capture is a run of valid beats after the gap
        captured = lc.capture_beats(group["words"][lc.MEM_Z])
        runs = lc.find_run(z, captured)
        first, matched = max(runs, key=lambda run: run[1]) if runs else (None, 0)
        check(f"{tag}/capture_is_model", matched == CAPTURE_BEATS,
              f"{matched} of {CAPTURE_BEATS} beats match the model output")
        if first is None:
            continue
        cycle = first + sm.DP_LAT
        while cycle < start:
            cycle += PERIOD
        span = (cycle - sm.DP_LAT + np.arange(CAPTURE_BEATS)) % PERIOD
        gap_beats = int((~valid[span]).sum())
        check(f"{tag}/capture_valid", gap_beats == 0, f"{gap_beats} gap beats in the capture")
        # The discard is seen up to two polls after it happened
        low = discard - 2 * POLL + DEFAULT_HOLDOFF
        check(f"{tag}/retry_after_holdoff", low <= cycle <= discard + DEFAULT_HOLDOFF + TDD_SLACK,
              f"kept capture from DAC cycle {cycle}, discard seen in cycle {discard}")


# Case 5: the low-power and clipping rules at their limits

POWER_CHAIN, RAIL_CHAIN = 0, 1
POWER_LEVEL = (1000, 300)
CAPTURE_SAMPLES = 3 * CAPTURE_BEATS
LOW_POWER_SHIFT = 13
RAIL_STARTS = (2 * PERIOD + 4096, 4 * PERIOD + 4096)
RAIL_AT = SETTLE + 1200
RAIL_CYCLES = 6


def edges_stimulus(chain):
    beats, valid = loop.stimulus(chain)
    if chain == POWER_CHAIN:
        beats = np.zeros_like(beats)
        beats[...] = POWER_LEVEL
    return beats, valid


def edges_coefficients(chain):
    return lc.coefficients(lc.RESET_TAPS, 40 + chain)


def power_rule():
    """Per-sample |z|^2 of the constant drive and the rule value of a main capture."""
    beats, _ = edges_stimulus(POWER_CHAIN)
    x = loop.model_drive(beats)
    z = lc.periodic_actuator(x, *lc.chain_tables(edges_coefficients(POWER_CHAIN),
                                                 lc.RESET_TAPS, 0))
    power = z[..., 0] ** 2 + z[..., 1] ** 2
    if np.any(power != power.flat[0]):
        raise ValueError("the actuator output of the constant drive is not constant")
    return int(power.flat[0]), (CAPTURE_SAMPLES * int(power.flat[0])) >> LOW_POWER_SHIFT


def edges_script():
    script = base_script()
    for chain in (POWER_CHAIN, RAIL_CHAIN):
        lc.prepare_chain(script, chain, lc.RESET_TAPS, 0, edges_coefficients(chain))

    # Mean power exactly at LOW_POWER is kept, one below it is discarded
    _, rule = power_rule()
    for tag, limit in (("power_at", rule), ("power_above", rule + 1)):
        script.write(lc.REG_LOW_POWER, limit)
        start_single(script, tag, POWER_CHAIN)
        end_single(script, tag)
        if tag == "power_at":
            lc.read_memory(script, POWER_CHAIN, lc.MEM_Z, 3 * CAPTURE_BEATS, tag)
            lc.read_memory(script, POWER_CHAIN, lc.MEM_Y, 3 * CAPTURE_BEATS, tag)
    script.write(lc.REG_LOW_POWER, lc.RST_LOW_POWER)

    # Exactly 3 * RAIL_CYCLES clipped samples: kept at that CLIP_MAX, discarded one below
    for tag, start, clip_max in (("rail_at", RAIL_STARTS[0], 3 * RAIL_CYCLES),
                                 ("rail_above", RAIL_STARTS[1], 3 * RAIL_CYCLES - 1)):
        script.write(REG_CLIP_MAX, clip_max)
        start_single(script, tag, RAIL_CHAIN, start)
        stop_after_capture(script, tag)
        lc.read_memory(script, RAIL_CHAIN, lc.MEM_Y, 3 * CAPTURE_BEATS, tag)
    return script


def rail_samples(words):
    y = lc.y_samples(words)
    return int(np.sum(np.isin(y.real, (-8192, 8191)) | np.isin(y.imag, (-8192, 8191))))


def check_edges_case(groups, check, folder):
    power, rule = power_rule()
    group = groups["power_at"]
    z = lc.z_samples(group["words"][lc.MEM_Z])
    y = lc.y_samples(group["words"][lc.MEM_Y])
    got = int(np.sum(z.real ** 2 + z.imag ** 2)) >> LOW_POWER_SHIFT
    check("power_at/capture", got == rule, f"capture gives {got}, model {rule} (|z|^2 {power})")
    fail = am.peak_and_fraction(am.xcorr(*am.envelopes(z, y)), lc.ALIGN_RATIO)[4]
    check_outcome(check, "power_at", group["regs"], POWER_CHAIN,
                  lc.ALIGN_FAIL if fail else lc.ITER_DONE, {})
    check_outcome(check, "power_above", groups["power_above"]["regs"], POWER_CHAIN, lc.SKIPPED,
                  {"lowpwr": DEFAULT_TRIES}, skipped=True)

    group = groups["rail_at"]
    rails = rail_samples(group["words"][lc.MEM_Y])
    check("rail_at/capture", rails == 3 * RAIL_CYCLES, f"{rails} samples at a rail in the capture")
    check_outcome(check, "rail_at", group["regs"], RAIL_CHAIN, 0, {}, iter_cycles=None)
    group = groups["rail_above"]
    rails = rail_samples(group["words"][lc.MEM_Y])
    check_outcome(check, "rail_above", group["regs"], RAIL_CHAIN, 0, {"clip": 1},
                  iter_cycles=None)
    check("rail_above/retry_clean", rails == 0, f"{rails} samples at a rail in the kept capture")


# Case 6: verify captures that are discarded on every try

VERIFY_CHAIN = 2
REG_COMMIT_LEAD = 0x074
# Both verify captures hold far less than this mean power
LOW_POWER_NONE = 0xFFFFFFFF
VERIFY_DUMP = 4096
# Raised during generate, the verify capture before the commit fails. Raised
# during the commit, the one after it fails. The commit step is made as long
# as it can be so that the 16-cycle polls cannot miss it.
VERIFY_RUNS = (("before", lc.SEQ_STEP_GENERATE), ("after", lc.SEQ_STEP_COMMIT))


def verify_coefficients():
    return lc.coefficients(lc.RESET_TAPS, 50)


def verify_script():
    script = base_script()
    script.write(lc.REG_REFINE, 0)
    lc.prepare_chain(script, VERIFY_CHAIN, lc.RESET_TAPS, 0, verify_coefficients())
    script.write(REG_COMMIT_LEAD, 256)
    status = sm.chain_addr(VERIFY_CHAIN, sm.REG_ACT_STATUS)
    for tag, step in VERIFY_RUNS:
        script.write(lc.REG_LOW_POWER, lc.RST_LOW_POWER)
        start_single(script, tag, VERIFY_CHAIN)
        script.wait(loop.REG_SEQ_STATUS, 0xF, step, lc.ITER_TIMEOUT, label=(tag, "step"))
        script.write(lc.REG_LOW_POWER, LOW_POWER_NONE)
        end_single(script, tag)
        script.wait(status, 0x2, 0, 2000, label=(tag, "settled"))
        script.read(status, label=(tag, "act_status"))
        read_coefficients(script, VERIFY_CHAIN, tag)
        script.at(script.cycle + 2 * sm.DP_LAT)
        script.dump(VERIFY_DUMP, 1 << VERIFY_CHAIN)
    return script


def check_verify_case(groups, check, folder):
    windows = loop.read_dumps(folder)
    check("dump_windows", len(windows) == 2 and all(w["complete"] for w in windows))
    beats, _ = loop.stimulus(VERIFY_CHAIN)
    for (tag, step), window in zip(VERIFY_RUNS, windows):
        group = groups[tag]
        regs = group["regs"]
        check(f"{tag}/step_seen", regs["step"] & 0xF == step, f"SEQ_STATUS {regs['step']:08x}")

        # A failed verify capture rolls the commit back, the iteration still
        # counts and the chain is marked skipped
        check_outcome(check, tag, regs, VERIFY_CHAIN, lc.ITER_DONE | lc.ROLLBACK | lc.SKIPPED,
                      {"lowpwr": DEFAULT_TRIES}, iter_cycles=None, skipped=True)
        # Bank 1 in use and loaded, bank 0 holding the dropped tables
        check(f"{tag}/bank_restored", regs["act_status"] & 0xF == 0x9,
              f"ACT_STATUS {regs['act_status']:x}")
        lc.check_coefficients(check, f"{tag}/coefficients", group["words"][lc.MEM_CURRENT],
                              verify_coefficients())
        dump_matches_tables(check, tag, window, VERIFY_CHAIN, beats, verify_coefficients())


CASES = {
    "corner_singular": dict(script=singular_script, check=check_singular_case,
                            stimulus=singular_stimulus, plusargs=[]),
    "corner_feedback": dict(script=clip_script, check=check_clip_case, stimulus=loop.stimulus,
                            plusargs=[f"+orx_burst_db={BURST_DB}",
                                      f"+orx_burst_start={BURST_START}",
                                      f"+orx_burst_cycles={BURST_END - BURST_START}",
                                      f"+orx_dropout_start={DROPOUT_AT}",
                                      f"+orx_dropout_cycles={DROPOUT_CYCLES}"]),
    "corner_delay_255": dict(script=delay_script, check=check_delay_case, stimulus=loop.stimulus,
                             plusargs=[f"+orx_delay={DELAY_ORX}", f"+orx_frac={DELAY_FRAC}"]),
    "corner_tdd_capture": dict(script=tdd_script, check=check_tdd_case, stimulus=tdd_stimulus,
                               plusargs=[]),
    "corner_rule_edges": dict(script=edges_script, check=check_edges_case,
                              stimulus=edges_stimulus,
                              plusargs=[f"+orx_rail_start={RAIL_STARTS[0] + RAIL_AT}",
                                        f"+orx_rail_cycles={RAIL_CYCLES}",
                                        f"+orx_rail_every={RAIL_STARTS[1] - RAIL_STARTS[0]}"]),
    "corner_verify_discard": dict(script=verify_script, check=check_verify_case,
                                  stimulus=loop.stimulus, plusargs=[]),
}

CASES.update({name: dict(script=beyond_script, check=check_beyond_case, stimulus=loop.stimulus,
                         plusargs=[f"+orx_delay={BEYOND_ORX}", f"+orx_frac={frac}"])
              for name, frac in BEYOND_FRACS.items()})


# Run

def run_case(binary, name):
    case = CASES[name]

    def analyse(groups, check, folder):
        case["check"](groups, check, folder)
        check_irq_pin(check, groups, folder)

    return lc.run_script(binary, name, case["script"](), analyse, case["stimulus"],
                         case["plusargs"])


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
