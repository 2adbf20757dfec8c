#!/usr/bin/env python3
"""Closed-loop control cases: stops, mask and mode changes, lane rotation, rollback and reset."""
import sys

import numpy as np

import loop
import loop_cases as lc
import sbd_adapt_model as am
import sbd_pa as sp

sm = loop.sm

CHAIN = 0
TAPS = lc.RESET_TAPS

# Step numbers of SEQ_STATUS
STEP_NAMES = {1: "select", 2: "capture", 3: "align", 4: "correlate", 5: "solve", 6: "generate",
              7: "verify_before", 8: "commit", 9: "verify_after", 10: "decide"}
STEP_MASK = 0xF
CHAIN_FIELD = 0x30
REG_SEQ_CTRL = loop.REG_SEQ_CTRL
REG_SEQ_STATUS = loop.REG_SEQ_STATUS
REG_DISCARD_LOWPWR = 0x08C
RESET_RETRY = 0x04000003
# The error case runs at a 5 % verify margin, below the reset value, so the
# rise that switching CFR off gives is enough to roll back
REG_VERIFY_MARGIN = 0x070
ERROR_VERIFY_MARGIN = 3277

# The refinement runs inside the solve step, so it is stopped there with REFINE steps set.
# The other cases need none and run about 22,000 cycles an iteration shorter
# without it.
REFINE_STEPS = 12
DUMP_BEATS = 2048
SETTLE = 2 * sm.DP_LAT
ROTATIONS = tuple(range(16))
# Four stimulus periods hold an iteration up to generate and the accumulator
# reads, so every rotation captures the same beats
ROTATION_SPACING = 4 * loop.PERIOD
SMALL_MU = 0x0800
RESET_LENGTH = 8


def old_coefficients():
    coef = lc.coefficients(TAPS, 11)
    coef[1] = 1500 - 400j
    coef[4] = 900 + 300j
    return coef


def base_script(chains=(CHAIN,)):
    script = lc.base_script()
    for chain in chains:
        lc.prepare_chain(script, chain, TAPS, 0, old_coefficients())
    return script


def start_single(script, chain=CHAIN, refine=REFINE_STEPS):
    script.write(lc.REG_REFINE, refine)
    script.write(REG_SEQ_CTRL, lc.SEQ_SINGLE | (chain << 4))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)


def wait_step(script, tag, step, timeout=lc.ITER_TIMEOUT):
    script.wait(REG_SEQ_STATUS, STEP_MASK, step, timeout, label=(tag, f"at_{STEP_NAMES[step]}"))


def settle_and_dump(script, tag, chain=CHAIN):
    """Once no swap is pending, let the datapath drain and dump the chain."""
    script.wait(sm.chain_addr(chain, sm.REG_ACT_STATUS), 0x2, 0, 4 * lc.CAPTURE_BEATS,
                label=(tag, "no_swap"))
    script.at(script.cycle + SETTLE)
    script.dump(DUMP_BEATS, 1 << chain, tag)


def closing_state(script, tag, chain=CHAIN):
    script.read(sm.REG_IRQ_STATUS, label=(tag, "irq"))
    script.read(REG_SEQ_STATUS, label=(tag, "status"))
    script.read(sm.chain_addr(chain, sm.REG_ACT_STATUS), label=(tag, "act_status"))
    lc.read_memory(script, chain, lc.MEM_CURRENT, 2 * am.COLUMNS, tag)
    lc.read_memory(script, chain, lc.MEM_PREVIOUS, 2 * am.COLUMNS, tag)
    lc.read_memory(script, chain, lc.MEM_PENDING, 2 * am.COLUMNS, tag)


# Checks shared by the cases

def model_dac(chain, coef, cfr=True):
    beats, _ = loop.stimulus(chain)
    x = loop.model_drive(beats) if cfr else beats
    return lc.periodic_actuator(x, *lc.chain_tables(coef, TAPS, 0))


def check_dac(check, name, window, chain, coef, other=None):
    """DAC beats of the window against the model with the tables of coef."""
    if window is None or not window["complete"]:
        check(f"{name}/dump", False, "dump window missing")
        return
    valid, dac, _ = window["chains"][chain]
    index = (window["start"] + np.arange(len(dac)) - sm.DP_LAT) % loop.PERIOD
    want = model_dac(chain, coef)[index]
    wrong = int(np.any(dac != want, axis=(1, 2)).sum())
    check(f"{name}/dac_model", valid.all() and wrong == 0,
          f"{wrong} of {len(dac)} beats differ from the model of the old tables")
    if other is not None:
        # The pending tables must give another output, or the check above proves nothing
        alternative = model_dac(chain, other)[index]
        same = int(np.all(alternative == want, axis=(1, 2)).sum())
        check(f"{name}/pending_differs", same < len(dac) // 10,
              f"{same} of {len(dac)} beats equal under the pending tables")


def check_restored(check, name, group, coef, allowed=0):
    regs, words = group["regs"], group["words"]
    current = lc.coefficient_values(words[lc.MEM_CURRENT])
    check(f"{name}/current_kept", np.array_equal(current, coef),
          lc.first_difference(current, coef))
    status = regs["status"]
    check(f"{name}/idle", status & (loop.SEQ_BUSY | STEP_MASK) == 0, f"SEQ_STATUS {status:08x}")
    fails = regs["irq"] & lc.ENGINE_FAILS & ~allowed
    check(f"{name}/no_engine_failure", not fails, f"IRQ_STATUS {regs['irq']:08x}")
    return lc.coefficient_values(words[lc.MEM_PENDING])


# Stop in every step

def stop_script(steps, refine=0):
    script = base_script()
    status = sm.chain_addr(CHAIN, sm.REG_ACT_STATUS)
    script.read(status, label=("before", "act_status"))
    settle_and_dump(script, "before")
    for step in steps:
        tag = STEP_NAMES[step]
        start_single(script, refine=refine)
        wait_step(script, tag, step)
        script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
        script.read(REG_SEQ_STATUS, label=(tag, "stopping"))
        # The stop waits for the end of the step, which is long for correlate
        script.wait(REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.STEP_TIMEOUT, label=(tag, "idle"))
        script.read(loop.REG_ITER_CYCLES, label=(tag, "iter_cycles"))
        settle_and_dump(script, tag)
        closing_state(script, tag)
    return script


def check_stops(groups, check, windows, steps):
    coef = old_coefficients()
    before = groups["before"]["regs"]["act_status"]
    check("before/banks_loaded", before & 0xF == 0xD, f"ACT_STATUS {before:x}")
    check_dac(check, "before", windows.get("before"), CHAIN, coef)
    for step in steps:
        name = STEP_NAMES[step]
        group = groups[name]
        regs = group["regs"]
        stopping = regs["stopping"]
        check(f"{name}/stop_in_step",
              stopping & lc.SEQ_STOP_PENDING and stopping & STEP_MASK == step,
              f"SEQ_STATUS {stopping:08x} after the stop request")
        pending = check_restored(check, name, group, coef)
        act = regs["act_status"]
        check(f"{name}/same_bank", act & 0x3 == before & 0x1, f"ACT_STATUS {act:x}, before {before:x}")
        # Nothing before the swap, ROLLBACK after it, and ITER_DONE as well from decide
        want = STOP_BITS.get(step, 0)
        bits = regs["irq"] & loop.IRQ_ENGINE
        check(f"{name}/engine_bits", bits == want,
              f"got {loop.irq_names(bits) or 'none'}, want {loop.irq_names(want) or 'none'}")
        cycles = regs["iter_cycles"]
        check(f"{name}/iter_cycles", 0 < cycles <= lc.ITER_BUDGET if step == 10 else cycles == 0,
              f"ITER_CYCLES {cycles}")
        if step >= 5:
            check(f"{name}/solved", not np.array_equal(pending, coef),
                  "pending coefficients differ from the old ones")
        other = pending if step >= 5 else None
        check_dac(check, name, windows.get(name), CHAIN, coef, other)


STOP_BITS = {8: lc.ROLLBACK, 9: lc.ROLLBACK, 10: lc.ROLLBACK | lc.ITER_DONE}
STOPS_EARLY = (1, 2, 3, 4, 5)
STOPS_LATE = (6, 7, 8, 9)
STOPS_DECIDE = (10,)


# Mask and mode changes

FIRST_MASK = 0b0011
SECOND_MASK = 0b0101
QUICK_IDLE = 4000


def next_chain(current, mask):
    for step in range(1, 5):
        chain = (current + step) % 4
        if mask >> chain & 1:
            return chain
    return None


def mask_mode_script():
    script = base_script(chains=(0, 1, 2))
    script.write(lc.REG_REFINE, 0)
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(REG_SEQ_CTRL, loop.SEQ_CONTINUOUS | (FIRST_MASK << 8))
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)

    # Mask change in the capture of the first chain
    wait_step(script, "first", 2)
    script.write(REG_SEQ_CTRL, loop.SEQ_CONTINUOUS | (SECOND_MASK << 8))
    script.read(REG_SEQ_STATUS, label=("first", "after_mask"))
    wait_step(script, "first", 5)
    script.read(REG_SEQ_STATUS, label=("first", "solve"))
    script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=("first", "event"))
    script.read(sm.REG_IRQ_STATUS, label=("first", "irq"))

    # Mode change to idle in the capture of the second chain
    wait_step(script, "second", 1, lc.STEP_TIMEOUT)
    script.read(REG_SEQ_STATUS, label=("second", "select"))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    wait_step(script, "second", 2)
    script.write(REG_SEQ_CTRL, SECOND_MASK << 8)
    script.read(REG_SEQ_STATUS, label=("second", "after_mode"))
    script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=("second", "event"))
    script.read(sm.REG_IRQ_STATUS, label=("second", "irq"))
    script.wait(REG_SEQ_STATUS, loop.SEQ_BUSY, 0, QUICK_IDLE, label=("second", "idle"))
    script.at(script.cycle + 2 * QUICK_IDLE)
    script.read(REG_SEQ_STATUS, label=("second", "later"))
    return script


def check_mask_mode(groups, check, windows):
    first, second = groups["first"]["regs"], groups["second"]["regs"]
    chain = (first["at_capture"] & CHAIN_FIELD) >> 4
    check("first/chain_in_mask", FIRST_MASK >> chain & 1, f"chain {chain}")
    for name in ("after_mask", "solve"):
        check(f"first/{name}_same_chain", (first[name] & CHAIN_FIELD) >> 4 == chain,
              f"SEQ_STATUS {first[name]:08x}, chain {chain} selected")
    check("first/event_done", first["irq"] & lc.ITER_DONE and not first["irq"] & lc.ENGINE_FAILS,
          f"IRQ_STATUS {first['irq']:08x}")

    want = next_chain(chain, SECOND_MASK)
    old = next_chain(chain, FIRST_MASK)
    got = (second["select"] & CHAIN_FIELD) >> 4
    check("second/new_mask_chain", got == want,
          f"selected chain {got}, new mask gives {want}, old mask {old}")
    check("second/mode_kept_for_iteration",
          second["after_mode"] & loop.SEQ_BUSY and second["after_mode"] & STEP_MASK == 2,
          f"SEQ_STATUS {second['after_mode']:08x}")
    check("second/event_done", second["irq"] & lc.ITER_DONE
          and not second["irq"] & lc.ENGINE_FAILS, f"IRQ_STATUS {second['irq']:08x}")
    check("second/idle_after_iteration", second["later"] & (loop.SEQ_BUSY | STEP_MASK) == 0,
          f"SEQ_STATUS {second['later']:08x}")


# Lane rotation

def rotation_script():
    script = base_script()
    first = (script.cycle + 4096) & ~15
    for index, rotation in enumerate(ROTATIONS):
        tag = f"rot{rotation}"
        lc.run_iteration(script, tag, CHAIN, rotation, refine=0,
                         start_at=first + index * ROTATION_SPACING)
        if rotation in (ROTATIONS[0], ROTATIONS[-1]):
            lc.read_memory(script, CHAIN, lc.MEM_Z, 3 * lc.CAPTURE_BEATS, tag)
            lc.read_memory(script, CHAIN, lc.MEM_Y, 3 * lc.CAPTURE_BEATS, tag)
        lc.read_memory(script, CHAIN, lc.MEM_ACC, 6 * lc.ACC_ITEMS, tag)
        lc.read_memory(script, CHAIN, lc.MEM_CURRENT, 2 * am.COLUMNS, tag)
    return script


def check_rotations(groups, check, windows):
    # decode wants every memory, the solver ones are not read here
    for rotation in ROTATIONS:
        words = groups[f"rot{rotation}"]["words"]
        for memory in (lc.MEM_PREVIOUS, lc.MEM_PENDING):
            words.setdefault(memory, [0] * (2 * am.COLUMNS))
        words.setdefault(lc.MEM_SOLUTION, [0] * (2 * lc.SOLUTION_ITEMS))

    # Model sums of the first capture, which every later rotation repeats
    first, last = f"rot{ROTATIONS[0]}", f"rot{ROTATIONS[-1]}"
    model = lc.model_capture(groups[first], TAPS)
    check(f"{first}/align_pass", not model["fail"])
    ending = lc.decode(groups[last]["words"])
    check(f"{last}/same_capture", np.array_equal(model["data"]["z"], ending["z"])
          and np.array_equal(model["data"]["y"], ending["y"]))
    for rotation in ROTATIONS:
        name = f"rot{rotation}"
        regs = groups[name]["regs"]
        aligned = all(regs[key] == groups[first]["regs"][key] for key in lc.ALIGN_REGS)
        check(f"{name}/same_alignment", aligned)
        lc.check_accumulators(check, name, dict(model, data=lc.decode(groups[name]["words"])))


# Verify failures

def verify_script(kind):
    script = base_script()
    script.read(sm.chain_addr(CHAIN, sm.REG_ACT_STATUS), label=("before", "act_status"))
    settle_and_dump(script, "before")
    if kind == "error":
        script.write(lc.REG_MU, SMALL_MU)
        script.write(REG_VERIFY_MARGIN, ERROR_VERIFY_MARGIN)
    script.write(REG_DISCARD_LOWPWR, 0)
    start_single(script, refine=0)
    step = lc.SEQ_STEP_GENERATE if kind == "discard_before" else lc.SEQ_STEP_COMMIT
    wait_step(script, "verify", step)
    if kind != "error":
        # Every later verify capture now falls below the power floor
        script.write(lc.REG_LOW_POWER, 0xFFFFFFFF)
    else:
        # Without CFR the peaks reach deeper into compression, so the error rises
        script.write(sm.chain_addr(CHAIN, sm.REG_CFR_CTRL), (loop.CFR_WINDOW - 1) << 4)
    script.read(REG_SEQ_STATUS, label=("verify", "changed"))
    script.wait(REG_SEQ_STATUS, loop.SEQ_BUSY, 0, lc.ITER_TIMEOUT, label=("verify", "idle"))
    script.read(REG_DISCARD_LOWPWR, label=("verify", "discards"))
    script.read(lc.REG_RETRY, label=("verify", "retry"))
    closing_state(script, "verify")
    script.write(lc.REG_LOW_POWER, lc.RST_LOW_POWER)
    script.write(sm.chain_addr(CHAIN, sm.REG_CFR_CTRL), ((loop.CFR_WINDOW - 1) << 4) | 3)
    settle_and_dump(script, "verify")
    return script


def verify_ratio(x, coef):
    """E/X of the verify rule on the float PA model, gain fitted, no receiver noise."""
    z = lc.periodic_actuator(x, *lc.chain_tables(coef, TAPS, 0))
    drive = sp.beats_to_complex(z)
    y = sp.pa(np.concatenate([drive, drive]))[len(drive):]
    xs = sp.beats_to_complex(x)
    gain = np.vdot(y, xs) / np.vdot(y, y)
    return float(np.sum(np.abs(gain * y - xs) ** 2) / np.sum(np.abs(xs) ** 2))


def check_verify(groups, check, windows, kind):
    coef = old_coefficients()
    group = groups["verify"]
    regs = group["regs"]
    check_dac(check, "before", windows.get("before"), CHAIN, coef)
    changed = regs["changed"]
    step = lc.SEQ_STEP_GENERATE if kind == "discard_before" else lc.SEQ_STEP_COMMIT
    check("verify/changed_in_step", changed & STEP_MASK == step, f"SEQ_STATUS {changed:08x}")
    irq = regs["irq"]
    before, act = groups["before"]["regs"]["act_status"], regs["act_status"]
    check("verify/same_bank", act & 0x3 == before & 0x1, f"ACT_STATUS {act:x}, before {before:x}")
    if kind == "discard_before":
        # Nothing was committed yet, and the spec names no interrupt bit for this end
        print(f"  info verify: IRQ_STATUS {irq:08x}")
    else:
        check("verify/rollback_and_done", irq & lc.ROLLBACK and irq & lc.ITER_DONE,
              f"IRQ_STATUS {irq:08x}")
    # A verify capture discarded on every try also marks the chain skipped
    pending = check_restored(check, "verify", group, coef, 0 if kind == "error" else lc.SKIPPED)
    check("verify/pending_differs", not np.array_equal(pending, coef))
    if kind != "error":
        tries = RESET_RETRY & 0xF
        check("verify/discards", regs["retry"] == RESET_RETRY and regs["discards"] == tries,
              f"DISCARD_LOWPWR {regs['discards']}, RETRY {regs['retry']:08x}")
    else:
        beats, _ = loop.stimulus(CHAIN)
        with_cfr = verify_ratio(loop.model_drive(beats), coef)
        without = verify_ratio(beats, coef)
        # A damped step shrinks the error by (1 - MU)^2 at most, so the rise must beat that too
        margin = (1 + ERROR_VERIFY_MARGIN / 2 ** 16) / (1 - SMALL_MU / 2 ** 15) ** 2
        check("verify/model_error_rises", without > margin * with_cfr,
              f"model E/X {10 * np.log10(with_cfr):.1f} dB with CFR, "
              f"{10 * np.log10(without):.1f} dB without")
    check_dac(check, "after", windows.get("verify"), CHAIN, coef, pending)


# Reset in mid-iteration

RESET_STEPS = (2, 4, 8)
# BEAT_COUNT is read seventh, so its setup phase is twelve cycles after reset
RESET_READS = (("status", REG_SEQ_STATUS, 0), ("ctrl", REG_SEQ_CTRL, 0),
               ("irq", sm.REG_IRQ_STATUS, 0),
               ("act_ctrl", sm.chain_addr(CHAIN, sm.REG_ACT_CTRL), sm.RST_ACT_CTRL),
               ("act_status", sm.chain_addr(CHAIN, sm.REG_ACT_STATUS), 0),
               ("cfr_ctrl", sm.chain_addr(CHAIN, sm.REG_CFR_CTRL), 0),
               ("beat_count", sm.REG_BEAT_COUNT, 2 * 6))


def reset_script(step):
    tag = f"reset_{STEP_NAMES[step]}"
    script = base_script()
    start_single(script, refine=0)
    wait_step(script, tag, step)
    script.at(script.cycle + 64)

    # The first read has its setup phase in the first cycle after reset
    script.reset(RESET_LENGTH)
    for name, addr, _ in RESET_READS:
        script.read(addr, label=(tag, name))
    script.at(script.cycle + SETTLE)
    script.dump(DUMP_BEATS, 0xF, tag)
    return script


def check_reset(groups, check, windows, step):
    tag = f"reset_{STEP_NAMES[step]}"
    regs = groups[tag]["regs"]
    for name, _, value in RESET_READS:
        check(f"{tag}/{name}", regs[name] == value, f"read {regs[name]:08x}, expected {value:x}")
    window = windows.get(tag)
    if window is None or not window["complete"]:
        check(f"{tag}/dump", False, "dump window missing")
        return
    # Bypass and CFR off after reset, so every chain passes its input through
    for chain in range(loop.CHAINS):
        beats, _ = loop.stimulus(chain)
        valid, dac, _ = window["chains"][chain]
        index = (window["start"] + np.arange(len(dac)) - sm.DP_LAT) % loop.PERIOD
        wrong = int(np.any(dac != beats[index], axis=(1, 2)).sum())
        check(f"{tag}/chain{chain}_passes_input", valid.all() and wrong == 0,
              f"{wrong} of {len(dac)} beats differ")


CASES = {
    "control_stop_early": (lambda: stop_script(STOPS_EARLY, REFINE_STEPS),
                           lambda g, c, w: check_stops(g, c, w, STOPS_EARLY)),
    "control_stop_late": (lambda: stop_script(STOPS_LATE),
                          lambda g, c, w: check_stops(g, c, w, STOPS_LATE)),
    "control_stop_decide": (lambda: stop_script(STOPS_DECIDE),
                            lambda g, c, w: check_stops(g, c, w, STOPS_DECIDE)),
    "control_mask_mode": (mask_mode_script, check_mask_mode),
    "control_rotations": (rotation_script, check_rotations),
    "control_verify_discard": (lambda: verify_script("discard"),
                               lambda g, c, w: check_verify(g, c, w, "discard")),
    "control_verify_before_discard": (lambda: verify_script("discard_before"),
                                      lambda g, c, w: check_verify(g, c, w, "discard_before")),
    "control_verify_error": (lambda: verify_script("error"),
                             lambda g, c, w: check_verify(g, c, w, "error")),
}
for _step in RESET_STEPS:
    CASES[f"control_reset_{STEP_NAMES[_step]}"] = (
        lambda step=_step: reset_script(step),
        lambda g, c, w, step=_step: check_reset(g, c, w, step))


def run_case(binary, name):
    make_script, checker = CASES[name]
    script = make_script()

    def analyse(groups, check, folder):
        checker(groups, check, dict(zip(script.dump_tags, loop.read_dumps(folder))))

    return lc.run_script(binary, name, script, analyse)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
